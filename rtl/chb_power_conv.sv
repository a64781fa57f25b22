// ============================================================================
// chb_power_conv.sv : power model log conversions
// ============================================================================

module chb_power_conv
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic clk,
  // rst_n also opens the clock gates
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic signed [LOG_EXP_W-1:0] act_exponent_i,
  input logic        [  VCODE_W-1:0] volt_offset_i,
  input logic signed [LOG_EXP_W-1:0] volt_exponent_i,
  input logic                        window_late_i,
  input logic                        epoch_last_i,
  input logic                        run_start_i,

  input logic                                     act_valid_i,
  input logic [                 4:0]              act_core_i,
  input logic [      ACTIVITY_W-1:0]              act_sum_i,
  input logic [CFG.num_clusters-1:0][VCODE_W-1:0] vcode_i,
  input logic [   CFG.num_cores-1:0][VCODE_W-1:0] core_vcode_i,

  output logic               log_req_valid_o,
  output chb_log_req_t       log_req_o,
  input  logic               log_rsp_valid_i,
  input  logic         [5:0] log_rsp_tag_i,

  output logic act_push_o,
  output logic core_push_o,
  output logic rail_push_o,

  input  logic               high_core_pop_i,
  output logic [        1:0] high_core_o,
  output logic [VCODE_W-1:0] high_code_o,
  output logic               volt_busy_o
);

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned NC = CFG.num_cores;

  localparam logic [CONV_TAG_W-1:0] TAG_VOLT = CONV_TAG_W'(32);

  // ==========================================================================
  // Voltage conversion order
  // ==========================================================================
  // Eight rails first, then the 32 cores, one per cycle from cycle 3 on, after the late sums
  logic       volt_pending;
  logic       rail_issue_phase;
  logic [4:0] volt_index;
  logic       volt_issue;
  logic       core_issue;

  assign volt_issue  = volt_pending && !window_late_i;
  assign core_issue  = volt_issue && !rail_issue_phase;
  assign volt_busy_o = volt_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      volt_pending     <= 1'b0;
      rail_issue_phase <= 1'b0;
      volt_index       <= '0;
    end else if (run_start_i) begin
      volt_pending     <= 1'b1;
      rail_issue_phase <= 1'b1;
      volt_index       <= '0;
    end else if (volt_issue) begin
      if (rail_issue_phase && volt_index == 5'(NCL - 1)) begin
        rail_issue_phase <= 1'b0;
        volt_index       <= '0;
      end else begin
        volt_index <= volt_index + 1'b1;
      end
      if (!rail_issue_phase && volt_index == 5'(NC - 1)) begin
        volt_pending <= 1'b0;
      end
    end
  end

  logic [VCODE_W-1:0] code_read;
  logic [  VCODE_W:0] volt_value;

  // Codes are read live, and the conversion and the highest-code search share this one read
  assign code_read  = rail_issue_phase ? vcode_i[volt_index[2:0]] : core_vcode_i[volt_index];
  assign volt_value = {1'b0, code_read} + {1'b0, volt_offset_i};

  // ==========================================================================
  // Log requests
  // ==========================================================================
  // Cores 29 to 31 send their sums in cycles 0 to 2, after a commit on the boundary can have
  // changed ACT_EXPONENT. Those sums take the value held from cycle 319.
  logic                        window_clk;
  logic signed [LOG_EXP_W-1:0] window_exponent;

  chb_clock_gate u_gate_window (
    .clk      (clk),
    .en_i     (epoch_last_i || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (window_clk)
  );

  always_ff @(posedge window_clk) begin
    window_exponent <= act_exponent_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_req_valid_o <= 1'b0;
    end else begin
      log_req_valid_o <= act_valid_i || volt_issue;
    end
  end

  // The payload loads every cycle and is ignored while the valid is low
  always_ff @(posedge clk) begin
    if (act_valid_i) begin
      log_req_o.tag      <= CONV_TAG_W'(act_core_i);
      log_req_o.value    <= act_sum_i;
      log_req_o.exponent <= window_late_i ? window_exponent : act_exponent_i;
    end else begin
      log_req_o.tag      <= TAG_VOLT + CONV_TAG_W'(volt_index);
      log_req_o.value    <= LOG_IN_W'(volt_value);
      log_req_o.exponent <= volt_exponent_i;
    end
  end

  // ==========================================================================
  // Highest core code per cluster
  // ==========================================================================
  // The highest code of a cluster is complete in the cycle after its last core is read. It is
  // held one more cycle before the copy, so that it stays until the result of that core has
  // been written at any converter latency up to 4.
  logic [VCODE_W-1:0] run_code;
  logic [        1:0] run_core;
  logic               cluster_end;
  logic               high_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_end <= 1'b0;
    end else begin
      cluster_end <= core_issue && (volt_index[1:0] == 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    if (core_issue && (volt_index[1:0] == 2'd0 || code_read > run_code)) begin
      run_code <= code_read;
      run_core <= volt_index[1:0];
    end
  end

  chb_clock_gate u_gate_high (
    .clk      (clk),
    .en_i     (cluster_end || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (high_clk)
  );

  always_ff @(posedge high_clk) begin
    high_code_o <= run_code;
  end

  // The core of the highest code waits in a queue until the leakage division of its cluster,
  // which takes the clusters in the same order
  logic                queue_clk;
  logic [NCL-1:0][1:0] high_core_queue;

  chb_clock_gate u_gate_queue (
    .clk      (clk),
    .en_i     (cluster_end || high_core_pop_i || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (queue_clk)
  );

  always_ff @(posedge queue_clk) begin
    high_core_queue <= {run_core, high_core_queue[NCL-1:1]};
  end

  assign high_core_o = high_core_queue[0];

  // ==========================================================================
  // Results
  // ==========================================================================
  // The converter answers in order, so the first eight voltage results of a run are the rails
  logic rail_result_phase;
  logic volt_result;

  assign volt_result = log_rsp_valid_i && log_rsp_tag_i[5];
  assign act_push_o  = log_rsp_valid_i && !log_rsp_tag_i[5];
  assign rail_push_o = volt_result && rail_result_phase;
  assign core_push_o = volt_result && !rail_result_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rail_result_phase <= 1'b0;
    end else if (run_start_i) begin
      rail_result_phase <= 1'b1;
    end else if (rail_push_o && log_rsp_tag_i[2:0] == 3'(NCL - 1)) begin
      rail_result_phase <= 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_sum_during_volt :
  assert property (@(posedge clk) disable iff (!rst_n) !(act_valid_i && volt_issue));

  a_late_sum_window_exponent :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid_i && window_late_i |=> log_req_o.exponent == window_exponent);

  a_window_exponent_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_last_i |=> window_exponent == $past(
      act_exponent_i
  ));

  a_rail_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rail_push_o |-> log_rsp_tag_i < TAG_VOLT + CONV_TAG_W'(NCL));

  // Every voltage result of a run comes back before the next run reads its codes
  a_volt_results_before_next_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_start_i |-> !volt_pending && !rail_result_phase);

  a_queue_push_or_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(cluster_end && high_core_pop_i));

  a_volt_value_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    volt_issue |-> 32'(volt_value) == 32'(code_read) + 32'(volt_offset_i));
`endif

endmodule
