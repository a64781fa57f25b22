// ============================================================================
// chb_limit_law.sv : frequency law, log-frequency states and ratio posting
// ============================================================================

module chb_limit_law
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic                               clk,
  // rst_n also opens the clock gates and is sampled by assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic                               rst_n,
  /* verilator lint_on SYNCASYNCNET */
  // Only the frequency clamps are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input chb_limit_cfg_t                     cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic           [EPOCH_CYCLE_W-1:0] epoch_cycle_i,

  input logic                        run_start_i,
  input logic                        active_i,
  input logic                        abort_i,
  input logic                        manual_i,
  input logic [CFG.num_clusters-1:0] hot_i,
  input logic [CFG.num_clusters-1:0] critical_i,
  input logic                        ext_active_i,
  input logic [CFG.num_clusters-1:0] fault_i,

  input  logic     [2:0] cluster_i,
  input  logic           step_valid_i,
  // A negative step is a negative budget, which the budget flag already covers
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_lns_t       step_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic           step_underflow_i,
  input  logic           step_overflow_i,
  input  logic           power_zero_i,
  input  logic           budget_empty_i,
  input  logic           ratio_overflow_i,
  output logic           manual_o,
  output logic           at_upper_o,
  output logic           at_lower_o,

  output logic          alog_req_valid_o,
  // The controller has the high-priority antilog port, so ready is only asserted on
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic          alog_req_ready_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output chb_alog_req_t alog_req_o,
  input  logic          alog_rsp_valid_i,
  // The ratio needs neither the low fraction bits nor the sign
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_alog_rsp_t alog_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic                                       post_o,
  output logic                                       target_valid_o,
  output logic [CFG.num_clusters-1:0][  RATIO_W-1:0] target_ratio_o,
  output logic [CFG.num_clusters-1:0][LNS_LOG_W-1:0] log_f_o,
  output logic [   EPOCH_CYCLE_W-1:0]                finish_cycle_o
);

  localparam int unsigned NCL = CFG.num_clusters;

  typedef logic signed [LNS_LOG_W-1:0] log_t;

  // ==========================================================================
  // Constants and functions
  // ==========================================================================
  // Integer part from the leading one, fraction bits by repeated squaring
  function automatic log_t log2_q10(input int unsigned value);
    int unsigned     exponent;
    longint unsigned mantissa;
    log_t            result;
    exponent = 0;
    while ((value >> (exponent + 1)) != 0) begin
      exponent++;
    end
    mantissa = (longint'(value) << 30) >> exponent;
    result   = log_t'(exponent << LNS_FRAC_W);
    for (int bit_index = LNS_FRAC_W - 1; bit_index >= 0; bit_index--) begin
      mantissa = (mantissa * mantissa) >> 30;
      if (mantissa >= (longint'(2) << 30)) begin
        mantissa = mantissa >> 1;
        result   = result | log_t'(1 << bit_index);
      end
    end
    return result;
  endfunction

  localparam log_t LOG_F_BOOT = log2_q10(CFG.boot_ratio);

  function automatic log_t min_log(input log_t lhs, input log_t rhs);
    return (rhs < lhs) ? rhs : lhs;
  endfunction

  // ==========================================================================
  // Conditions sampled at run start
  // ==========================================================================
  logic           manual_q;
  logic           ext_q;
  logic [NCL-1:0] hot_q;
  logic [NCL-1:0] safe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      manual_q <= 1'b0;
      ext_q    <= 1'b0;
      hot_q    <= '0;
      safe_q   <= '0;
    end else if (run_start_i) begin
      manual_q <= manual_i;
      ext_q    <= ext_active_i;
      hot_q    <= hot_i;
      safe_q   <= critical_i | fault_i;
    end
  end

  assign manual_o = manual_q;

  // ==========================================================================
  // Clamps of the cluster being written back
  // ==========================================================================
  log_t [NCL-1:0] log_f;
  log_t           log_f_now;
  log_t           lower;
  log_t           upper;

  always_comb begin
    log_f_now = '0;
    for (int k = 0; k < NCL; k++) begin
      if (cluster_i == 3'(k)) begin
        log_f_now = log_f[k];
      end
    end
  end

  assign lower = log_t'(cfg_i.log_f_min);

  always_comb begin
    upper = log_t'(cfg_i.log_f_max);
    if (hot_q[cluster_i]) begin
      upper = min_log(upper, log_t'(cfg_i.log_f_hot));
    end
    if (ext_q) begin
      upper = min_log(upper, log_t'(cfg_i.log_f_ext));
    end
    if (safe_q[cluster_i]) begin
      upper = min_log(upper, log_t'(cfg_i.log_f_safe));
    end
  end

  assign at_upper_o = (log_f_now >= upper);
  assign at_lower_o = (log_f_now <= lower);

  // ==========================================================================
  // Frequency law
  // ==========================================================================
  logic signed [LNS_LOG_W:0] law_sum;
  logic signed [LNS_LOG_W:0] law_lower;
  logic signed [LNS_LOG_W:0] law_upper;
  log_t                      law_step;
  log_t                      log_f_next;

  // Manual mode and a zero power take no step, only the clamps
  assign law_step  = (step_i.zero || power_zero_i || manual_q) ? '0 : step_i.log_mag;
  assign law_sum   = {log_f_now[LNS_LOG_W-1], log_f_now} + {law_step[LNS_LOG_W-1], law_step};
  assign law_lower = {lower[LNS_LOG_W-1], lower};
  assign law_upper = {upper[LNS_LOG_W-1], upper};

  // A ratio or a step beyond the Q5.10 range goes to a clamp, because DIV and SCALE return a
  // zero word for an underflow and the sum alone would leave log_f where it was. The ratio
  // flags come first, so an overflowed ratio goes up whatever the sign of the gain.
  // Both clamps lie inside the Q5.10 range, so clamping the wide sum also saturates it.
  logic sum_low;
  logic sum_high;
  logic clamps_crossed;
  logic to_lower;
  logic to_upper;

  // The sum is compared with both clamps in parallel. A sum equal to a clamp takes the clamp,
  // which is the same value.
  assign sum_low        = law_sum <= law_lower;
  assign sum_high       = law_sum >= law_upper;
  assign clamps_crossed = lower > upper;

  // The upper clamp wins when the two cross
  always_comb begin
    to_lower = sum_low && !clamps_crossed;
    to_upper = (sum_high && !sum_low) || (sum_low && clamps_crossed);
    if (!power_zero_i && !manual_q) begin
      if (budget_empty_i || (!ratio_overflow_i && step_underflow_i)) begin
        to_lower = !clamps_crossed;
        to_upper = clamps_crossed;
      end else if (ratio_overflow_i || step_overflow_i) begin
        to_lower = 1'b0;
        to_upper = 1'b1;
      end
    end
  end

  always_comb begin
    if (to_lower) begin
      log_f_next = lower;
    end else if (to_upper) begin
      log_f_next = upper;
    end else begin
      log_f_next = log_t'(law_sum);
    end
  end

  for (genvar c = 0; c < NCL; c++) begin : g_log_f
    logic log_f_clk;
    log_t log_f_entry;

    chb_clock_gate u_gate_log_f (
      .clk      (clk),
      .en_i     ((step_valid_i && (cluster_i == 3'(c))) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (log_f_clk)
    );

    always_ff @(posedge log_f_clk or negedge rst_n) begin
      if (!rst_n) begin
        log_f_entry <= LOG_F_BOOT;
      end else begin
        log_f_entry <= log_f_next;
      end
    end

    assign log_f[c] = log_f_entry;
  end

  assign log_f_o = log_f;

  // ==========================================================================
  // Antilog requests
  // ==========================================================================
  // Each new log frequency goes to the antilog converter in the cycle after its step result.
  // The controller is the high-priority antilog client, so the request is never held.
  logic alog_clk;

  chb_clock_gate u_gate_alog (
    .clk      (clk),
    .en_i     (step_valid_i || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (alog_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alog_req_valid_o <= 1'b0;
    end else begin
      alog_req_valid_o <= step_valid_i && !abort_i;
    end
  end

  always_ff @(posedge alog_clk) begin
    alog_req_o.src   <= ALOG_SRC_LIMIT;
    alog_req_o.tag   <= CONV_TAG_W'(cluster_i);
    alog_req_o.value <= '{zero: 1'b0, sign: 1'b0, log_mag: log_f_next};
  end

  // ==========================================================================
  // Posting
  // ==========================================================================
  logic [  RATIO_W:0] rounded;
  logic               ratio_high;
  logic [RATIO_W-1:0] ratio_next;
  logic               alog_hit;
  logic [        3:0] alog_count;

  assign alog_hit = alog_rsp_valid_i && (alog_rsp_i.src == ALOG_SRC_LIMIT) && active_i;
  assign rounded    = {1'b0, alog_rsp_i.res[ALOG_FRAC_W+:RATIO_W]}
                      + (RATIO_W + 1)'(alog_rsp_i.res[ALOG_FRAC_W-1]);
  assign ratio_high = (alog_rsp_i.res[ALOG_OUT_W-1:ALOG_FRAC_W+RATIO_W] != '0) || rounded[RATIO_W];
  assign ratio_next = ratio_high ? '1 : rounded[RATIO_W-1:0];
  assign post_o = alog_hit && (alog_count == 4'(NCL - 1));

  for (genvar c = 0; c < NCL; c++) begin : g_ratio
    logic               ratio_clk;
    logic [RATIO_W-1:0] ratio_entry;

    chb_clock_gate u_gate_ratio (
      .clk      (clk),
      .en_i     ((alog_hit && (alog_rsp_i.tag[2:0] == 3'(c))) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (ratio_clk)
    );

    always_ff @(posedge ratio_clk or negedge rst_n) begin
      if (!rst_n) begin
        ratio_entry <= RATIO_W'(CFG.boot_ratio);
      end else begin
        ratio_entry <= ratio_next;
      end
    end

    assign target_ratio_o[c] = ratio_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_valid_o <= 1'b0;
      alog_count     <= '0;
      finish_cycle_o <= '0;
    end else begin
      if (run_start_i) begin
        alog_count <= '0;
      end else if (alog_hit) begin
        alog_count <= alog_count + 1'b1;
      end

      target_valid_o <= post_o && !abort_i;
      if (post_o && !abort_i) begin
        finish_cycle_o <= epoch_cycle_i;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_alog_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n) alog_req_valid_o |-> alog_req_ready_i);

  a_post_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) target_valid_o |=> !target_valid_o);

  a_eight_ratios_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) alog_hit |-> alog_count < 4'(NCL));

  a_alog_request_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) alog_req_valid_o |-> active_i);

  a_underflow_to_lower :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid_i && step_underflow_i && !ratio_overflow_i && !power_zero_i && !manual_q
    |-> log_f_next == min_log(
      lower, upper
  ));

  a_overflow_to_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid_i && step_overflow_i && !budget_empty_i && !power_zero_i && !manual_q
    |-> log_f_next == upper);

  a_empty_budget_to_lower :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid_i && budget_empty_i && !power_zero_i && !manual_q |-> log_f_next == min_log(
      lower, upper
  ));

  a_ratio_overflow_to_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid_i && ratio_overflow_i && !budget_empty_i && !power_zero_i && !manual_q
    |-> log_f_next == upper);

  a_manual_within_clamps :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid_i && manual_q |-> log_f_next == min_log(
      (log_f_now < lower) ? lower : log_f_now, upper
  ));
`endif

endmodule
