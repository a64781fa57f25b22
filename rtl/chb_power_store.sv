// ============================================================================
// chb_power_store.sv : power model operand stores
// ============================================================================

module chb_power_store
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic clk,
  // rst_n also opens the clock gates
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input logic                   act_write_i,
  input logic                   core_write_i,
  input logic                   rail_write_i,
  input logic     [        4:0] log_index_i,
  input logic     [VCODE_W-1:0] high_code_i,
  // Converter results are positive, so their sign is not stored
  /* verilator lint_off UNUSEDSIGNAL */
  input chb_lns_t               log_result_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input logic           result_valid_i,
  input chb_lns_t       result_i,
  input logic           a_write_i,
  input logic           b_write_i,
  input logic     [4:0] write_word_i,
  input logic           power_write_i,

  input logic       a_fetch_i,
  input logic [4:0] a_word_i,
  input logic       b_fetch_i,
  input logic [4:0] b_word_i,
  input logic       act_fetch_i,
  input logic [4:0] act_core_i,

  input logic log_v_write_i,

  output chb_lns_t                                   a_operand_o,
  output chb_lns_t                                   b_operand_o,
  output chb_lns_t                                   act_operand_o,
  output chb_lns_t                                   core_operand_o,
  output logic     [         VCODE_W-1:0]            high_code_o,
  output chb_lns_t [CFG.num_clusters-1:0]            power_o,
  output chb_lns_t                                   result_o,
  output logic     [CFG.num_clusters-1:0][LNS_W-1:0] log_v_o
);

  localparam int unsigned NC = CFG.num_cores;
  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned STORE_DEPTH = 32;

  // Log of a positive value, stored without its sign
  typedef struct packed {
    logic                        zero;
    logic signed [LNS_LOG_W-1:0] log_mag;
  } magnitude_t;

  function automatic chb_lns_t positive(input magnitude_t value);
    return '{zero: value.zero, sign: 1'b0, log_mag: value.log_mag};
  endfunction

  magnitude_t log_magnitude;

  assign log_magnitude = '{zero: log_result_i.zero, log_mag: log_result_i.log_mag};

  // ==========================================================================
  // Result register
  // ==========================================================================
  // Every result passes through this register. It feeds an operand whose producer returned in
  // the cycle of the fetch, and it holds the die power from the end of a run to publication,
  // because no result of the next run arrives before that boundary.
  logic result_clk;

  chb_clock_gate u_gate_result (
    .clk      (clk),
    .en_i     (result_valid_i || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (result_clk)
  );

  always_ff @(posedge result_clk) begin
    result_o <= result_i;
  end

  // ==========================================================================
  // Operand stores
  // ==========================================================================
  // A result whose word is fetched in the cycle it returns is taken from the result register,
  // because the register file must not read a word in the cycle it is written.
  logic           b_write;
  logic     [4:0] b_write_word;
  chb_lns_t       b_write_data;
  logic           a_bypass;
  logic           b_bypass;
  logic           a_bypass_q;
  logic           b_bypass_q;
  chb_lns_t       a_data;
  chb_lns_t       b_data;

  assign b_write      = b_write_i || rail_write_i;
  assign b_write_word = rail_write_i ? log_index_i : write_word_i;
  assign b_write_data = rail_write_i ? positive(log_magnitude) : result_i;

  assign a_bypass     = a_fetch_i && a_write_i && (write_word_i == a_word_i);
  assign b_bypass     = b_fetch_i && b_write_i && (write_word_i == b_word_i);

  chb_ram_1r1w #(
    .WIDTH(LNS_W),
    .DEPTH(STORE_DEPTH)
  ) u_store_a (
    .clk         (clk),
    .write_en_i  (a_write_i),
    .write_addr_i(write_word_i),
    .write_mask_i({LNS_W{1'b1}}),
    .write_data_i(result_i),
    .read_en_i   (a_fetch_i && !a_bypass),
    .read_addr_i (a_word_i),
    .read_data_o (a_data)
  );

  chb_ram_1r1w #(
    .WIDTH(LNS_W),
    .DEPTH(STORE_DEPTH)
  ) u_store_b (
    .clk         (clk),
    .write_en_i  (b_write),
    .write_addr_i(b_write_word),
    .write_mask_i({LNS_W{1'b1}}),
    .write_data_i(b_write_data),
    .read_en_i   (b_fetch_i && !b_bypass),
    .read_addr_i (b_word_i),
    .read_data_o (b_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_bypass_q <= 1'b0;
      b_bypass_q <= 1'b0;
    end else begin
      a_bypass_q <= a_bypass;
      b_bypass_q <= b_bypass;
    end
  end

  assign a_operand_o = a_bypass_q ? result_o : a_data;
  assign b_operand_o = b_bypass_q ? result_o : b_data;

  // ==========================================================================
  // Activity store
  // ==========================================================================
  // Word k: log activity in the low field, core log above it, and in the last word of each
  // cluster the highest core code of that cluster on top
  typedef struct packed {
    logic [VCODE_W-1:0] high_code;
    magnitude_t         core_log;
    magnitude_t         activity;
  } act_word_t;

  localparam int unsigned ACT_WORD_W = $bits(act_word_t);

  act_word_t act_write_data;
  act_word_t act_write_mask;
  act_word_t act_data;

  assign act_write_data = '{
          high_code: high_code_i,
          core_log: log_magnitude,
          activity: log_magnitude
      };

  always_comb begin
    act_write_mask           = '0;
    act_write_mask.activity  = {$bits(magnitude_t) {act_write_i}};
    act_write_mask.core_log  = {$bits(magnitude_t) {core_write_i}};
    act_write_mask.high_code = {VCODE_W{core_write_i && log_index_i[1:0] == 2'd3}};
  end

  chb_ram_1r1w #(
    .WIDTH(ACT_WORD_W),
    .DEPTH(NC)
  ) u_store_act (
    .clk         (clk),
    .write_en_i  (act_write_i || core_write_i),
    .write_addr_i(log_index_i),
    .write_mask_i(act_write_mask),
    .write_data_i(act_write_data),
    .read_en_i   (act_fetch_i),
    .read_addr_i (act_core_i),
    .read_data_o (act_data)
  );

  assign act_operand_o  = positive(act_data.activity);
  assign core_operand_o = positive(act_data.core_log);
  assign high_code_o    = act_data.high_code;

  // ==========================================================================
  // Cluster powers and voltage logs
  // ==========================================================================
  // Both are read in parallel, so they stay in flops. Each is a queue that takes the clusters in
  // order, so after the eighth entry cluster c sits in entry c. A voltage log is taken from
  // operand B when the cluster power request is formed.
  logic                 power_clk;
  logic                 volt_clk;
  chb_lns_t   [NCL-1:0] power_queue;
  magnitude_t [NCL-1:0] volt_queue;

  chb_clock_gate u_gate_power (
    .clk      (clk),
    .en_i     (power_write_i || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (power_clk)
  );

  chb_clock_gate u_gate_volt (
    .clk      (clk),
    .en_i     (log_v_write_i || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (volt_clk)
  );

  always_ff @(posedge power_clk) begin
    power_queue <= {result_i, power_queue[NCL-1:1]};
  end

  always_ff @(posedge volt_clk) begin
    volt_queue <= {
      magnitude_t'{zero: b_operand_o.zero, log_mag: b_operand_o.log_mag}, volt_queue[NCL-1:1]
    };
  end

  assign power_o = power_queue;

  for (genvar c = 0; c < NCL; c++) begin : g_volt
    assign log_v_o[c] = positive(volt_queue[c]);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_log_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {act_write_i, core_write_i, rail_write_i}
  ));

  // A rail log is written alone and never into a word fetched in the same cycle
  a_rail_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rail_write_i |-> !b_write_i && !b_fetch_i);

  a_rail_index :
  assert property (@(posedge clk) disable iff (!rst_n) rail_write_i |-> log_index_i < 5'(NCL));

  a_store_no_read_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(a_fetch_i && !a_bypass && a_write_i && a_word_i == write_word_i)
    && !(b_fetch_i && !b_bypass && b_write && b_word_i == b_write_word));

  a_act_no_read_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (act_write_i || core_write_i) && act_fetch_i |-> act_core_i != log_index_i);

  a_writes_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    (a_write_i || b_write_i || power_write_i) |-> result_valid_i);

  // The operand of a voltage log load is a rail log, never a bypassed result
  a_log_v_from_store :
  assert property (@(posedge clk) disable iff (!rst_n) log_v_write_i |-> !b_bypass_q);
`endif

endmodule
