// ============================================================================
// chb_regs_trims.sv : two-slot core trim file read by the DVFS engine
// ============================================================================

module chb_regs_trims
  import chb_pkg::*;
#(
  parameter chb_cfg_t    CFG       = CHB_CFG_DEFAULT,
  parameter int unsigned NUM_WORDS = NUM_CORES * TRIM_W / APB_DATA_W,
  parameter int unsigned WORD_W    = $clog2(NUM_WORDS),
  parameter int unsigned CLUSTER_W = $clog2(CFG.num_clusters)
) (
  input logic clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic commit_i,

  input  logic                  write_i,
  input  logic [    WORD_W-1:0] write_word_i,
  // Data of the last accepted write, held until the next one
  input  logic [APB_DATA_W-1:0] store_data_i,
  // Any write of the files accepted in this cycle, which reloads the data.
  // Only an assertion reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                  load_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [ NUM_WORDS-1:0] programmed_o,

  input  logic [                     CLUSTER_W-1:0]             trim_cluster_i,
  output logic [CFG.num_cores/CFG.num_clusters-1:0][TRIM_W-1:0] trim_o
);

  localparam int unsigned HALVES = NUM_CLUSTERS / NUM_WORDS;
  localparam int unsigned HALF_W = $clog2(HALVES);
  localparam int unsigned ROW_W = CORES_PER_CLUSTER * TRIM_W;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned ADDR_W = WORD_W + HALF_W;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic [ROW_W-1:0] row_t;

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
  // A word holds the trims of two clusters, and each cluster is a row of its
  // own, so a write takes two store cycles. A half is stored unless the engine
  // reads its row in that cycle, lower half first. While the engine reads the
  // clusters in turn, both halves are stored by the second cycle after
  // acceptance, before the next write can be accepted.
  logic  [HALVES-1:0] pending;
  logic  [HALVES-1:0] free;
  logic  [HALVES-1:0] stored;
  word_t              store_word;
  logic               store_slot;
  logic               store;
  half_t              store_half;
  word_t              read_word;
  half_t              read_half;

  assign {read_word, read_half} = ADDR_W'(trim_cluster_i);

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign free[h] = pending[h] && !((read_word == store_word) && (read_half == half_t'(h)));
  end

  always_comb begin
    store_half = '0;
    for (int h = HALVES - 1; h >= 0; h--) begin
      if (free[h]) begin
        store_half = half_t'(h);
      end
    end
  end

  assign store  = |free;
  assign stored = {HALVES{store}} & (HALVES'(1) << store_half);

  // The slot is the one that is not active after the acceptance edge, which
  // a commit in the next cycle may make active before the second store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending    <= '0;
      store_word <= '0;
      store_slot <= 1'b0;
    end else if (write_i) begin
      pending    <= '1;
      store_word <= write_word_i;
      store_slot <= !(select[write_word_i] ^ flip[write_word_i]);
    end else begin
      pending <= pending & ~stored;
    end
  end

  // ==========================================================================
  // Register file
  // ==========================================================================
  logic [     ADDR_W-1:0] ram_write_addr;
  logic [SLOTS*ROW_W-1:0] ram_write_mask;
  logic [SLOTS*ROW_W-1:0] ram_write_data;
  logic [     ADDR_W-1:0] ram_read_addr;
  logic [SLOTS*ROW_W-1:0] ram_rdata;
  row_t                   store_row;

  assign store_row = store_data_i[ROW_W*store_half+:ROW_W];
  assign ram_write_addr = {store_word, store_half};
  assign ram_write_mask = store_slot ? {{ROW_W{1'b1}}, {ROW_W{1'b0}}} : {{ROW_W{1'b0}}, {ROW_W{1'b1}}};
  assign ram_write_data = {SLOTS{store_row}};
  assign ram_read_addr = {read_word, read_half};

  chb_ram_1r1w #(
    .WIDTH(SLOTS * ROW_W),
    .DEPTH(NUM_CLUSTERS)
  ) u_ram (
    .clk         (clk),
    .write_en_i  (store),
    .write_addr_i(ram_write_addr),
    .write_mask_i(ram_write_mask),
    .write_data_i(ram_write_data),
    .read_en_i   (1'b1),
    .read_addr_i (ram_read_addr),
    .read_data_o (ram_rdata)
  );

  // ==========================================================================
  // Engine read
  // ==========================================================================
  // A row read while its half is still pending has a stale slot in the file.
  // When that slot is active in the next cycle, the trims come from the held
  // write data instead. The choice is made in the read cycle from the flags and
  // slot as they will be after the edge, so the engine's path starts at a flop
  // and not at the store slot, whose flop also drives the write mask.
  logic  [NUM_WORDS-1:0] select_next;
  logic  [NUM_WORDS-1:0] valid_next;
  logic                  store_slot_next;
  logic                  bypass_next;
  half_t                 last_half;
  logic                  take_store;
  logic                  take_high;
  logic                  take_low;

  assign select_next = select ^ flip;
  assign valid_next = valid | flip;
  assign store_slot_next = write_i ? !(select[write_word_i] ^ flip[write_word_i]) : store_slot;
  assign bypass_next     = pending[read_half] && (store_word == read_word)
                         && (select_next[read_word] == store_slot_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_half  <= '0;
      take_store <= 1'b0;
      take_high  <= 1'b0;
      take_low   <= 1'b0;
    end else begin
      last_half  <= read_half;
      take_store <= valid_next[read_word] && bypass_next;
      take_high  <= valid_next[read_word] && !bypass_next && select_next[read_word];
      take_low   <= valid_next[read_word] && !bypass_next && !select_next[read_word];
    end
  end

  assign trim_o = ({ROW_W{take_store}} & store_data_i[ROW_W*last_half+:ROW_W])
                | ({ROW_W{take_high}} & ram_rdata[ROW_W+:ROW_W])
                | ({ROW_W{take_low}} & ram_rdata[0+:ROW_W]);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_cores / CFG.num_clusters == CORES_PER_CLUSTER && CFG.num_clusters <= NUM_CLUSTERS)
    else $error("chb_regs_trims: four cores per cluster, at most the product's clusters");
  end

  a_row_defined :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(trim_cluster_i) < NUM_CLUSTERS);

  // The held data and slot feed stores and bypasses until every half is stored
  a_stored_before_next_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |-> (pending & ~stored) == '0);

  a_stored_in_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      write_i, 2
  ) |-> (pending & ~stored) == '0);

  a_slots_change_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_i |=> $stable(
      select
  ) && $stable(
      valid
  ));

  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) take_store);

  c_store_waits_for_read :
  cover property (@(posedge clk) disable iff (!rst_n) pending[0] && !free[0] && free[1]);
`endif

endmodule
