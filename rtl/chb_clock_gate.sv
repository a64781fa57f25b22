// ============================================================================
// chb_clock_gate.sv : clock gate wrapper with latch-and-AND model
// ============================================================================

module chb_clock_gate (
  input  logic clk,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);

`ifdef CHB_CLOCK_GATE_CELL

  // Library integrated clock gate, supplied by the synthesis flow
  OPENROAD_CLKGATE u_cell (
    .CK (clk),
    .E  (en_i | test_en_i),
    .GCK(clk_o)
  );

`else

  logic en_latched;

  // Transparent while the clock is low, so the enable is stable while it is high
  always_latch begin
    if (!clk) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk && en_latched;

`endif

endmodule
