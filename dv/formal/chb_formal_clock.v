// ============================================================================
// chb_formal_clock.v : clock that toggles on every proof step
// ============================================================================

// Read with read_verilog -formal, because only that frontend has $global_clock
module chb_formal_clock (
  input clk
);

  reg last = 1'b0;

  always @($global_clock) begin
    last <= clk;
    assume (last != clk);
  end

endmodule
