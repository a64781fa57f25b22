// ============================================================================
// fakeregfile_32x46.v : gate-level model of the 32x46 register file macro
// ============================================================================

// Plain Verilog for Icarus. Bits never written since power-up read as X, and
// so does the output after a read clock edge without a read enable, because
// the macro has no reset and does not hold its read data.
module fakeregfile_32x46 (
  rdata_out,
  raddr_in,
  ren_in,
  wdata_in,
  waddr_in,
  wen_in,
  wmask_in,
  rclk,
  wclk
);

  parameter WIDTH = 46;
  parameter DEPTH = 32;
  parameter ADDR_W = 5;

  output reg [WIDTH-1:0] rdata_out;
  input [ADDR_W-1:0] raddr_in;
  input ren_in;
  input [WIDTH-1:0] wdata_in;
  input [ADDR_W-1:0] waddr_in;
  input wen_in;
  input [WIDTH-1:0] wmask_in;
  input rclk;
  input wclk;

  reg [WIDTH-1:0] storage [0:DEPTH-1];
  integer word;
  integer bit_index;

  // Storage starts at X, so a bit keeps X until a write with its mask bit set
  initial begin
    for (word = 0; word < DEPTH; word = word + 1) begin
      storage[word] = {WIDTH{1'bx}};
    end
    rdata_out = {WIDTH{1'bx}};
  end

  // Write under the bit mask. An unknown enable or address may have written
  // any word.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index] === 1'b1) begin
          storage[waddr_in][bit_index] <= wdata_in[bit_index];
        end else if (wmask_in[bit_index] !== 1'b0) begin
          storage[waddr_in][bit_index] <= 1'bx;
        end
      end
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        storage[word] <= {WIDTH{1'bx}};
      end
    end
  end

  // Registered read, X without a read enable, with an unknown address and for
  // the word written on the same edge
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx && !(wen_in !== 1'b0 && raddr_in == waddr_in)) begin
      rdata_out <= storage[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
