// ============================================================================
// activity_harness.sv : epoch counter and committed weights for the accumulator
// ============================================================================

module activity_harness
  import chb_pkg::*;
(
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  chb_act_cfg_t                                                      cfg_next_i,
    input  logic         [    NUM_CORES-1:0][NUM_EVENTS-1:0][EVENT_INC_W-1:0] event_inc_i,
    output logic         [EPOCH_CYCLE_W-1:0]                                  epoch_cycle_o,
    output logic                                                              sum_valid_o,
    output logic         [              4:0]                                  sum_core_o,
    output logic         [   ACTIVITY_W-1:0]                                  sum_o,
    output logic                                                              partial_read_en_o,
    output logic         [              4:0]                                  partial_read_addr_o,
    output logic         [   ACTIVITY_W-1:0]                                  partial_read_data_o,
    output logic                                                              partial_write_en_o,
    output logic         [              4:0]                                  partial_write_addr_o,
    output logic         [   ACTIVITY_W-1:0]                                  partial_write_data_o
);

  localparam logic [EPOCH_CYCLE_W-1:0] EPOCH_LAST = EPOCH_CYCLE_W'(EPOCH_CYCLES - 1);

  chb_act_cfg_t active_cfg;
  logic         epoch_last;

  assign epoch_last = (epoch_cycle_o == EPOCH_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch_cycle_o <= '0;
    else epoch_cycle_o <= epoch_last ? '0 : epoch_cycle_o + 1'b1;
  end

  // Weights load at the boundary, and throughout reset so epoch 0 has them too
  always_ff @(posedge clk) begin
    if (epoch_last || !rst_n) active_cfg <= cfg_next_i;
  end

  chb_activity_acc #(
      .CFG(CHB_CFG_DEFAULT)
  ) u_activity_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_i        (active_cfg),
      .epoch_cycle_i(epoch_cycle_o),
      .event_inc_i  (event_inc_i),
      .sum_valid_o  (sum_valid_o),
      .sum_core_o   (sum_core_o),
      .sum_o        (sum_o)
  );

  // Partial-sum register file ports, for the bench's storage checks
  assign partial_read_en_o    = u_activity_acc.u_partial_sums.read_en_i;
  assign partial_read_addr_o  = u_activity_acc.u_partial_sums.read_addr_i;
  assign partial_read_data_o  = u_activity_acc.u_partial_sums.read_data_o;
  assign partial_write_en_o   = u_activity_acc.u_partial_sums.write_en_i;
  assign partial_write_addr_o = u_activity_acc.u_partial_sums.write_addr_i;
  assign partial_write_data_o = u_activity_acc.u_partial_sums.write_data_i;

endmodule
