// ============================================================================
// chb_arb_fixed.sv : two-port fixed-priority request arbiter
// ============================================================================

module chb_arb_fixed #(
  parameter type req_t = logic
) (
  input  logic high_valid_i,
  input  req_t high_req_i,
  output logic high_ready_o,
  input  logic low_valid_i,
  input  req_t low_req_i,
  output logic low_ready_o,
  output logic req_valid_o,
  output req_t req_o
);

  // Downstream never stalls, so the high port is always granted
  assign high_ready_o = 1'b1;
  assign low_ready_o  = !high_valid_i;
  assign req_valid_o  = high_valid_i || low_valid_i;

  always_comb begin
    if (high_valid_i) begin
      req_o     = high_req_i;
      req_o.src = 1'b0;
    end else begin
      req_o     = low_req_i;
      req_o.src = 1'b1;
    end
  end

endmodule
