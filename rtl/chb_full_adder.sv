// ============================================================================
// chb_full_adder.sv : full adder cell with inverted outputs
// ============================================================================

module chb_full_adder (
  input  logic a_i,
  input  logic b_i,
  input  logic carry_i,
  output logic carry_n_o,
  output logic sum_n_o
);

`ifdef CHB_ADDER_CELL

  // The flow maps no adders to cells, and abc builds a full adder from
  // three or four gates, so the library cell is placed by hand
  FAx1_ASAP7_75t_R u_cell (
    .A  (a_i),
    .B  (b_i),
    .CI (carry_i),
    .CON(carry_n_o),
    .SN (sum_n_o)
  );

`else

  assign carry_n_o = ~((a_i & b_i) | (a_i & carry_i) | (b_i & carry_i));
  assign sum_n_o   = ~(a_i ^ b_i ^ carry_i);

`endif

endmodule
