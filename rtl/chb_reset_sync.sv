// ============================================================================
// chb_reset_sync.sv : asynchronous assert, synchronous release reset
// ============================================================================

module chb_reset_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n_i,
  output logic rst_n_o
);

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  // Assert through the gate as a level. A reset that is low from time zero gives
  // the flops no falling edge in simulation, and they could power up released.
  assign rst_n_o = stage_q[STAGES-1] && rst_n_i;

`ifndef SYNTHESIS
  a_assert_at_once :
  assert property (@(posedge clk) !rst_n_i |-> !rst_n_o);
`endif

endmodule
