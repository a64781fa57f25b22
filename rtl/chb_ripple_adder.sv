// ============================================================================
// chb_ripple_adder.sv : ripple-carry adder on full adder cells
// ============================================================================

module chb_ripple_adder #(
  parameter int unsigned A_W   = 8,
  parameter int unsigned B_W   = 8,
  parameter bit          PHASE = 1'b0
) (
  input  logic [A_W-1:0] a_i,
  input  logic [B_W-1:0] b_i,
  output logic [  A_W:0] sum_o
);

  // Carries alternate in polarity from bit to bit because the cell inverts
  // both outputs. With PHASE clear, odd bits take true operands and even bits
  // inverted ones, and their sums come out inverted and true. An adder that
  // takes the sums of another at the same bit positions should use the other
  // PHASE, so the inverters between the two cancel in synthesis.
  logic [A_W:1] carry;

  assign sum_o[0] = a_i[0] ^ b_i[0];
  assign carry[1] = a_i[0] & b_i[0];

  for (genvar bit_index = 1; bit_index < A_W; bit_index++) begin : g_bit
    if (bit_index < B_W) begin : g_full
      logic carry_n;
      logic sum_n;

      if ((bit_index % 2 == 1) != PHASE) begin : g_true
        chb_full_adder u_cell (
          .a_i      (a_i[bit_index]),
          .b_i      (b_i[bit_index]),
          .carry_i  (carry[bit_index]),
          .carry_n_o(carry_n),
          .sum_n_o  (sum_n)
        );

        assign carry[bit_index+1] = !carry_n;
        assign sum_o[bit_index]   = !sum_n;
      end else begin : g_inverted
        chb_full_adder u_cell (
          .a_i      (!a_i[bit_index]),
          .b_i      (!b_i[bit_index]),
          .carry_i  (!carry[bit_index]),
          .carry_n_o(carry_n),
          .sum_n_o  (sum_n)
        );

        assign carry[bit_index+1] = carry_n;
        assign sum_o[bit_index]   = sum_n;
      end
    end else begin : g_half
      assign sum_o[bit_index]   = a_i[bit_index] ^ carry[bit_index];
      assign carry[bit_index+1] = a_i[bit_index] & carry[bit_index];
    end
  end

  assign sum_o[A_W] = carry[A_W];

`ifndef SYNTHESIS
  initial begin
    assert (A_W >= B_W && B_W >= 1)
    else $error("chb_ripple_adder: A_W must be at least B_W");
  end
`endif

endmodule
