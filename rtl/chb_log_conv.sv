// ============================================================================
// chb_log_conv.sv : fixed point to LNS log converter
// ============================================================================

module chb_log_conv
  import chb_pkg::*;
#(
  parameter type req_t = chb_log_req_t,
  parameter type rsp_t = chb_log_rsp_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic req_valid_i,
  input  req_t req_i,
  output logic rsp_valid_o,
  output rsp_t rsp_o
);

  // verilog_format: off
  localparam int unsigned LEAD_W     = $clog2(LOG_IN_W);
  localparam int unsigned NORM_W     = 1 << LEAD_W;
  localparam int unsigned MANT_W     = LOG_IN_W - 1;
  localparam int unsigned SEGMENT_W  = 5;
  localparam int unsigned STEP_W     = 8;
  localparam int unsigned LINEAR_W   = 16;
  localparam int unsigned STEP_LSB   = LINEAR_W - SEGMENT_W - STEP_W;
  localparam int unsigned NODE_W     = 10;
  localparam int unsigned DELTA_W    = 8;
  localparam int unsigned NODE_FRAC  = 13;
  localparam int unsigned SUM_FRAC   = NODE_FRAC + STEP_W;
  localparam int unsigned SUM_W      = SUM_FRAC + 2;
  localparam int unsigned ROUND_BIT  = SUM_FRAC - LNS_FRAC_W;
  localparam int unsigned FRACTION_W = LNS_FRAC_W + 1;
  localparam int unsigned INT_W      = LOG_EXP_W + 1;

  localparam logic signed [INT_W-1:0] INT_MAX = INT_W'(2 ** (LNS_INT_W - 1) - 1);
  localparam logic signed [INT_W-1:0] INT_MIN = -INT_W'(2 ** (LNS_INT_W - 1));
  // verilog_format: on

  // ==========================================================================
  // Stage 1: leading one, normalize, node read
  // ==========================================================================
  logic        [    NORM_W-1:0] normalized;
  logic        [    LEAD_W-1:0] zeros;
  logic        [  LINEAR_W-1:0] mantissa;
  logic        [    NODE_W-1:0] lower_node;
  logic signed [   DELTA_W-1:0] delta;

  logic                         s1_valid;
  logic        [CONV_TAG_W-1:0] s1_tag;
  logic                         s1_zero;
  logic signed [     INT_W-1:0] s1_int;
  logic        [    NODE_W-1:0] s1_node;
  logic signed [   DELTA_W-1:0] s1_delta;
  logic        [  LINEAR_W-1:0] s1_linear;

  // Normalize in halving steps, so each step yields one bit of the leading-zero count
  always_comb begin
    normalized = NORM_W'(req_i.value) << (NORM_W - LOG_IN_W);
    for (int level = LEAD_W - 1; level >= 0; level--) begin
      zeros[level] = ((normalized & ~({NORM_W{1'b1}} >> (1 << level))) == '0);
      if (zeros[level]) normalized = normalized << (1 << level);
    end
  end

  // Mantissa bits below 2^-16 move the result by less than 1/64 ulp and are dropped
  assign mantissa = normalized[NORM_W-2-:LINEAR_W];

  chb_log_table u_table (
    .segment_i(mantissa[LINEAR_W-1-:SEGMENT_W]),
    .lower_o  (lower_node),
    .delta_o  (delta)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= req_valid_i;
  end

  always_ff @(posedge clk) begin
    s1_tag    <= req_i.tag;
    s1_zero   <= (req_i.value == '0);
    s1_int    <= INT_W'(MANT_W) - INT_W'(zeros) + INT_W'(req_i.exponent);
    s1_node   <= lower_node;
    s1_delta  <= delta;
    s1_linear <= mantissa;
  end

  // ==========================================================================
  // Stage 2: interpolate, round, saturate
  // ==========================================================================
  logic        [    STEP_W-1:0] step;
  logic signed [     SUM_W-1:0] slope_term;
  logic        [     SUM_W-1:0] node_term;
  logic        [     SUM_W-1:0] linear_term;
  logic        [     SUM_W-1:0] fraction_sum;
  logic        [FRACTION_W-1:0] fraction;
  logic signed [     INT_W-1:0] int_part;
  logic                         too_large;
  logic                         too_small;
  logic                         flush;
  logic        [ LNS_LOG_W-1:0] log_value;

  // log2(1 + m) = m + residual, so the mantissa itself is the linear term
  assign step         = s1_linear[STEP_LSB+:STEP_W];
  assign slope_term   = SUM_W'(s1_delta * $signed({1'b0, step}));
  assign node_term    = SUM_W'({s1_node, STEP_W'(0)});
  assign linear_term  = SUM_W'(s1_linear) << (SUM_FRAC - LINEAR_W);
  assign fraction_sum = node_term + slope_term + linear_term + SUM_W'(1 << (ROUND_BIT - 1));
  assign fraction     = FRACTION_W'(fraction_sum >> ROUND_BIT);

  // A fraction that rounds up to 1.0 carries into the integer part
  assign int_part     = s1_int + INT_W'(fraction[LNS_FRAC_W]);
  assign too_large    = (int_part > INT_MAX);
  assign too_small    = (int_part < INT_MIN);
  assign flush        = s1_zero || too_small;

  always_comb begin
    if (flush) log_value = '0;
    else if (too_large) log_value = LNS_LOG_MAX;
    else log_value = {LNS_INT_W'(int_part), fraction[LNS_FRAC_W-1:0]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_o <= 1'b0;
    else rsp_valid_o <= s1_valid;
  end

  always_ff @(posedge clk) begin
    rsp_o.tag         <= s1_tag;
    rsp_o.res.sign    <= 1'b0;
    rsp_o.res.zero    <= flush;
    rsp_o.res.log_mag <= log_value;
    rsp_o.overflow    <= !s1_zero && too_large;
    rsp_o.underflow   <= !s1_zero && too_small;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  // Random power-up state can pass for a clock edge at time 0, so every check
  // is started one edge before it looks at registered state. The reset that
  // follows power-up then cancels the attempt.
  a_fraction_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i |=> fraction <= FRACTION_W'(1 << LNS_FRAC_W));

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid |=> !(rsp_o.overflow && rsp_o.underflow));

  a_zero_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid |=> !rsp_o.res.zero || (rsp_o.res.log_mag == '0 && !rsp_o.res.sign));

  a_response_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !req_valid_i |-> ##2 !rsp_valid_o);

  a_tag_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i |-> ##2 rsp_valid_o && rsp_o.tag == $past(req_i.tag, 2));
  // verilog_format: on
`endif

endmodule
