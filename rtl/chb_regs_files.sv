// ============================================================================
// chb_regs_files.sv : settings held in register files
// ============================================================================

module chb_regs_files
  import chb_pkg::*;
#(
  parameter chb_cfg_t    CFG       = CHB_CFG_DEFAULT,
  parameter int unsigned CLUSTER_W = $clog2(CFG.num_clusters)
) (
  input logic clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic epoch_last_i,
  input logic main_pending_i,
  input logic table_commit_i,

  input  logic                  setup_i,
  input  logic                  write_i,
  input  logic [          15:0] page_i,
  input  logic [           7:0] block_i,
  input  logic [           7:0] word_i,
  input  logic [APB_DATA_W-1:0] wdata_i,
  output logic                  hit_o,
  output logic                  table_write_o,
  output logic                  late_o,
  output logic [APB_DATA_W-1:0] late_rdata_o,

  input  logic          power_set_read_i,
  input  chb_set_addr_t power_set_addr_i,
  output chb_set_data_t power_set_data_o,
  input  logic          limit_set_read_i,
  input  chb_set_addr_t limit_set_addr_i,
  output chb_set_data_t limit_set_data_o,

  input  logic [                     CLUSTER_W-1:0]             trim_cluster_i,
  output logic [CFG.num_cores/CFG.num_clusters-1:0][TRIM_W-1:0] trim_o
);

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  typedef struct packed {
    addr_t addr;
    data_t mask;
    data_t reset;
  } word_t;

  // ==========================================================================
  // Word layout
  // ==========================================================================
  // Power file words first, then the limit file and the core trims, as in
  // the APB read file
  localparam int unsigned NUM_TRIM_WORDS = NUM_CORES * TRIM_W / APB_DATA_W;
  localparam int unsigned NUM_SET_WORDS = NUM_POWER_SET + NUM_LIMIT_SET;
  localparam int unsigned NUM_WORDS = NUM_SET_WORDS + NUM_TRIM_WORDS;
  localparam int unsigned INDEX_W = $clog2(NUM_WORDS);
  localparam int unsigned POWER_W = $clog2(NUM_POWER_SET);
  localparam int unsigned LIMIT_W = $clog2(NUM_LIMIT_SET);
  localparam int unsigned TRIM_WORD_W = $clog2(NUM_TRIM_WORDS);

  localparam data_t LNS_MASK = 32'h0001_FFFF;
  localparam data_t GAIN_MASK = 32'h0000_0FFF;
  localparam data_t LNS_ZERO_W = 32'h0001_0000;
  localparam data_t LNS_ONE_W = 32'h0000_0000;

  function automatic word_t [NUM_WORDS-1:0] file_words();
    word_t [NUM_WORDS-1:0] words;
    words[PSET_LOG_C]  = '{addr: 12'h320, mask: LNS_MASK, reset: LNS_ZERO_W};
    words[PSET_LEAK_A] = '{addr: 12'h340, mask: LNS_MASK, reset: LNS_ZERO_W};
    for (int w = 0; w < 2; w++) begin
      words[NUM_POWER_SET+32'(LSET_LIMIT)+w] = '{
          addr: 12'h404 + addr_t'(4 * w),
          mask: LNS_MASK,
          reset: LNS_ZERO_W
      };
      words[NUM_POWER_SET+32'(LSET_ALPHA)+w] = '{
          addr: 12'h40C + addr_t'(4 * w),
          mask: LNS_MASK,
          reset: LNS_ZERO_W
      };
      words[NUM_POWER_SET+32'(LSET_KEEP)+w] = '{
          addr: 12'h414 + addr_t'(4 * w),
          mask: LNS_MASK,
          reset: LNS_ONE_W
      };
    end
    words[NUM_POWER_SET+32'(LSET_CURRENT_MAX)] = '{
        addr: 12'h41C,
        mask: LNS_MASK,
        reset: LNS_ZERO_W
    };
    words[NUM_POWER_SET+32'(LSET_GAIN)] = '{addr: 12'h420, mask: GAIN_MASK, reset: '0};
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      words[NUM_POWER_SET+32'(LSET_WEIGHT)+c] = '{
          addr: 12'h440 + addr_t'(4 * c),
          mask: LNS_MASK,
          reset: LNS_ONE_W
      };
    end
    for (int w = 0; w < NUM_TRIM_WORDS; w++) begin
      words[NUM_SET_WORDS+w] = '{addr: 12'h580 + addr_t'(4 * w), mask: '1, reset: '0};
    end
    return words;
  endfunction

  localparam word_t [NUM_WORDS-1:0] WORDS = file_words();

  function automatic addr_t [NUM_WORDS-1:0] file_addresses();
    addr_t [NUM_WORDS-1:0] address;
    for (int k = 0; k < NUM_WORDS; k++) begin
      address[k] = WORDS[k].addr;
    end
    return address;
  endfunction

  function automatic chb_set_data_t [NUM_SET_WORDS-1:0] file_resets();
    chb_set_data_t [NUM_SET_WORDS-1:0] value;
    for (int k = 0; k < NUM_SET_WORDS; k++) begin
      value[k] = WORDS[k].reset[SET_SLOT_W-1:0];
    end
    return value;
  endfunction

  localparam chb_set_data_t [NUM_SET_WORDS-1:0] RESETS = file_resets();

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                    commit;
  logic  [  NUM_WORDS-1:0] select;
  logic  [    INDEX_W-1:0] index;
  logic                    power_hit;
  logic                    limit_hit;
  logic                    trim_hit;
  logic  [    POWER_W-1:0] power_word;
  logic  [    LIMIT_W-1:0] limit_word;
  logic  [TRIM_WORD_W-1:0] trim_word;
  data_t                   write_data;

  chb_regs_decode #(
    .NUM_WORDS(NUM_WORDS),
    .ADDR     (file_addresses())
  ) u_decode (
    .page_i  (page_i),
    .block_i (block_i),
    .word_i  (word_i),
    .select_o(select)
  );

  always_comb begin
    index      = '0;
    write_data = '0;
    for (int k = 0; k < NUM_WORDS; k++) begin
      index |= {INDEX_W{select[k]}} & INDEX_W'(k);
      write_data |= {APB_DATA_W{select[k]}} & WORDS[k].mask & wdata_i;
    end
  end

  assign power_hit     = |select[NUM_POWER_SET-1:0];
  assign limit_hit     = |select[NUM_SET_WORDS-1:NUM_POWER_SET];
  assign trim_hit      = |select[NUM_WORDS-1:NUM_SET_WORDS];
  assign power_word    = index[POWER_W-1:0];
  assign limit_word    = LIMIT_W'(index - INDEX_W'(NUM_POWER_SET));
  assign trim_word     = TRIM_WORD_W'(index - INDEX_W'(NUM_SET_WORDS));
  assign hit_o         = power_hit || limit_hit || trim_hit;
  assign table_write_o = write_i && trim_hit;
  assign commit        = main_pending_i && epoch_last_i;

  // ==========================================================================
  // Unit files
  // ==========================================================================
  // Every file stores a write after acceptance, and takes its data from one
  // register because a write goes to one file only. The register loads only
  // on an accepted write, so it holds the trims through both of their store
  // cycles.
  logic  [ NUM_POWER_SET-1:0] power_programmed;
  logic  [ NUM_LIMIT_SET-1:0] limit_programmed;
  logic  [NUM_TRIM_WORDS-1:0] trim_programmed;
  logic                       load;
  logic                       store_clk;
  data_t                      store_data;

  assign load = write_i && hit_o;

  chb_clock_gate u_store_gate (
    .clk      (clk),
    .en_i     (load),
    .test_en_i(1'b0),
    .clk_o    (store_clk)
  );

  always_ff @(posedge store_clk) begin
    store_data <= write_data;
  end

  chb_regs_setfile #(
    .NUM_WORDS(NUM_POWER_SET),
    .RESET    (RESETS[NUM_POWER_SET-1:0])
  ) u_power_file (
    .clk         (clk),
    .rst_n       (rst_n),
    .commit_i    (commit),
    .write_i     (write_i && power_hit),
    .write_word_i(power_word),
    .store_data_i(store_data[SET_SLOT_W-1:0]),
    .programmed_o(power_programmed),
    .read_i      (power_set_read_i),
    .read_addr_i (power_set_addr_i),
    .read_data_o (power_set_data_o)
  );

  chb_regs_setfile #(
    .NUM_WORDS(NUM_LIMIT_SET),
    .RESET    (RESETS[NUM_SET_WORDS-1:NUM_POWER_SET])
  ) u_limit_file (
    .clk         (clk),
    .rst_n       (rst_n),
    .commit_i    (commit),
    .write_i     (write_i && limit_hit),
    .write_word_i(limit_word),
    .store_data_i(store_data[SET_SLOT_W-1:0]),
    .programmed_o(limit_programmed),
    .read_i      (limit_set_read_i),
    .read_addr_i (limit_set_addr_i),
    .read_data_o (limit_set_data_o)
  );

  chb_regs_trims #(
    .CFG(CFG)
  ) u_trim_file (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_i      (table_commit_i),
    .write_i       (table_write_o),
    .write_word_i  (trim_word),
    .store_data_i  (store_data),
    .load_i        (load),
    .programmed_o  (trim_programmed),
    .trim_cluster_i(trim_cluster_i),
    .trim_o        (trim_o)
  );

  // ==========================================================================
  // APB read file
  // ==========================================================================
  // Written by every accepted write and read in the setup phase of a read,
  // which never meets a write, so the units' read ports are never blocked.
  // Its registered data is driven onto prdata in the access phase.
  logic  [NUM_WORDS-1:0] programmed;
  data_t                 read_file_data;
  data_t                 late_word;
  logic                  late_read;
  logic  [  INDEX_W-1:0] late_index;
  logic                  late_programmed;

  chb_ram_1r1w #(
    .WIDTH(APB_DATA_W),
    .DEPTH(NUM_WORDS)
  ) u_read_file (
    .clk         (clk),
    .write_en_i  (load),
    .write_addr_i(index),
    .write_mask_i('1),
    .write_data_i(write_data),
    .read_en_i   (setup_i && hit_o),
    .read_addr_i (index),
    .read_data_o (read_file_data)
  );

  assign programmed = {trim_programmed, limit_programmed, power_programmed};

  // The access phase takes its selects from flops, so no path runs from the
  // APB inputs to prdata. The flags of a word cannot change between the setup
  // and the access phase of a read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_read       <= 1'b0;
      late_index      <= '0;
      late_programmed <= 1'b0;
    end else begin
      late_read <= setup_i && hit_o;
      if (setup_i) begin
        late_index      <= index;
        late_programmed <= programmed[index];
      end
    end
  end

  assign late_o       = late_read;
  assign late_word    = late_programmed ? read_file_data : WORDS[late_index].reset;
  assign late_rdata_o = {APB_DATA_W{late_read}} & late_word;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select));

  a_flags_held_into_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_read |-> programmed[late_index] == late_programmed);

  c_limit_written_mid_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
    write_i && (select[NUM_POWER_SET+32'(LSET_LIMIT)] || select[NUM_POWER_SET+32'(LSET_LIMIT)+1])
    && !epoch_last_i);
`endif

endmodule
