// ============================================================================
// chb_sync.sv : multi-bit two-flop synchronizer wrapper
// ============================================================================

module chb_sync #(
  parameter int unsigned             WIDTH       = 1,
  parameter int unsigned             STAGES      = 2,
  parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o
);

  // Each bit is synchronized on its own; callers pass independent signals only
  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("chb_sync: at least two stages");
  end
`endif

endmodule
