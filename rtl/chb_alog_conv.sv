// ============================================================================
// chb_alog_conv.sv : LNS to fixed point antilog converter
// ============================================================================

module chb_alog_conv
  import chb_pkg::*;
#(
  parameter type req_t = chb_alog_req_t,
  parameter type rsp_t = chb_alog_rsp_t
) (
  input  logic clk,
  input  logic rst_n,
  input  logic req_valid_i,
  input  req_t req_i,
  output logic rsp_valid_o,
  output rsp_t rsp_o
);

  // verilog_format: off
  localparam int unsigned SEGMENT_W  = 5;
  localparam int unsigned STEP_W     = LNS_FRAC_W - SEGMENT_W;
  localparam int unsigned NODE_W     = 12;
  localparam int unsigned DELTA_W    = 10;
  localparam int unsigned NODE_FRAC  = 15;
  localparam int unsigned VALUE_FRAC = NODE_FRAC + STEP_W;
  localparam int unsigned VALUE_W    = VALUE_FRAC + 1;
  localparam int unsigned RESIDUAL_W = VALUE_FRAC - 3;
  localparam int unsigned SIG_FRAC   = ALOG_SIG_W - 1;
  localparam int unsigned ROUND_BASE = VALUE_FRAC - SIG_FRAC;
  localparam int unsigned RESULT_W   = 32;
  localparam int unsigned SCALE_W    = LNS_INT_W + 2;
  localparam int unsigned LEFT_W     = 5;
  localparam int unsigned RIGHT_W    = 4;
  localparam int signed   SIG_OFFSET = ALOG_FRAC_W - SIG_FRAC;
  // verilog_format: on

  // ==========================================================================
  // Stage 1: node read, residual, shift amounts
  // ==========================================================================
  logic        [LNS_FRAC_W-1:0] fraction;
  logic        [    STEP_W-1:0] step;
  logic        [    NODE_W-1:0] lower_node;
  logic signed [   DELTA_W-1:0] delta;
  logic        [RESIDUAL_W-1:0] slope_term;
  logic        [RESIDUAL_W-1:0] residual;
  logic signed [ LNS_INT_W-1:0] int_part;
  logic signed [   SCALE_W-1:0] scale;

  logic                         s1_valid;
  logic                         s1_src;
  logic        [CONV_TAG_W-1:0] s1_tag;
  logic                         s1_zero;
  logic                         s1_sign;
  logic        [LNS_FRAC_W-1:0] s1_fraction;
  logic        [RESIDUAL_W-1:0] s1_residual;
  logic        [    LEFT_W-1:0] s1_left;
  logic        [   RIGHT_W-1:0] s1_right;

  assign fraction = req_i.value.log_mag[LNS_FRAC_W-1:0];
  assign step     = fraction[STEP_W-1:0];

  chb_alog_table u_table (
    .segment_i(fraction[LNS_FRAC_W-1-:SEGMENT_W]),
    .lower_o  (lower_node),
    .delta_o  (delta)
  );

  // Residual nodes are never negative, so the interpolated residual is not either
  assign slope_term = RESIDUAL_W'(delta * $signed({1'b0, step}));
  assign residual   = RESIDUAL_W'({lower_node, STEP_W'(0)}) + slope_term;

  // Below 2^-4 the ulp stays 2^-16, so the value is rounded further right instead of shifted left
  assign int_part   = req_i.value.log_mag[LNS_LOG_W-1-:LNS_INT_W];
  assign scale      = SCALE_W'(int_part) + SCALE_W'(SIG_OFFSET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= req_valid_i;
  end

  always_ff @(posedge clk) begin
    s1_src      <= req_i.src;
    s1_tag      <= req_i.tag;
    s1_zero     <= req_i.value.zero;
    s1_sign     <= req_i.value.sign;
    s1_fraction <= fraction;
    s1_residual <= residual;
    s1_left     <= (scale < 0) ? '0 : LEFT_W'(scale);
    s1_right    <= (scale < 0) ? RIGHT_W'(-scale) : '0;
  end

  // ==========================================================================
  // Stage 2: 2^f, round and shift into place
  // ==========================================================================
  logic [   VALUE_W-1:0] linear_term;
  logic [   VALUE_W-1:0] value;
  logic [   VALUE_W-1:0] aligned;
  logic [ALOG_SIG_W-1:0] significand;

  logic                  out_src;
  logic [CONV_TAG_W-1:0] out_tag;
  logic                  out_sign;
  logic [ALOG_SIG_W-1:0] out_significand;
  logic [    LEFT_W-1:0] out_left;

  // 2^f = 1 + f - residual(f)
  assign linear_term = VALUE_W'(s1_fraction) << (VALUE_FRAC - LNS_FRAC_W);
  assign value       = VALUE_W'(1 << VALUE_FRAC) + linear_term - VALUE_W'(s1_residual);

  // Bits shifted out below the half bit cannot change a round half up, so they are dropped
  assign aligned     = value >> s1_right;
  assign significand = ALOG_SIG_W'(((aligned >> (ROUND_BASE - 1)) + 1'b1) >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_o <= 1'b0;
    else rsp_valid_o <= s1_valid;
  end

  always_ff @(posedge clk) begin
    out_src         <= s1_src;
    out_tag         <= s1_tag;
    out_sign        <= s1_sign;
    out_significand <= s1_zero ? '0 : significand;
    out_left        <= s1_left;
  end

  // The final shift follows the register, which holds 18 bits instead of 32
  assign rsp_o.src  = out_src;
  assign rsp_o.tag  = out_tag;
  assign rsp_o.sign = out_sign;
  assign rsp_o.res  = ALOG_OUT_W'(RESULT_W'(out_significand) << out_left);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  // Random power-up state can pass for a clock edge at time 0, so every check
  // is started one edge before it looks at registered state. The reset that
  // follows power-up then cancels the attempt.
  a_value_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i |=> s1_zero || value[VALUE_W-1]);

  a_significand_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i |=> s1_zero || s1_right != '0 || significand[ALOG_SIG_W-1]);

  a_response_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !req_valid_i |-> ##2 !rsp_valid_o);

  a_tag_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i |-> ##2 rsp_valid_o && rsp_o.tag == $past(req_i.tag, 2)
                        && rsp_o.src == $past(req_i.src, 2));
  // verilog_format: on
`endif

endmodule
