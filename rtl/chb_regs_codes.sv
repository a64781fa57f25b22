// ============================================================================
// chb_regs_codes.sv : register-file copy of the present core codes
// ============================================================================

module chb_regs_codes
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

  input  logic                  setup_i,
  input  logic [          15:0] page_i,
  input  logic [           7:0] block_i,
  input  logic [           7:0] word_i,
  output logic                  hit_o,
  output logic [APB_DATA_W-1:0] rdata_o,
  output logic                  late_o,
  output logic [APB_DATA_W-1:0] late_rdata_o,

  input logic [                     CLUSTER_W-1:0]              code_cluster_i,
  input logic [CFG.num_cores/CFG.num_clusters-1:0][VCODE_W-1:0] code_payload_i
);

  localparam int unsigned ROW_W = CORES_PER_CLUSTER * VCODE_W;
  localparam int unsigned ROW_ADDR_W = $clog2(NUM_CLUSTERS);

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [ROW_W-1:0] row_t;

  localparam row_t BOOT_CODES = {CORES_PER_CLUSTER{VCODE_W'(CFG.boot_core_vcode)}};

  // ==========================================================================
  // Address decode
  // ==========================================================================
  function automatic addr_t [NUM_CLUSTERS-1:0] code_addresses();
    addr_t [NUM_CLUSTERS-1:0] address;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      address[c] = 12'h920 + addr_t'(4 * c);
    end
    return address;
  endfunction

  logic      [NUM_CLUSTERS-1:0] select;
  row_addr_t                    index;

  chb_regs_decode #(
    .NUM_WORDS(NUM_CLUSTERS),
    .ADDR     (code_addresses())
  ) u_decode (
    .page_i  (page_i),
    .block_i (block_i),
    .word_i  (word_i),
    .select_o(select)
  );

  always_comb begin
    index = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      index |= {ROW_ADDR_W{select[c]}} & row_addr_t'(c);
    end
  end

  assign hit_o = |select;

  // ==========================================================================
  // Load buffer
  // ==========================================================================
  // The codes loaded on an edge are stored in the next cycle. A word is
  // written only from the buffer, so the macro never sees a store in the
  // cycle of its load, and a read of the buffered word takes the buffer.
  row_addr_t                    load_row;
  row_t                         load_codes;
  logic                         store;
  logic      [NUM_CLUSTERS-1:0] written;
  logic                         bypass;

  always_ff @(posedge clk) begin
    load_row   <= row_addr_t'(code_cluster_i);
    load_codes <= code_payload_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store   <= 1'b0;
      written <= '0;
    end else begin
      store   <= 1'b1;
      written <= written | ({NUM_CLUSTERS{store}} & (NUM_CLUSTERS'(1) << load_row));
    end
  end

  assign bypass = store && (load_row == index);

  // ==========================================================================
  // Register file
  // ==========================================================================
  row_t ram_rdata;

  chb_ram_1r1w #(
    .WIDTH(ROW_W),
    .DEPTH(NUM_CLUSTERS)
  ) u_ram (
    .clk         (clk),
    .write_en_i  (store),
    .write_addr_i(load_row),
    .write_mask_i('1),
    .write_data_i(load_codes),
    .read_en_i   (setup_i && hit_o && !bypass),
    .read_addr_i (index),
    .read_data_o (ram_rdata)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The buffered word goes out with the setup-phase read data. Every other
  // word is read from the file in the setup phase and driven in the access
  // phase, or reads the boot codes until its first store after reset.
  logic late_file;
  logic late_boot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_file <= 1'b0;
      late_boot <= 1'b0;
    end else begin
      late_file <= setup_i && hit_o && !bypass && written[index];
      late_boot <= setup_i && hit_o && !bypass && !written[index];
    end
  end

  assign rdata_o = APB_DATA_W'({ROW_W{hit_o && bypass}} & load_codes);
  assign late_o = late_file || late_boot;
  assign late_rdata_o = APB_DATA_W'(({ROW_W{late_file}} & ram_rdata) | ({ROW_W{late_boot}} & BOOT_CODES));

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_cores / CFG.num_clusters == CORES_PER_CLUSTER && CFG.num_clusters <= NUM_CLUSTERS)
    else $error("chb_regs_codes: four cores per cluster, at most the product's clusters");
  end

  a_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select));

  a_load_defined :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(code_cluster_i) < NUM_CLUSTERS);

  a_one_late_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(late_file && late_boot));

  c_read_of_buffered_word :
  cover property (@(posedge clk) disable iff (!rst_n) setup_i && hit_o && bypass);

  c_read_before_store :
  cover property (@(posedge clk) disable iff (!rst_n) setup_i && hit_o && !bypass && !written[index]);
`endif

endmodule
