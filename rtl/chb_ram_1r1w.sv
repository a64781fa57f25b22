// ============================================================================
// chb_ram_1r1w.sv : one-write one-read register file wrapper
// ============================================================================

module chb_ram_1r1w #(
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned DEPTH  = 32,
  parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              write_en_i,
  input  logic [ADDR_W-1:0] write_addr_i,
  input  logic [ WIDTH-1:0] write_mask_i,
  input  logic [ WIDTH-1:0] write_data_i,
  input  logic              read_en_i,
  input  logic [ADDR_W-1:0] read_addr_i,
  output logic [ WIDTH-1:0] read_data_o
);

`ifdef CHB_RAM_MACRO

  // ==========================================================================
  // Platform register file
  // ==========================================================================
  localparam int unsigned MACRO_WIDTH = 46;
  localparam int unsigned MACRO_ADDR_W = 5;

  logic [MACRO_WIDTH-1:0] macro_rdata;

  fakeregfile_32x46 u_macro (
    .rclk     (clk),
    .wclk     (clk),
    .wen_in   (write_en_i),
    .waddr_in (MACRO_ADDR_W'(write_addr_i)),
    .wmask_in (MACRO_WIDTH'(write_mask_i)),
    .wdata_in (MACRO_WIDTH'(write_data_i)),
    .ren_in   (read_en_i),
    .raddr_in (MACRO_ADDR_W'(read_addr_i)),
    .rdata_out(macro_rdata)
  );

  assign read_data_o = macro_rdata[WIDTH-1:0];

  // Unused data bits are never written and never read
  // verilator lint_off UNUSEDSIGNAL
  logic unused_rdata;
  assign unused_rdata = ^macro_rdata;
  // verilator lint_on UNUSEDSIGNAL

`else

  // ==========================================================================
  // Model with the macro's ports and timing
  // ==========================================================================
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (write_en_i) begin
      storage[write_addr_i] <= (storage[write_addr_i] & ~write_mask_i) |
                               (write_data_i & write_mask_i);
    end
  end

`ifdef SYNTHESIS
  always_ff @(posedge clk) begin
    if (read_en_i) begin
      read_data_o <= storage[read_addr_i];
    end
  end
`else
  // Bits never written since power-up read as X, and so does the output of a
  // cycle without a read, as the macro gives neither a reset nor a hold.
  logic [WIDTH-1:0] written[DEPTH];

  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      written[word] = '0;
    end
  end

  always @(posedge clk) begin
    if (write_en_i && 32'(write_addr_i) < DEPTH) begin
      written[write_addr_i] <= written[write_addr_i] | write_mask_i;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en_i) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        read_data_o[bit_index] <= written[read_addr_i][bit_index] ?
            storage[read_addr_i][bit_index] : 1'bx;
      end
    end else begin
      read_data_o <= 'x;
    end
  end
`endif

`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH <= (1 << ADDR_W))
    else $error("chb_ram_1r1w: address too narrow for the depth");
`ifdef CHB_RAM_MACRO
    assert (WIDTH <= 46 && DEPTH <= 32)
    else $error("chb_ram_1r1w: array larger than the register file macro");
`endif
  end

  // Icarus, which runs the wrapper bench with four-state values, has no
  // concurrent assertions
`ifndef __ICARUS__
  a_write_in_range :
  assert property (@(posedge clk) write_en_i |-> 32'(write_addr_i) < DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) read_en_i |-> 32'(read_addr_i) < DEPTH);

  // The macro gives no defined data for a word read while it is written
  a_no_read_during_write :
  assert property (@(posedge clk) !(write_en_i && read_en_i && write_addr_i == read_addr_i));
`endif
`endif

endmodule
