// ============================================================================
// chb_regs_decode.sv : register word selects from predecoded address lines
// ============================================================================

module chb_regs_decode
  import chb_pkg::*;
#(
  parameter int unsigned                                 NUM_WORDS = 1,
  parameter logic        [NUM_WORDS-1:0][APB_ADDR_W-1:0] ADDR      = '0
) (
  input  logic [         15:0] page_i,
  input  logic [          7:0] block_i,
  input  logic [          7:0] word_i,
  output logic [NUM_WORDS-1:0] select_o
);

  for (genvar k = 0; k < NUM_WORDS; k++) begin : g_select
    assign select_o[k] = page_i[ADDR[k][11:8]] && block_i[ADDR[k][7:5]] && word_i[ADDR[k][4:2]];
  end

endmodule
