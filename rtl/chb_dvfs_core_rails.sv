// ============================================================================
// chb_dvfs_core_rails.sv : core rail targets and bounds of one cluster
// ============================================================================

module chb_dvfs_core_rails
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  // Settings and cluster state
  input logic [CFG.num_cores/CFG.num_clusters-1:0][ TRIM_W-1:0] trim_i,
  input logic [                     DROPOUT_W-1:0]              dropout_i,
  input logic [                       VCODE_W-1:0]              need_i,
  input logic [                       VCODE_W-1:0]              vcode_i,
  input logic [CFG.num_cores/CFG.num_clusters-1:0][VCODE_W-1:0] payload_i,
  input logic [CFG.num_cores/CFG.num_clusters-1:0][VCODE_W-1:0] old_i,
  input logic [CFG.num_cores/CFG.num_clusters-1:0]              uncertain_i,
  input logic [CFG.num_cores/CFG.num_clusters-1:0]              falling_i,
  input logic                                                   rail_retry_i,
  input logic [                       VCODE_W-1:0]              rail_code_i,

  // Rule inputs
  output logic [                       VCODE_W-1:0] rail_target_o,
  output logic                                      rail_above_o,
  output logic                                      rail_below_o,
  output logic [CFG.num_cores/CFG.num_clusters-1:0] settled_o,
  output logic                                      fits_o,
  output logic                                      supported_o,
  output logic                                      raising_o,
  output logic                                      rail_covers_o,
  output logic [                       VCODE_W-1:0] spread_o,

  // Payloads of a core step, and the cores it would lower
  output logic [CFG.num_cores/CFG.num_clusters-1:0][VCODE_W-1:0] step_o,
  output logic [CFG.num_cores/CFG.num_clusters-1:0]              falls_o
);

  localparam int unsigned CORES = CFG.num_cores / CFG.num_clusters;
  localparam int unsigned SUM_W = VCODE_W + 2;

  localparam logic [VCODE_W-1:0] CODE_MAX = '1;

  // ==========================================================================
  // Targets and bounds per core
  // ==========================================================================
  logic signed [  SUM_W-1:0] headroom;
  logic        [  CORES-1:0] below_high;
  logic        [  CORES-1:0] within_low;
  logic        [  CORES-1:0] fits;
  logic        [  CORES-1:0] settled;
  logic        [VCODE_W-1:0] target     [CORES];
  logic        [VCODE_W-1:0] low        [CORES];
  logic        [VCODE_W-1:0] high       [CORES];
  logic        [VCODE_W-1:0] top        [CORES];
  logic        [VCODE_W-1:0] step       [CORES];
  logic        [VCODE_W-1:0] gap        [CORES];

  // A retried rail request measures its own code against the cores. No rule
  // is decided at that visit, so the headroom subtractor is free.
  assign headroom = signed'({2'b00, rail_retry_i ? rail_code_i : vcode_i})
                    - signed'(SUM_W'(dropout_i));

  // An uncertain core steps to its higher bound or above, so its payload and
  // O bound the core exactly even if the step times out.
  always_comb begin
    for (int n = 0; n < CORES; n++) begin
      logic [VCODE_W:0] sum;
      logic             saturate;

      // Nine bits suffice. A carry with a positive trim, or none with a
      // negative one, leaves the code range and saturates the target.
      sum           = {1'b0, need_i} + {1'b0, VCODE_W'(signed'(trim_i[n]))};
      saturate      = sum[VCODE_W] ^ trim_i[n][TRIM_W-1];
      target[n]     = saturate ? {VCODE_W{sum[VCODE_W]}} : sum[VCODE_W-1:0];

      low[n]        = falling_i[n] ? payload_i[n] : old_i[n];
      high[n]       = falling_i[n] ? old_i[n] : payload_i[n];
      // Only read during a step, where a core without a request has O equal
      // to P, so the gap needs no request gate
      gap[n]        = high[n] - low[n];

      // With no request and no uncertainty both bounds equal P, and the two
      // compares also give equality
      below_high[n] = (target[n] < high[n]);
      within_low[n] = (target[n] <= low[n]);
      settled[n]    = !uncertain_i[n] && within_low[n] && !below_high[n];
      top[n]        = below_high[n] ? high[n] : target[n];
      step[n]       = uncertain_i[n] ? top[n] : target[n];
      fits[n]       = !headroom[SUM_W-1] && (step[n] <= headroom[VCODE_W-1:0]);
    end
  end

  // ==========================================================================
  // Cluster results
  // ==========================================================================
  logic signed [ TRIM_W-1:0] trim_top;
  logic        [VCODE_W-1:0] high_top;
  logic signed [  SUM_W-1:0] sum_top;
  logic signed [  SUM_W-1:0] need_wide;
  logic signed [  SUM_W-1:0] lift;
  logic signed [  SUM_W-1:0] raised;
  logic signed [  SUM_W-1:0] reach;
  logic signed [  SUM_W-1:0] high_over;
  logic signed [  SUM_W-1:0] high_lifted;
  logic signed [  SUM_W-1:0] need_top;
  logic signed [  SUM_W-1:0] rail_value;
  logic                      high_wins;

  // The highest core target is the need plus the highest trim, which keeps
  // the adders of the single cores out of the rail target path.
  always_comb begin
    trim_top = signed'(trim_i[0]);
    high_top = '0;
    spread_o = '0;
    for (int n = 0; n < CORES; n++) begin
      trim_top = (signed'(trim_i[n]) > trim_top) ? signed'(trim_i[n]) : trim_top;
      high_top = (high[n] > high_top) ? high[n] : high_top;
      spread_o = (gap[n] > spread_o) ? gap[n] : spread_o;
    end
  end

  assign need_wide = signed'({2'b00, need_i});
  assign sum_top   = signed'({2'b00, need_i}) + SUM_W'(trim_top);

  // The rail target is the largest of the need, the need plus the top trim
  // and D, and hi plus D, limited to 255. Every term but the need is formed
  // beside the table lookup, so one adder and compares of the need against
  // those terms follow the lookup. A top core target limited to 0 changes
  // nothing, because hi plus D is never below D.
  always_comb begin
    lift          = SUM_W'(trim_top) + signed'(SUM_W'(dropout_i));
    high_lifted   = signed'({2'b00, high_top}) + signed'(SUM_W'(dropout_i));
    high_over     = signed'({2'b00, high_top}) - SUM_W'(trim_top);
    reach         = signed'({2'b00, vcode_i}) - lift;
    raised        = need_wide + lift;

    need_top      = lift[SUM_W-1] ? need_wide : raised;
    high_wins     = lift[SUM_W-1] ? (high_lifted > need_wide) : (high_over > need_wide);
    rail_value    = high_wins ? high_lifted : need_top;
    rail_target_o = (rail_value > signed'(SUM_W'(CODE_MAX))) ? CODE_MAX : rail_value[VCODE_W-1:0];
  end

  // The rail code against its target, from the same terms. The target is at
  // most 255, so a code of 255 is never below it.
  assign rail_below_o = (vcode_i != CODE_MAX)
                        && ((need_wide > signed'({2'b00, vcode_i})) || (need_wide > reach)
                            || (high_lifted > signed'({2'b00, vcode_i})));
  assign rail_above_o = (need_wide < signed'({2'b00, vcode_i})) && (need_wide < reach)
                        && (high_lifted < signed'({2'b00, vcode_i}));

  // A top core that fits under the rail less the dropout also keeps every
  // core target inside the code range, so the saturated targets compare exactly
  assign settled_o = settled;
  assign fits_o = &(settled | fits);
  assign supported_o = &within_low && (sum_top <= headroom);
  assign raising_o = !(&within_low);
  assign rail_covers_o = (!headroom[SUM_W-1] && (high_top <= headroom[VCODE_W-1:0]))
                         || (rail_code_i == CODE_MAX);

  always_comb begin
    for (int n = 0; n < CORES; n++) begin
      step_o[n]  = step[n];
      falls_o[n] = !uncertain_i[n] && below_high[n];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (CORES >= 1 && CORES * CFG.num_clusters == CFG.num_cores)
    else $error("chb_dvfs_core_rails: cores must divide evenly into clusters");
  end

  // The rail target as the rule states it, and the early compares against it
  logic [VCODE_W-1:0] target_top;
  logic [VCODE_W-1:0] top_most;
  logic [  VCODE_W:0] rail_sum;
  logic [VCODE_W-1:0] rail_rule;

  always_comb begin
    if (sum_top < 0) begin
      target_top = '0;
    end else if (sum_top > signed'(SUM_W'(CODE_MAX))) begin
      target_top = CODE_MAX;
    end else begin
      target_top = sum_top[VCODE_W-1:0];
    end
    top_most  = (target_top > high_top) ? target_top : high_top;
    rail_sum  = {1'b0, top_most} + (VCODE_W + 1)'(dropout_i);
    rail_rule = rail_sum[VCODE_W] ? CODE_MAX : rail_sum[VCODE_W-1:0];
    rail_rule = (rail_rule > need_i) ? rail_rule : need_i;

    assert (rail_target_o == rail_rule);
    assert (rail_below_o == (vcode_i < rail_rule));
    assert (rail_above_o == (vcode_i > rail_rule));
  end
`endif

endmodule
