// ============================================================================
// chb_regs_setfile.sv : two-slot settings register file of one reader
// ============================================================================

module chb_regs_setfile
  import chb_pkg::*;
#(
  parameter int unsigned                   NUM_WORDS = 2,
  parameter int unsigned                   WORD_W    = $clog2(NUM_WORDS),
  parameter chb_set_data_t [NUM_WORDS-1:0] RESET     = '0
) (
  input logic clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic commit_i,

  input  logic                          write_i,
  input  logic          [   WORD_W-1:0] write_word_i,
  // Data of the write accepted in the previous cycle
  input  chb_set_data_t                 store_data_i,
  output logic          [NUM_WORDS-1:0] programmed_o,

  input  logic          read_i,
  // Word numbers past the file are refused by an assertion only
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_set_addr_t read_addr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output chb_set_data_t read_data_o
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned RAM_ADDR_W = WORD_W + $clog2(SLOTS);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;

  // ==========================================================================
  // Slot select, written and valid flags
  // ==========================================================================
  logic [NUM_WORDS-1:0] select;
  logic [NUM_WORDS-1:0] written;
  logic [NUM_WORDS-1:0] valid;
  logic [NUM_WORDS-1:0] flip;
  logic [NUM_WORDS-1:0] write_hit;

  for (genvar k = 0; k < NUM_WORDS; k++) begin : g_word
    assign flip[k]      = commit_i && written[k];
    assign write_hit[k] = write_i && (write_word_i == word_t'(k));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select  <= '0;
      written <= '0;
      valid   <= '0;
    end else begin
      select  <= select ^ flip;
      written <= (written & ~flip) | write_hit;
      valid   <= valid | flip;
    end
  end

  assign programmed_o = valid | written;

  // ==========================================================================
  // Store of an accepted write
  // ==========================================================================
  // Each slot is a word of its own in the macro, and every write is stored in
  // the cycle after acceptance. The slot given at acceptance is the one not
  // named by the select after that edge, so the store never meets the unit's
  // read of the active slot, including a write in cycle 319 with its word
  // flipping on the same edge.
  logic  store;
  word_t store_word;
  logic  store_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store      <= 1'b0;
      store_word <= '0;
    end else begin
      store      <= write_i;
      store_word <= write_word_i;
    end
  end

  assign store_slot = !select[store_word];

  // ==========================================================================
  // Register file
  // ==========================================================================
  word_t         read_word;
  logic          active_slot;
  ram_addr_t     ram_write_addr;
  ram_addr_t     ram_read_addr;
  chb_set_data_t ram_rdata;

  assign read_word      = read_addr_i[WORD_W-1:0];
  assign active_slot    = select[read_word];
  assign ram_write_addr = {store_slot, store_word};
  assign ram_read_addr  = {active_slot, read_word};

  chb_ram_1r1w #(
    .WIDTH(SET_SLOT_W),
    .DEPTH(SLOTS * NUM_WORDS)
  ) u_ram (
    .clk         (clk),
    .write_en_i  (store),
    .write_addr_i(ram_write_addr),
    .write_mask_i('1),
    .write_data_i(store_data_i),
    .read_en_i   (read_i),
    .read_addr_i (ram_read_addr),
    .read_data_o (ram_rdata)
  );

  // ==========================================================================
  // Unit read
  // ==========================================================================
  // A word without a commit since reset reads its reset value
  logic          from_ram;
  chb_set_data_t reset_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_ram <= 1'b0;
    end else begin
      from_ram <= valid[read_word];
    end
  end

  always_ff @(posedge clk) begin
    reset_data <= RESET[read_word];
  end

  assign read_data_o = from_ram ? ram_rdata : reset_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_read_defined :
  assert property (@(posedge clk) disable iff (!rst_n) read_i |-> 32'(read_addr_i) < NUM_WORDS);

  a_write_defined :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> 32'(write_word_i) < NUM_WORDS);

  a_store_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    store && read_i |-> ram_write_addr != ram_read_addr);

  a_stored_word_written :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> written[store_word]);

  c_store_while_read :
  cover property (@(posedge clk) disable iff (!rst_n) store && read_i && store_word == read_word);

  c_write_on_flip :
  cover property (@(posedge clk) disable iff (!rst_n)
    write_i && flip[write_word_i] && read_i && read_word == write_word_i);
`endif

endmodule
