// ============================================================================
// chb_clock_gate.sv : latch-based clock gate behavioural model
// ============================================================================

module chb_clock_gate (
  input  logic clk,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);

  logic en_latched;

  // Transparent while the clock is low, so the enable is stable while it is high
  always_latch begin
    if (!clk) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk && en_latched;

endmodule
