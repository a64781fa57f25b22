// ============================================================================
// chb_ram_1r1w.sv : one-write one-read RAM as a flop array
// ============================================================================

module chb_ram_1r1w #(
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned DEPTH  = 32,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              write_en_i,
  input  logic [ADDR_W-1:0] write_addr_i,
  input  logic [ WIDTH-1:0] write_data_i,
  input  logic [ADDR_W-1:0] read_addr_i,
  output logic [ WIDTH-1:0] read_data_o
);

  logic [DEPTH-1:0][WIDTH-1:0] storage;

  // ==========================================================================
  // Rows
  // ==========================================================================
  // Each row loads through its own clock gate, so the flops need no enable
  // mux. The rows have no reset and their contents are undefined until
  // written.
  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    logic             row_clk;
    logic [WIDTH-1:0] row_data;

    chb_clock_gate u_gate (
      .clk      (clk),
      .en_i     (write_en_i && (write_addr_i == ADDR_W'(row))),
      .test_en_i(1'b0),
      .clk_o    (row_clk)
    );

    always_ff @(posedge row_clk) begin
      row_data <= write_data_i;
    end

    assign storage[row] = row_data;
  end

  // ==========================================================================
  // Read port
  // ==========================================================================
  // An AND-OR on a decoded address maps to fewer cells than a mux tree
  logic [DEPTH-1:0] read_select;

  for (genvar row = 0; row < DEPTH; row++) begin : g_select
    assign read_select[row] = (read_addr_i == ADDR_W'(row));
  end

  always_comb begin
    read_data_o = '0;
    for (int row = 0; row < DEPTH; row++) begin
      read_data_o |= {WIDTH{read_select[row]}} & storage[row];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH <= (1 << ADDR_W))
    else $error("chb_ram_1r1w: address too narrow for the depth");
  end

  a_write_in_range :
  assert property (@(posedge clk) write_en_i |-> 32'(write_addr_i) < DEPTH);
`endif

endmodule
