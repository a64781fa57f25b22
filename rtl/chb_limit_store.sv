// ============================================================================
// chb_limit_store.sv : limit controller operand store and result rules
// ============================================================================

module chb_limit_store
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic                 clk,
  // rst_n also opens the clock gates and is sampled by assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic                 rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic                 enable_i,
  input logic                 active_i,
  input logic     [LNS_W-1:0] die_power_i,
  input chb_lns_t             power_read_i,

  input  logic                 lns_rsp_valid_i,
  // Overflow and underflow are counted by the register block
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_lns_rsp_t         lns_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                 result_hit_o,
  output chb_limit_dst_e       result_dest_o,
  output logic           [2:0] result_index_o,

  input logic manual_i,
  input logic at_upper_i,
  input logic at_lower_i,

  output logic     [                 1:0][LNS_W+LNS_EXT_W-1:0] average_o,
  output logic     [                 1:0][      LNS_EXT_W-1:0] decay_ext_o,
  output chb_lns_t [CFG.num_clusters-1:0]                      temp_o,
  output chb_lns_t                                             budget_o,
  output logic                                                 error_long_o,
  output logic     [                 1:0][          LNS_W-1:0] headroom_o,
  output logic     [CFG.num_clusters-1:0]                      clamped_o,
  output logic     [CFG.num_clusters-1:0]                      current_limited_o,

  output logic     step_valid_o,
  output chb_lns_t step_o,
  output logic     budget_empty_o
);

  localparam int unsigned NCL = CFG.num_clusters;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic logic greater(input chb_lns_t lhs, input chb_lns_t rhs);
    return !lhs.zero && !lhs.sign && (rhs.zero || rhs.sign || (lhs.log_mag > rhs.log_mag));
  endfunction

  // A log below zero, or a zero word, is a value below one
  function automatic logic below_one(input logic zero, input logic signed [LNS_LOG_W-1:0] log_mag);
    return zero || log_mag[LNS_LOG_W-1];
  endfunction

  // ==========================================================================
  // Result decode
  // ==========================================================================
  chb_limit_dst_e           result_dest;
  logic           [    2:0] result_index;
  chb_lns_t                 result;
  chb_lns_t       [NCL-1:0] cap;
  chb_lns_t       [NCL-1:0] temp;
  chb_lns_t                 result_cap;
  logic                     capped;

  // Responses of an aborted run drain in the skipped epoch and are dropped
  assign result_hit_o   = lns_rsp_valid_i && (lns_rsp_i.src == LNS_SRC_LIMIT) && active_i;
  assign result_dest    = chb_limit_dst_e'(lns_rsp_i.tag[6:3]);
  assign result_index   = lns_rsp_i.tag[2:0];
  assign result         = lns_rsp_i.res;
  assign result_dest_o  = result_dest;
  assign result_index_o = result_index;

  always_comb begin
    result_cap = '0;
    for (int k = 0; k < NCL; k++) begin
      if (result_index == 3'(k)) begin
        result_cap = cap[k];
      end
    end
  end

  assign capped = (result_dest == LIMIT_DST_GRANT) && greater(result, result_cap);

  function automatic logic hit(input chb_limit_dst_e dest);
    return result_hit_o && (result_dest == dest);
  endfunction

  // A zero error binds first, then the smaller log, and the short window on a tie
  assign error_long_o = !temp[4].zero && (temp[5].zero || (temp[5].log_mag < temp[4].log_mag));

  // ==========================================================================
  // Flags
  // ==========================================================================
  // The errors are still in the bank when the budget returns, so the die state is taken then
  logic           loaded;
  logic           over_limit;
  logic [NCL-1:0] clamped;
  logic [NCL-1:0] current_limited;
  logic [NCL-1:0] budget_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded          <= 1'b0;
      over_limit      <= 1'b0;
      clamped         <= '0;
      current_limited <= '0;
      budget_empty    <= '0;
    end else begin
      if (!enable_i) begin
        loaded <= 1'b0;
      end else if (hit(LIMIT_DST_AVERAGE) && result_index[0]) begin
        loaded <= 1'b1;
      end

      if (hit(LIMIT_DST_BUDGET)) begin
        over_limit <= error_long_o ? below_one(temp[5].zero, temp[5].log_mag) :
            below_one(temp[4].zero, temp[4].log_mag);
      end

      if (hit(LIMIT_DST_CAP)) begin
        current_limited[result_index] <= greater(power_read_i, result);
      end

      if (hit(LIMIT_DST_SHARE)) begin
        clamped[result_index] <= manual_i || current_limited[result_index]
                                 || (at_upper_i && !over_limit)
                                 || (at_lower_i && greater(power_read_i, result));
      end else if (hit(LIMIT_DST_GRANT) && capped) begin
        clamped[result_index] <= 1'b1;
      end

      if (hit(LIMIT_DST_GRANT)) begin
        budget_empty[result_index] <= result.zero || result.sign;
      end
    end
  end

  assign clamped_o         = clamped;
  assign current_limited_o = current_limited;

  // ==========================================================================
  // Window registers
  // ==========================================================================
  for (genvar w = 0; w < 2; w++) begin : g_window
    logic                           average_clk;
    logic                           headroom_clk;
    logic     [LNS_W+LNS_EXT_W-1:0] average_entry;
    chb_lns_t                       headroom_entry;

    chb_clock_gate u_gate_average (
      .clk      (clk),
      .en_i     ((hit(LIMIT_DST_AVERAGE) && result_index[0] == 1'(w)) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (average_clk)
    );

    chb_clock_gate u_gate_headroom (
      .clk      (clk),
      .en_i     ((hit(LIMIT_DST_HEADROOM) && result_index[0] == 1'(w)) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (headroom_clk)
    );

    always_ff @(posedge average_clk or negedge rst_n) begin
      if (!rst_n) begin
        average_entry <= {LNS_ZERO, LNS_EXT_W'(0)};
      end else if (loaded) begin
        average_entry <= {lns_rsp_i.res, lns_rsp_i.res_ext};
      end else begin
        average_entry <= {die_power_i, LNS_EXT_W'(0)};
      end
    end

    always_ff @(posedge headroom_clk or negedge rst_n) begin
      if (!rst_n) begin
        headroom_entry <= LNS_ZERO;
      end else begin
        headroom_entry <= result;
      end
    end

    // Only the decay of the average carries an extension, and its word goes to the bank
    always_ff @(posedge clk) begin
      if (hit(LIMIT_DST_DECAY) && result_index == 3'(2 * w)) begin
        decay_ext_o[w] <= lns_rsp_i.res_ext;
      end
    end

    assign average_o[w]  = average_entry;
    assign headroom_o[w] = headroom_entry;
  end

  // ==========================================================================
  // Budget register
  // ==========================================================================
  logic budget_clk;

  chb_clock_gate u_gate_budget (
    .clk      (clk),
    .en_i     (hit(LIMIT_DST_BUDGET) || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (budget_clk)
  );

  always_ff @(posedge budget_clk) begin
    budget_o <= result;
  end

  // ==========================================================================
  // Cluster banks
  // ==========================================================================
  // Unclamped clusters give nothing to the pool, and the cap replaces a larger budget
  chb_lns_t temp_data;
  logic     temp_write;

  always_comb begin
    temp_data = result;
    if (result_dest == LIMIT_DST_TERM && !clamped[result_index]) begin
      temp_data = LNS_ZERO;
    end
    if (capped) begin
      temp_data = result_cap;
    end
  end

  assign temp_write = result_hit_o && (result_dest inside {LIMIT_DST_DECAY, LIMIT_DST_SHARE,
                                                           LIMIT_DST_TERM, LIMIT_DST_TEMP,
                                                           LIMIT_DST_GRANT});

  for (genvar c = 0; c < NCL; c++) begin : g_cluster
    logic     selected;
    logic     cap_clk;
    logic     temp_clk;
    chb_lns_t cap_entry;
    chb_lns_t temp_entry;

    assign selected = (result_index == 3'(c));

    chb_clock_gate u_gate_cap (
      .clk      (clk),
      .en_i     ((hit(LIMIT_DST_CAP) && selected) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (cap_clk)
    );

    chb_clock_gate u_gate_temp (
      .clk      (clk),
      .en_i     ((temp_write && selected) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (temp_clk)
    );

    always_ff @(posedge cap_clk) begin
      cap_entry <= result;
    end

    always_ff @(posedge temp_clk) begin
      temp_entry <= temp_data;
    end

    assign cap[c]  = cap_entry;
    assign temp[c] = temp_entry;
  end

  assign temp_o         = temp;

  // ==========================================================================
  // Law step
  // ==========================================================================
  assign step_valid_o   = hit(LIMIT_DST_GAIN);
  assign step_o         = result;
  assign budget_empty_o = budget_empty[result_index];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_known_destination :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hit_o |-> result_dest <= LIMIT_DST_GAIN);

  a_step_after_budget :
  assert property (@(posedge clk) disable iff (!rst_n) hit(
      LIMIT_DST_GRANT
  ) |=> !step_valid_o || result_index_o != $past(
      result_index
  ));
`endif

endmodule
