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
  input  chb_set_data_t                 write_data_i,
  output logic          [NUM_WORDS-1:0] programmed_o,

  input  logic          read_i,
  // Word numbers past the file are refused by an assertion only
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_set_addr_t read_addr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output chb_set_data_t read_data_o
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned WIDTH = SLOTS * SET_SLOT_W;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SLOTS-1:0] slots_t;
  typedef chb_set_data_t [SLOTS-1:0] pair_t;

  // ==========================================================================
  // Slot select, written and valid flags
  // ==========================================================================
  logic   [NUM_WORDS-1:0] select;
  logic   [NUM_WORDS-1:0] written;
  logic   [NUM_WORDS-1:0] valid;
  logic   [NUM_WORDS-1:0] flip;
  logic   [NUM_WORDS-1:0] write_hit;
  logic                   write_slot;
  slots_t                 write_slots;

  for (genvar k = 0; k < NUM_WORDS; k++) begin : g_word
    assign flip[k]      = commit_i && written[k];
    assign write_hit[k] = write_i && (write_word_i == word_t'(k));
  end

  // A write in cycle 319 takes the slot that is free after this edge's flips
  assign write_slot  = !(select[write_word_i] ^ flip[write_word_i]);
  assign write_slots = slots_t'(1) << write_slot;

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
  // Write buffer
  // ==========================================================================
  // The macro gives no defined data for a word that is read and written in
  // the same cycle, so a write that meets a unit read of its word waits here.
  // A second write to the buffered word merges into it, which covers the
  // other slot after a commit.
  word_t  buffer_word;
  slots_t buffer_slots;
  pair_t  buffer_data;
  word_t  read_word;
  logic   buffer_busy;
  logic   buffer_blocked;
  logic   write_blocked;
  logic   merge;
  logic   drain;
  logic   direct;
  logic   load;

  assign read_word      = read_addr_i[WORD_W-1:0];
  assign buffer_busy    = |buffer_slots;
  assign buffer_blocked = read_i && (read_word == buffer_word);
  assign write_blocked  = read_i && (read_word == write_word_i);
  assign merge          = write_i && buffer_busy && (write_word_i == buffer_word);
  assign drain          = buffer_busy && !buffer_blocked;
  assign direct         = write_i && !merge && !drain && !write_blocked;
  assign load           = write_i && !direct && !(merge && drain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_slots <= '0;
      buffer_word  <= '0;
    end else if (load) begin
      buffer_slots <= merge ? (buffer_slots | write_slots) : write_slots;
      buffer_word  <= write_word_i;
    end else if (drain) begin
      buffer_slots <= '0;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_buffer_slot
    always_ff @(posedge clk) begin
      if (load && write_slots[s]) begin
        buffer_data[s] <= write_data_i;
      end
    end
  end

  // ==========================================================================
  // Register file
  // ==========================================================================
  logic               ram_write;
  word_t              ram_word;
  slots_t             ram_slots;
  pair_t              ram_data;
  logic   [WIDTH-1:0] ram_mask;
  pair_t              ram_rdata;

  assign ram_write = drain || direct;
  assign ram_word  = direct ? write_word_i : buffer_word;

  always_comb begin
    ram_slots = buffer_slots;
    if (direct) begin
      ram_slots = write_slots;
    end else if (merge) begin
      ram_slots = buffer_slots | write_slots;
    end
    for (int s = 0; s < SLOTS; s++) begin
      ram_data[s] = ((direct || merge) && write_slots[s]) ? write_data_i : buffer_data[s];
      ram_mask[s*SET_SLOT_W+:SET_SLOT_W] = {SET_SLOT_W{ram_slots[s]}};
    end
  end

  chb_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(NUM_WORDS)
  ) u_ram (
    .clk         (clk),
    .write_en_i  (ram_write),
    .write_addr_i(ram_word),
    .write_mask_i(ram_mask),
    .write_data_i(ram_data),
    .read_en_i   (read_i),
    .read_addr_i (read_word),
    .read_data_o (ram_rdata)
  );

  // ==========================================================================
  // Unit read
  // ==========================================================================
  // The active slot of a buffered write is forwarded, and a word without a
  // commit since reset reads its reset value, so the macro is read only where
  // it holds the word.
  logic          active_slot;
  logic          forward;
  logic          from_ram;
  logic          ram_slot;
  chb_set_data_t held_data;

  assign active_slot = select[read_word];
  assign forward     = buffer_busy && (buffer_word == read_word) && buffer_slots[active_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_ram <= 1'b0;
      ram_slot <= 1'b0;
    end else if (read_i) begin
      from_ram <= valid[read_word] && !forward;
      ram_slot <= active_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (read_i) begin
      held_data <= (valid[read_word] && forward) ? buffer_data[active_slot] : RESET[read_word];
    end
  end

  assign read_data_o = from_ram ? ram_rdata[ram_slot] : held_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_read_defined :
  assert property (@(posedge clk) disable iff (!rst_n) read_i |-> 32'(read_addr_i) < NUM_WORDS);

  a_write_defined :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> 32'(write_word_i) < NUM_WORDS);

  a_no_write_of_read_word :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write && read_i |-> ram_word != read_word);

  a_write_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> direct || load || merge);

  a_buffered_word_written :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_busy |-> programmed_o[buffer_word]);

  c_write_buffered :
  cover property (@(posedge clk) disable iff (!rst_n) write_i && write_blocked);

  c_buffer_across_commit :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_busy && commit_i && buffer_blocked);

  c_merge_other_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    merge && ((buffer_slots & write_slots) == '0));

  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n) read_i && valid[read_word] && forward);
`endif

endmodule
