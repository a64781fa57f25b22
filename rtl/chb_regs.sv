// ============================================================================
// chb_regs.sv : register block, status read mux and access checks
// ============================================================================

module chb_regs
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                   clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input  logic                   rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                   epoch_last_i,
  input  logic                   commit_hold_i,
  output logic                   commit_pending_o,
  input  logic [TIMESTAMP_W-1:0] timestamp_i,

  input  logic                    bus_setup_i,
  input  logic                    bus_write_i,
  input  logic                    bus_read_i,
  input  logic [  APB_ADDR_W-1:0] bus_addr_i,
  input  logic [  APB_DATA_W-1:0] bus_wdata_i,
  input  logic [APB_DATA_W/8-1:0] bus_wstrb_i,
  output logic [  APB_DATA_W-1:0] bus_rdata_o,
  output logic                    bus_late_o,
  output logic [  APB_DATA_W-1:0] bus_late_rdata_o,
  output logic                    bus_error_o,

  output chb_margin_cfg_t                         margin_cfg_o,
  output chb_droop_cfg_t                          droop_cfg_o,
  output chb_thermal_cfg_t                        thermal_cfg_o,
  output chb_act_cfg_t                            act_cfg_o,
  output chb_power_cfg_t                          power_cfg_o,
  output chb_limit_cfg_t                          limit_cfg_o,
  output chb_dvfs_cfg_t                           dvfs_cfg_o,
  output logic             [ CFG.num_sensors-1:0] sensor_clear_o,
  output logic             [CFG.num_clusters-1:0] fault_clear_o,

  input  logic          power_set_read_i,
  input  chb_set_addr_t power_set_addr_i,
  output chb_set_data_t power_set_data_o,
  input  logic          limit_set_read_i,
  input  chb_set_addr_t limit_set_addr_i,
  output chb_set_data_t limit_set_data_o,

  input  logic [      $clog2(CFG.num_clusters)-1:0]              trim_cluster_i,
  output logic [CFG.num_cores/CFG.num_clusters-1:0][ TRIM_W-1:0] trim_o,
  input  logic [      $clog2(CFG.num_clusters)-1:0]              code_cluster_i,
  input  logic [CFG.num_cores/CFG.num_clusters-1:0][VCODE_W-1:0] code_payload_i,

  input chb_margin_status_t  margin_status_i,
  input chb_droop_status_t   droop_status_i,
  input chb_thermal_status_t thermal_status_i,
  input chb_power_status_t   power_status_i,
  input chb_limit_status_t   limit_status_i,
  // The core codes are read from their own copy
  /* verilator lint_off UNUSEDSIGNAL */
  input chb_dvfs_status_t    dvfs_status_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input chb_lns_status_t     lns_status_i,

  output logic                  telemetry_setup_o,
  output logic                  telemetry_read_o,
  output logic                  telemetry_write_o,
  output logic [TEL_WORD_W-1:0] telemetry_word_o,
  output logic [APB_DATA_W-1:0] telemetry_wdata_o,
  input  logic [APB_DATA_W-1:0] telemetry_rdata_i,
  input  logic                  telemetry_late_i,
  input  logic [APB_DATA_W-1:0] telemetry_late_rdata_i,
  input  logic                  telemetry_error_i,
  input  logic                  log_level_i,
  input  logic                  log_drop_i,
  output logic                  irq_o
);

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned NS = CFG.num_sensors;

  localparam int unsigned BYTES_PER_WORD = APB_DATA_W / RATIO_W;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  localparam data_t ID_VALUE = 32'h4348_4201;

  localparam int unsigned TELEMETRY_PAGE = 12;

  // ==========================================================================
  // Read-only word layout
  // ==========================================================================
  localparam int unsigned S_ID = 0;
  localparam int unsigned S_TIMESTAMP = 1;
  localparam int unsigned S_MARGIN_STATE = 2;
  localparam int unsigned S_LAST_EVENT = 3;
  localparam int unsigned S_DROOP_LEVEL = S_LAST_EVENT + NUM_CLUSTERS;
  localparam int unsigned S_STRETCH = S_DROOP_LEVEL + 1;
  localparam int unsigned S_TEMPERATURE = S_STRETCH + 1;
  localparam int unsigned S_THERMAL_STATE = S_TEMPERATURE + NUM_SENSORS;
  localparam int unsigned S_CLUSTER_POWER = S_THERMAL_STATE + 1;
  localparam int unsigned S_DIE_POWER = S_CLUSTER_POWER + NUM_CLUSTERS;
  localparam int unsigned S_POWER_STATE = S_DIE_POWER + 1;
  localparam int unsigned S_AVERAGE = S_POWER_STATE + 1;
  localparam int unsigned S_HEADROOM = S_AVERAGE + 2;
  localparam int unsigned S_LIMIT_STATE = S_HEADROOM + 2;
  localparam int unsigned S_LIMIT_FINISH = S_LIMIT_STATE + 1;
  localparam int unsigned S_LOG_F = S_LIMIT_FINISH + 1;
  localparam int unsigned S_DVFS_RATIO = S_LOG_F + NUM_CLUSTERS;
  localparam int unsigned S_DVFS_VCODE = S_DVFS_RATIO + 2;
  localparam int unsigned S_DVFS_STATE = S_DVFS_VCODE + 2;
  localparam int unsigned S_CORE_REQ = S_DVFS_STATE + 1;
  localparam int unsigned S_CORE_UNCERTAIN = S_CORE_REQ + 1;
  localparam int unsigned S_CORE_CAUSE = S_CORE_UNCERTAIN + 1;
  localparam int unsigned NUM_STATUS = S_CORE_CAUSE + 1;

  function automatic addr_t [NUM_STATUS-1:0] status_addresses();
    addr_t [NUM_STATUS-1:0] address;
    address[S_ID]             = 12'h000;
    address[S_TIMESTAMP]      = 12'h008;
    address[S_MARGIN_STATE]   = 12'h600;
    address[S_DROOP_LEVEL]    = 12'h640;
    address[S_STRETCH]        = 12'h644;
    address[S_THERMAL_STATE]  = 12'h6A0;
    address[S_DIE_POWER]      = 12'h720;
    address[S_POWER_STATE]    = 12'h724;
    address[S_LIMIT_STATE]    = 12'h810;
    address[S_LIMIT_FINISH]   = 12'h814;
    address[S_DVFS_STATE]     = 12'h910;
    address[S_CORE_REQ]       = 12'h918;
    address[S_CORE_UNCERTAIN] = 12'h91C;
    address[S_CORE_CAUSE]     = 12'h940;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      address[S_LAST_EVENT+c]    = 12'h620 + addr_t'(4 * c);
      address[S_CLUSTER_POWER+c] = 12'h700 + addr_t'(4 * c);
      address[S_LOG_F+c]         = 12'h820 + addr_t'(4 * c);
    end
    for (int s = 0; s < NUM_SENSORS; s++) begin
      address[S_TEMPERATURE+s] = 12'h680 + addr_t'(4 * s);
    end
    for (int w = 0; w < 2; w++) begin
      address[S_AVERAGE+w]    = 12'h800 + addr_t'(4 * w);
      address[S_HEADROOM+w]   = 12'h808 + addr_t'(4 * w);
      address[S_DVFS_RATIO+w] = 12'h900 + addr_t'(4 * w);
      address[S_DVFS_VCODE+w] = 12'h908 + addr_t'(4 * w);
    end
    return address;
  endfunction

  localparam addr_t [NUM_STATUS-1:0] STATUS_ADDR = status_addresses();

  logic                   full_strobe;
  logic                   write_accept;
  logic  [          15:0] page_select;
  logic  [           7:0] block_select;
  logic  [           7:0] word_select;
  logic                   settings_hit;
  logic                   files_hit;
  logic                   files_late;
  data_t                  files_late_rdata;
  logic                   main_pending;
  logic                   table_write;
  logic                   table_commit;
  logic                   codes_hit;
  data_t                  codes_rdata;
  logic                   codes_late;
  data_t                  codes_late_rdata;
  logic                   events_hit;
  logic                   status_hit;
  logic                   writable_hit;
  logic                   telemetry_hit;
  data_t                  settings_rdata;
  data_t                  events_rdata;
  data_t                  status_rdata;
  data_t [NUM_STATUS-1:0] status_value;
  logic  [NUM_STATUS-1:0] status_select;

  // ==========================================================================
  // Address predecode
  // ==========================================================================
  // Misaligned offsets select no page, so they hit no register
  for (genvar p = 0; p < 16; p++) begin : g_page
    assign page_select[p] = (bus_addr_i[11:8] == 4'(p)) && (bus_addr_i[1:0] == 2'b00);
  end

  for (genvar b = 0; b < 8; b++) begin : g_block
    assign block_select[b] = (bus_addr_i[7:5] == 3'(b));
    assign word_select[b]  = (bus_addr_i[4:2] == 3'(b));
  end

  // ==========================================================================
  // Access checks
  // ==========================================================================
  assign full_strobe = &bus_wstrb_i;
  assign write_accept = bus_write_i && full_strobe;
  assign writable_hit = settings_hit || files_hit || events_hit;

  assign bus_error_o = telemetry_hit
                    ? telemetry_error_i || (bus_write_i && !full_strobe)
                    : (bus_write_i && !(full_strobe && writable_hit))
                      || (bus_read_i && !(writable_hit || status_hit));

  // ==========================================================================
  // Telemetry page
  // ==========================================================================
  assign telemetry_hit = page_select[TELEMETRY_PAGE];
  assign telemetry_setup_o = bus_setup_i && telemetry_hit;
  assign telemetry_read_o = bus_read_i && telemetry_hit;
  assign telemetry_write_o = write_accept && telemetry_hit;
  assign telemetry_word_o = bus_addr_i[TEL_WORD_W+1:2];
  assign telemetry_wdata_o = bus_wdata_i;

  // ==========================================================================
  // Settings
  // ==========================================================================
  chb_regs_settings #(
    .CFG(CFG)
  ) u_settings (
    .clk             (clk),
    .rst_n           (rst_n),
    .epoch_last_i    (epoch_last_i),
    .commit_hold_i   (commit_hold_i),
    .commit_pending_o(commit_pending_o),
    .main_pending_o  (main_pending),
    .table_write_i   (table_write),
    .table_commit_o  (table_commit),
    .write_i         (write_accept),
    .page_i          (page_select),
    .block_i         (block_select),
    .word_i          (word_select),
    .wdata_i         (bus_wdata_i),
    .rdata_o         (settings_rdata),
    .hit_o           (settings_hit),
    .margin_cfg_o    (margin_cfg_o),
    .droop_cfg_o     (droop_cfg_o),
    .thermal_cfg_o   (thermal_cfg_o),
    .act_cfg_o       (act_cfg_o),
    .power_cfg_o     (power_cfg_o),
    .limit_cfg_o     (limit_cfg_o),
    .dvfs_cfg_o      (dvfs_cfg_o)
  );

  // ==========================================================================
  // Settings in register files
  // ==========================================================================
  chb_regs_files #(
    .CFG(CFG)
  ) u_files (
    .clk             (clk),
    .rst_n           (rst_n),
    .epoch_last_i    (epoch_last_i),
    .main_pending_i  (main_pending),
    .table_commit_i  (table_commit),
    .setup_i         (bus_setup_i),
    .write_i         (write_accept),
    .page_i          (page_select),
    .block_i         (block_select),
    .word_i          (word_select),
    .wdata_i         (bus_wdata_i),
    .hit_o           (files_hit),
    .table_write_o   (table_write),
    .late_o          (files_late),
    .late_rdata_o    (files_late_rdata),
    .power_set_read_i(power_set_read_i),
    .power_set_addr_i(power_set_addr_i),
    .power_set_data_o(power_set_data_o),
    .limit_set_read_i(limit_set_read_i),
    .limit_set_addr_i(limit_set_addr_i),
    .limit_set_data_o(limit_set_data_o),
    .trim_cluster_i  (trim_cluster_i),
    .trim_o          (trim_o)
  );

  // ==========================================================================
  // Core codes in a register file
  // ==========================================================================
  chb_regs_codes #(
    .CFG(CFG)
  ) u_codes (
    .clk           (clk),
    .rst_n         (rst_n),
    .setup_i       (bus_setup_i),
    .page_i        (page_select),
    .block_i       (block_select),
    .word_i        (word_select),
    .hit_o         (codes_hit),
    .rdata_o       (codes_rdata),
    .late_o        (codes_late),
    .late_rdata_o  (codes_late_rdata),
    .code_cluster_i(code_cluster_i),
    .code_payload_i(code_payload_i)
  );

  // ==========================================================================
  // Late read data
  // ==========================================================================
  // Sources whose data is registered in the setup phase drive prdata in the
  // access phase, past the read data flop of the slave
  assign bus_late_o = files_late || codes_late || telemetry_late_i;
  assign bus_late_rdata_o = files_late_rdata | codes_late_rdata
      | ({APB_DATA_W{telemetry_late_i}} & telemetry_late_rdata_i);

  // ==========================================================================
  // Interrupts, counters and clear pulses
  // ==========================================================================
  chb_regs_events #(
    .CFG(CFG)
  ) u_events (
    .clk                  (clk),
    .rst_n                (rst_n),
    .write_i              (write_accept),
    .page_i               (page_select),
    .block_i              (block_select),
    .word_i               (word_select),
    .wdata_i              (bus_wdata_i),
    .rdata_o              (events_rdata),
    .hit_o                (events_hit),
    .droop_end_i          (margin_status_i.event_end),
    .emergency_i          (margin_status_i.emergency),
    .hot_rise_i           (thermal_status_i.hot_rise),
    .crit_rise_i          (thermal_status_i.crit_rise),
    .invalid_rise_i       (thermal_status_i.invalid_rise),
    .sensor_invalid_i     (thermal_status_i.invalid[NS-1:0]),
    .power_overrun_i      (power_status_i.overrun),
    .limit_overrun_i      (limit_status_i.overrun),
    .limit_exceeded_rise_i(limit_status_i.exceeded_rise),
    .dvfs_fault_i         (dvfs_status_i.fault[NCL-1:0]),
    .dvfs_fault_rise_i    (dvfs_status_i.fault_rise),
    .dvfs_timeout_i       (dvfs_status_i.timeout_pulse),
    .lns_overflow_i       (lns_status_i.overflow),
    .lns_underflow_i      (lns_status_i.underflow),
    .log_level_i          (log_level_i),
    .log_drop_i           (log_drop_i),
    .sensor_clear_o       (sensor_clear_o),
    .fault_clear_o        (fault_clear_o),
    .irq_o                (irq_o)
  );

  // ==========================================================================
  // Read-only words
  // ==========================================================================
  always_comb begin
    status_value                        = '0;

    // Global
    status_value[S_ID]                  = ID_VALUE;
    status_value[S_TIMESTAMP]           = timestamp_i;

    // Margin and droop
    status_value[S_MARGIN_STATE][7:0]   = margin_status_i.warning;
    status_value[S_MARGIN_STATE][15:8]  = margin_status_i.emergency;
    status_value[S_MARGIN_STATE][23:16] = margin_status_i.event_end;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      status_value[S_LAST_EVENT+c][DROOP_TIME_W+MARGIN_W-1:0] = margin_status_i.last_event[c];
      status_value[S_DROOP_LEVEL][4*c+:THROTTLE_W]            = droop_status_i.level[c];
    end
    status_value[S_STRETCH][NUM_CLUSTERS-1:0] = droop_status_i.stretch;

    // Thermal
    for (int s = 0; s < NUM_SENSORS; s++) begin
      status_value[S_TEMPERATURE+s][THERMAL_W-1:0] = thermal_status_i.temperature[s];
    end
    status_value[S_THERMAL_STATE][7:0]   = thermal_status_i.hot;
    status_value[S_THERMAL_STATE][15:8]  = thermal_status_i.critical;
    status_value[S_THERMAL_STATE][23:16] = thermal_status_i.invalid;
    status_value[S_THERMAL_STATE][24]    = thermal_status_i.ext_active;
    status_value[S_THERMAL_STATE][25]    = thermal_status_i.hot_rise;
    status_value[S_THERMAL_STATE][26]    = thermal_status_i.crit_rise;
    status_value[S_THERMAL_STATE][27]    = thermal_status_i.invalid_rise;

    // Power model
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      status_value[S_CLUSTER_POWER+c][LNS_W-1:0] = power_status_i.cluster_power[c];
    end
    status_value[S_DIE_POWER][LNS_W-1:0]           = power_status_i.die_power;
    status_value[S_POWER_STATE][EPOCH_CYCLE_W-1:0] = power_status_i.finish_cycle;
    status_value[S_POWER_STATE][16]                = power_status_i.overrun;

    // Limit controller
    for (int w = 0; w < 2; w++) begin
      status_value[S_AVERAGE+w][LNS_W+LNS_EXT_W-1:0] = limit_status_i.average[w];
      status_value[S_HEADROOM+w][LNS_W-1:0]          = limit_status_i.headroom[w];
    end
    status_value[S_LIMIT_STATE][1:0]                = limit_status_i.exceeded;
    status_value[S_LIMIT_STATE][2]                  = limit_status_i.exceeded_rise;
    status_value[S_LIMIT_STATE][3]                  = limit_status_i.overrun;
    status_value[S_LIMIT_STATE][15:8]               = limit_status_i.clamped;
    status_value[S_LIMIT_STATE][23:16]              = limit_status_i.current_limited;
    status_value[S_LIMIT_FINISH][EPOCH_CYCLE_W-1:0] = limit_status_i.finish_cycle;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      status_value[S_LOG_F+c][LNS_LOG_W-1:0] = limit_status_i.log_f[c];
    end

    // DVFS
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      status_value[S_DVFS_RATIO+c/BYTES_PER_WORD][RATIO_W*(c%BYTES_PER_WORD)+:RATIO_W] =
        dvfs_status_i.ratio[c];
      status_value[S_DVFS_VCODE+c/BYTES_PER_WORD][VCODE_W*(c%BYTES_PER_WORD)+:VCODE_W] =
        dvfs_status_i.vcode[c];
    end
    status_value[S_DVFS_STATE][7:0]   = dvfs_status_i.busy;
    status_value[S_DVFS_STATE][15:8]  = dvfs_status_i.fault;
    status_value[S_DVFS_STATE][23:16] = dvfs_status_i.stuck;
    status_value[S_DVFS_STATE][24]    = dvfs_status_i.timeout_pulse;
    status_value[S_DVFS_STATE][25]    = dvfs_status_i.fault_rise;

    // Core rails
    status_value[S_CORE_REQ]          = dvfs_status_i.core_req;
    status_value[S_CORE_UNCERTAIN]    = dvfs_status_i.core_uncertain;
    status_value[S_CORE_CAUSE]        = dvfs_status_i.core_cause;
  end

  chb_regs_decode #(
    .NUM_WORDS(NUM_STATUS),
    .ADDR     (STATUS_ADDR)
  ) u_decode (
    .page_i  (page_select),
    .block_i (block_select),
    .word_i  (word_select),
    .select_o(status_select)
  );

  assign status_hit = (|status_select) || codes_hit;

  assign bus_rdata_o = settings_rdata | events_rdata | status_rdata | codes_rdata
                    | ({APB_DATA_W{telemetry_hit}} & telemetry_rdata_i);

  always_comb begin
    status_rdata = '0;
    for (int k = 0; k < NUM_STATUS; k++) begin
      status_rdata |= {APB_DATA_W{status_select[k]}} & status_value[k];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(bus_write_i && bus_read_i));

  a_one_region :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {settings_hit, files_hit, events_hit, status_hit, telemetry_hit}
  ));

  a_late_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) bus_late_o |-> bus_read_i);

  a_one_late_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {files_late, codes_late, telemetry_late_i}
  ));

  a_telemetry_late_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) telemetry_late_i |-> telemetry_read_o);

  a_refused_write_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) bus_write_i && !full_strobe |-> bus_error_o);
`endif

endmodule
