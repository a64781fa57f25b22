// ============================================================================
// chb_regs_settings.sv : settings registers with programming and active copies
// ============================================================================

module chb_regs_settings
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input  logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic epoch_last_i,
  input  logic commit_hold_i,
  output logic commit_pending_o,
  output logic main_pending_o,
  // A table-bank write held outside this block, and the commit of that bank
  input  logic table_write_i,
  output logic table_commit_o,

  input  logic                  write_i,
  input  logic [          15:0] page_i,
  input  logic [           7:0] block_i,
  input  logic [           7:0] word_i,
  input  logic [APB_DATA_W-1:0] wdata_i,
  output logic [APB_DATA_W-1:0] rdata_o,
  output logic                  hit_o,

  output chb_margin_cfg_t  margin_cfg_o,
  output chb_droop_cfg_t   droop_cfg_o,
  output chb_thermal_cfg_t thermal_cfg_o,
  output chb_act_cfg_t     act_cfg_o,
  output chb_power_cfg_t   power_cfg_o,
  output chb_limit_cfg_t   limit_cfg_o,
  output chb_dvfs_cfg_t    dvfs_cfg_o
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
  localparam addr_t CTRL_ADDR = 12'h004;

  // Fast-path words, single copy
  localparam int unsigned F_DEBOUNCE = 0;
  localparam int unsigned F_THRESHOLD = 1;
  localparam int unsigned F_DROOP_LEVEL = F_THRESHOLD + NUM_CLUSTERS;
  localparam int unsigned F_DROOP_TIMING = F_DROOP_LEVEL + 1;
  localparam int unsigned F_DROOP_SLOT = F_DROOP_TIMING + 1;
  localparam int unsigned F_THERMAL_CTRL = F_DROOP_SLOT + 1;
  localparam int unsigned F_THERMAL_HOT = F_THERMAL_CTRL + 1;
  localparam int unsigned F_THERMAL_CRIT = F_THERMAL_HOT + 1;
  localparam int unsigned NUM_FAST = F_THERMAL_CRIT + 1;

  // Computation words, programming and active copies. The table bank must stay
  // last, from C_OP_POINT on, because the two banks are split at that index.
  localparam int unsigned C_ACT_MANTISSA = 0;
  localparam int unsigned C_ACT_SHIFT = 1;
  localparam int unsigned C_POWER_SCALE = 2;
  localparam int unsigned C_POWER_LEAK = 3;
  localparam int unsigned C_LIMIT_CTRL = 4;
  localparam int unsigned C_LOG_F_HOT = C_LIMIT_CTRL + 1;
  localparam int unsigned C_LOG_F_EXT = C_LOG_F_HOT + 1;
  localparam int unsigned C_LOG_F_SAFE = C_LOG_F_EXT + 1;
  localparam int unsigned C_LOG_F_MIN = C_LOG_F_SAFE + 1;
  localparam int unsigned C_LOG_F_MAX = C_LOG_F_MIN + 1;
  localparam int unsigned C_DVFS_CTRL = C_LOG_F_MAX + 1;
  localparam int unsigned C_DVFS_TIMEOUT = C_DVFS_CTRL + 1;
  localparam int unsigned C_DVFS_DRAIN = C_DVFS_TIMEOUT + 1;
  localparam int unsigned C_CAP_RATIO = C_DVFS_DRAIN + 1;
  localparam int unsigned C_MANUAL_RATIO = C_CAP_RATIO + 1;
  localparam int unsigned C_DVFS_CORE = C_MANUAL_RATIO + 2;
  localparam int unsigned C_OP_POINT = C_DVFS_CORE + 1;
  localparam int unsigned C_DROPOUT = C_OP_POINT + NUM_OP_POINTS;
  localparam int unsigned NUM_COMP = C_DROPOUT + 1;

  localparam int unsigned RATIOS_PER_WORD = APB_DATA_W / RATIO_W;

  // ==========================================================================
  // Masks and reset values
  // ==========================================================================
  localparam data_t LOG_MASK = 32'h0000_7FFF;

  localparam data_t BOOT_RATIO = data_t'(CFG.boot_ratio);
  localparam data_t BOOT_VCODE = data_t'(CFG.boot_vcode);
  localparam data_t BOOT_RATIOS = {RATIOS_PER_WORD{BOOT_RATIO[RATIO_W-1:0]}};
  localparam data_t CAP_RESET = BOOT_RATIOS & 32'h00FF_FFFF;
  localparam data_t OP_RESET = (BOOT_VCODE << RATIO_W) | 32'h0000_00FF;

  // The boot log frequency is exact only for a power-of-two boot ratio
  localparam data_t LOG_F_BOOT = data_t'($clog2(CFG.boot_ratio)) << LNS_FRAC_W;
  localparam data_t LOG_F_TOP = data_t'(8) << LNS_FRAC_W;

  function automatic word_t [NUM_FAST-1:0] fast_words();
    word_t [NUM_FAST-1:0] words;
    words[F_DEBOUNCE] = '{addr: 12'h100, mask: 32'h0000_00FF, reset: 32'h0000_0004};
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      words[F_THRESHOLD+c] = '{addr: 12'h120 + addr_t'(4 * c), mask: 32'h0000_3F3F, reset: '0};
    end
    words[F_DROOP_LEVEL]  = '{addr: 12'h140, mask: 32'h0000_0777, reset: 32'h0000_0000};
    words[F_DROOP_TIMING] = '{addr: 12'h144, mask: 32'hFFFF_FFFF, reset: 32'h0020_0040};
    words[F_DROOP_SLOT]   = '{addr: 12'h148, mask: 32'h0000_00FF, reset: 32'h0000_0008};
    words[F_THERMAL_CTRL] = '{addr: 12'h180, mask: 32'h00FF_0F17, reset: 32'h0004_0003};
    words[F_THERMAL_HOT]  = '{addr: 12'h184, mask: 32'h03FF_03FF, reset: 32'h03FE_03FE};
    words[F_THERMAL_CRIT] = '{addr: 12'h188, mask: 32'h03FF_03FF, reset: 32'h03FE_03FE};
    return words;
  endfunction

  function automatic word_t [NUM_COMP-1:0] comp_words();
    word_t [NUM_COMP-1:0] words;
    words[C_ACT_MANTISSA] = '{addr: 12'h200, mask: 32'hFFFF_FFFF, reset: '0};
    words[C_ACT_SHIFT]    = '{addr: 12'h204, mask: 32'h7777_7777, reset: '0};
    words[C_POWER_SCALE]  = '{addr: 12'h300, mask: 32'h00FF_3F3F, reset: '0};
    words[C_POWER_LEAK]   = '{addr: 12'h304, mask: 32'h0FFF_0FFF, reset: '0};
    words[C_LIMIT_CTRL]   = '{addr: 12'h400, mask: 32'h0000_0001, reset: '0};
    words[C_LOG_F_HOT]    = '{addr: 12'h424, mask: LOG_MASK, reset: LOG_F_BOOT};
    words[C_LOG_F_EXT]    = '{addr: 12'h428, mask: LOG_MASK, reset: LOG_F_BOOT};
    words[C_LOG_F_SAFE]   = '{addr: 12'h42C, mask: LOG_MASK, reset: LOG_F_BOOT};
    words[C_LOG_F_MIN]    = '{addr: 12'h460, mask: LOG_MASK, reset: '0};
    words[C_LOG_F_MAX]    = '{addr: 12'h480, mask: LOG_MASK, reset: LOG_F_TOP};
    words[C_DVFS_CTRL]    = '{addr: 12'h500, mask: 32'h0000_0071, reset: '0};
    words[C_DVFS_TIMEOUT] = '{addr: 12'h504, mask: 32'hFFFF_FFFF, reset: 32'h0400_0400};
    words[C_DVFS_DRAIN]   = '{addr: 12'h508, mask: 32'h0000_FFFF, reset: 32'h0000_0400};
    words[C_CAP_RATIO]    = '{addr: 12'h50C, mask: 32'h00FF_FFFF, reset: CAP_RESET};
    for (int w = 0; w < 2; w++) begin
      words[C_MANUAL_RATIO+w] = '{addr: 12'h510 + addr_t'(4 * w), mask: '1, reset: BOOT_RATIOS};
    end
    words[C_DVFS_CORE] = '{addr: 12'h518, mask: 32'h0007_FFFF, reset: 32'h0000_0400};
    for (int i = 0; i < NUM_OP_POINTS; i++) begin
      words[C_OP_POINT+i] = '{addr: 12'h540 + addr_t'(4 * i), mask: 32'hFFFF, reset: OP_RESET};
    end
    words[C_DROPOUT] = '{addr: 12'h590, mask: 32'h0000_003F, reset: '0};
    return words;
  endfunction

  localparam word_t [NUM_FAST-1:0] FAST = fast_words();
  localparam word_t [NUM_COMP-1:0] COMP = comp_words();

  function automatic addr_t [NUM_FAST-1:0] fast_addresses();
    addr_t [NUM_FAST-1:0] address;
    for (int k = 0; k < NUM_FAST; k++) begin
      address[k] = FAST[k].addr;
    end
    return address;
  endfunction

  function automatic addr_t [NUM_COMP-1:0] comp_addresses();
    addr_t [NUM_COMP-1:0] address;
    for (int k = 0; k < NUM_COMP; k++) begin
      address[k] = COMP[k].addr;
    end
    return address;
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic  [           NUM_FAST-1:0] fast_select;
  logic  [           NUM_COMP-1:0] comp_select;
  logic                            ctrl_select;
  data_t [           NUM_FAST-1:0] fast_value;
  data_t [           NUM_COMP-1:0] program_value;
  data_t [           NUM_COMP-1:0] active_value;
  data_t [         C_OP_POINT-1:0] main_active;
  data_t [NUM_COMP-C_OP_POINT-1:0] table_active;
  logic                            commit_write;
  logic                            table_write;
  logic                            main_pending;
  logic                            table_pending;
  logic                            table_written;
  logic                            main_commit;
  logic                            table_commit;
  logic                            main_clk;
  logic                            table_clk;

  chb_regs_decode #(
    .NUM_WORDS(1 + NUM_FAST + NUM_COMP),
    .ADDR     ({comp_addresses(), fast_addresses(), CTRL_ADDR})
  ) u_decode (
    .page_i  (page_i),
    .block_i (block_i),
    .word_i  (word_i),
    .select_o({comp_select, fast_select, ctrl_select})
  );

  assign hit_o = ctrl_select || (|fast_select) || (|comp_select);

  // ==========================================================================
  // Fast-path words
  // ==========================================================================
  // Every word gate is also open while rst_n is low. A simulation that powers
  // up with rst_n already low sees no falling edge, and the words then take
  // their reset values on the clock edges in reset.
  for (genvar k = 0; k < NUM_FAST; k++) begin : g_fast
    logic  word_clk;
    // Complement on the QN-only reset flops saves about 18 cells in make synth
    data_t value_n;

    chb_clock_gate u_gate (
      .clk      (clk),
      .en_i     ((write_i && fast_select[k]) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (word_clk)
    );

    always_ff @(posedge word_clk or negedge rst_n) begin
      if (!rst_n) begin
        value_n <= ~FAST[k].reset;
      end else begin
        value_n <= ~(wdata_i & FAST[k].mask);
      end
    end

    assign fast_value[k] = ~value_n;
  end

  // ==========================================================================
  // Programming copies
  // ==========================================================================
  for (genvar k = 0; k < NUM_COMP; k++) begin : g_program
    logic  word_clk;
    // Complement keeps an inverter per bit off the active bank, about 870 cells in make synth
    data_t value_n;

    chb_clock_gate u_gate (
      .clk      (clk),
      .en_i     ((write_i && comp_select[k]) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (word_clk)
    );

    always_ff @(posedge word_clk or negedge rst_n) begin
      if (!rst_n) begin
        value_n <= ~COMP[k].reset;
      end else begin
        value_n <= ~(wdata_i & COMP[k].mask);
      end
    end

    assign program_value[k] = ~value_n;
  end

  // ==========================================================================
  // Commit requests
  // ==========================================================================
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_TABLE = 1;

  assign commit_write = write_i && ctrl_select && wdata_i[CTRL_COMMIT];
  assign table_write  = (write_i && (|comp_select[NUM_COMP-1:C_OP_POINT])) || table_write_i;

  // The DVFS hold delays the table bank only
  assign main_commit  = main_pending && epoch_last_i;
  assign table_commit = table_pending && epoch_last_i && !commit_hold_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_pending <= 1'b0;
    end else if (commit_write) begin
      main_pending <= 1'b1;
    end else if (main_commit) begin
      main_pending <= 1'b0;
    end
  end

  // A COMMIT written in cycle 319 comes after a table commit on that edge,
  // which leaves it no table-bank write to commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pending <= 1'b0;
    end else if (table_commit) begin
      table_pending <= 1'b0;
    end else if (commit_write && table_written) begin
      table_pending <= 1'b1;
    end
  end

  // A table-bank write in cycle 319 is not copied on that edge, so it stays recorded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_written <= 1'b0;
    end else if (table_write) begin
      table_written <= 1'b1;
    end else if (table_commit) begin
      table_written <= 1'b0;
    end
  end

  assign commit_pending_o = table_pending;
  assign main_pending_o   = main_pending;
  assign table_commit_o   = table_commit;

  // ==========================================================================
  // Active copies
  // ==========================================================================
  // Programming and active copies run on gated copies of clk, so a programming
  // write accepted in cycle 319 lands on the same edge as the copy and is not
  // part of it.

  // The active banks have no reset of their own, which lets them use the flops
  // with a true output. Their gates are open while rst_n is low, so they copy
  // the reset values of the programming bank on the clock edges of the reset
  // synchronizer.
  chb_clock_gate u_main_gate (
    .clk      (clk),
    .en_i     (main_commit || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (main_clk)
  );

  chb_clock_gate u_table_gate (
    .clk      (clk),
    .en_i     (table_commit || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (table_clk)
  );

  always_ff @(posedge main_clk) begin
    main_active <= program_value[C_OP_POINT-1:0];
  end

  always_ff @(posedge table_clk) begin
    table_active <= program_value[NUM_COMP-1:C_OP_POINT];
  end

  assign active_value = {table_active, main_active};

  // ==========================================================================
  // Read mux
  // ==========================================================================
  always_comb begin
    rdata_o              = '0;
    rdata_o[CTRL_COMMIT] = ctrl_select && main_pending;
    rdata_o[CTRL_TABLE]  = ctrl_select && table_pending;
    for (int k = 0; k < NUM_FAST; k++) begin
      rdata_o |= {APB_DATA_W{fast_select[k]}} & fast_value[k];
    end
    for (int k = 0; k < NUM_COMP; k++) begin
      rdata_o |= {APB_DATA_W{comp_select[k]}} & program_value[k];
    end
  end

  // ==========================================================================
  // Fast-path fields
  // ==========================================================================
  always_comb begin
    margin_cfg_o.debounce = fast_value[F_DEBOUNCE][7:0];
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      margin_cfg_o.warn_threshold[c]  = fast_value[F_THRESHOLD+c][5:0];
      margin_cfg_o.emerg_threshold[c] = fast_value[F_THRESHOLD+c][13:8];
    end
  end

  always_comb begin
    droop_cfg_o.warn_level = fast_value[F_DROOP_LEVEL][2:0];
    droop_cfg_o.crit_level = fast_value[F_DROOP_LEVEL][6:4];
    droop_cfg_o.ext_level  = fast_value[F_DROOP_LEVEL][10:8];
    droop_cfg_o.hold       = fast_value[F_DROOP_TIMING][15:0];
    droop_cfg_o.dwell      = fast_value[F_DROOP_TIMING][31:16];
    droop_cfg_o.slot_len   = fast_value[F_DROOP_SLOT][7:0];
  end

  always_comb begin
    thermal_cfg_o.filter_shift   = fast_value[F_THERMAL_CTRL][2:0];
    thermal_cfg_o.ext_in_enable  = fast_value[F_THERMAL_CTRL][4];
    thermal_cfg_o.ext_out_select = fast_value[F_THERMAL_CTRL][11:8];
    thermal_cfg_o.invalid_limit  = fast_value[F_THERMAL_CTRL][23:16];
    thermal_cfg_o.hot_set        = fast_value[F_THERMAL_HOT][9:0];
    thermal_cfg_o.hot_clear      = fast_value[F_THERMAL_HOT][25:16];
    thermal_cfg_o.crit_set       = fast_value[F_THERMAL_CRIT][9:0];
    thermal_cfg_o.crit_clear     = fast_value[F_THERMAL_CRIT][25:16];
  end

  // ==========================================================================
  // Computation fields
  // ==========================================================================
  always_comb begin
    for (int e = 0; e < NUM_EVENTS; e++) begin
      act_cfg_o.mantissa[e] = active_value[C_ACT_MANTISSA][4*e+:4];
      act_cfg_o.shift[e]    = active_value[C_ACT_SHIFT][4*e+:3];
    end
  end

  always_comb begin
    power_cfg_o.act_exponent  = active_value[C_POWER_SCALE][5:0];
    power_cfg_o.volt_exponent = active_value[C_POWER_SCALE][13:8];
    power_cfg_o.volt_offset   = active_value[C_POWER_SCALE][23:16];
    power_cfg_o.leak_b_coef   = active_value[C_POWER_LEAK][7:0];
    power_cfg_o.leak_b_shift  = active_value[C_POWER_LEAK][11:8];
    power_cfg_o.leak_c_coef   = active_value[C_POWER_LEAK][23:16];
    power_cfg_o.leak_c_shift  = active_value[C_POWER_LEAK][27:24];
  end

  always_comb begin
    limit_cfg_o.enable     = active_value[C_LIMIT_CTRL][0];
    limit_cfg_o.log_f_hot  = active_value[C_LOG_F_HOT][LNS_LOG_W-1:0];
    limit_cfg_o.log_f_ext  = active_value[C_LOG_F_EXT][LNS_LOG_W-1:0];
    limit_cfg_o.log_f_safe = active_value[C_LOG_F_SAFE][LNS_LOG_W-1:0];
    limit_cfg_o.log_f_min  = active_value[C_LOG_F_MIN][LNS_LOG_W-1:0];
    limit_cfg_o.log_f_max  = active_value[C_LOG_F_MAX][LNS_LOG_W-1:0];
  end

  always_comb begin
    dvfs_cfg_o.manual_enable = active_value[C_DVFS_CTRL][0];
    dvfs_cfg_o.volt_slew     = active_value[C_DVFS_CTRL][6:4];
    dvfs_cfg_o.volt_timeout  = active_value[C_DVFS_TIMEOUT][15:0];
    dvfs_cfg_o.pll_timeout   = active_value[C_DVFS_TIMEOUT][31:16];
    dvfs_cfg_o.drain_time    = active_value[C_DVFS_DRAIN][15:0];
    dvfs_cfg_o.core_timeout  = active_value[C_DVFS_CORE][15:0];
    dvfs_cfg_o.core_slew     = active_value[C_DVFS_CORE][18:16];
    dvfs_cfg_o.dropout       = active_value[C_DROPOUT][DROPOUT_W-1:0];
    dvfs_cfg_o.safe_ratio    = active_value[C_CAP_RATIO][7:0];
    dvfs_cfg_o.hot_ratio     = active_value[C_CAP_RATIO][15:8];
    dvfs_cfg_o.ext_ratio     = active_value[C_CAP_RATIO][23:16];
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      dvfs_cfg_o.manual_ratio[c] =
        active_value[C_MANUAL_RATIO+c/RATIOS_PER_WORD][RATIO_W*(c%RATIOS_PER_WORD)+:RATIO_W];
    end
    for (int i = 0; i < NUM_OP_POINTS; i++) begin
      dvfs_cfg_o.op_ratio[i] = active_value[C_OP_POINT+i][7:0];
      dvfs_cfg_o.op_vcode[i] = active_value[C_OP_POINT+i][15:8];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_word_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ctrl_select, fast_select, comp_select}
  ));

  // Main bank
  a_main_commit_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    main_commit && !commit_write |=> !main_pending);

  a_main_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    main_pending && epoch_last_i |=> main_active == $past(
      program_value[C_OP_POINT-1:0]
  ));

  a_main_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !main_commit |=> $stable(main_active));

  // Table bank
  a_table_commit_clears :
  assert property (@(posedge clk) disable iff (!rst_n) table_commit |=> !table_pending);

  a_table_copies :
  assert property (@(posedge clk) disable iff (!rst_n) table_commit |=> table_active == $past(
      program_value[NUM_COMP-1:C_OP_POINT]
  ));

  a_table_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_pending && epoch_last_i && commit_hold_i |=> table_pending && $stable(
      table_active
  ));

  a_table_write_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |=> table_written);

  a_table_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !table_pending && !(commit_write && table_written) |=> !table_pending);

  a_table_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !table_commit |=> $stable(table_active));

  c_table_held_main_committed :
  cover property (@(posedge clk) disable iff (!rst_n)
    main_pending && table_pending && epoch_last_i && commit_hold_i);
`endif

endmodule
