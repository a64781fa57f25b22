// ============================================================================
// chb_top.sv : Chambal-PCU top level
// ============================================================================

module chb_top
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic clk,
  input logic rst_n,

  // APB4 slave
  input  logic [  APB_ADDR_W-1:0] paddr,
  input  logic                    psel,
  input  logic                    penable,
  input  logic                    pwrite,
  input  logic [  APB_DATA_W-1:0] pwdata,
  input  logic [APB_DATA_W/8-1:0] pstrb,
  input  logic [             2:0] pprot,
  output logic                    pready,
  output logic [  APB_DATA_W-1:0] prdata,
  output logic                    pslverr,

  // Cores
  input  logic [CFG.num_cores-1:0][  MARGIN_W-1:0]                  margin_code,
  input  logic [CFG.num_cores-1:0][NUM_EVENTS-1:0][EVENT_INC_W-1:0] event_inc,
  output logic [CFG.num_cores-1:0][THROTTLE_W-1:0]                  issue_throttle,

  // Clusters
  output logic [CFG.num_clusters-1:0]              clock_stretch,
  output logic [CFG.num_clusters-1:0][RATIO_W-1:0] freq_ratio,
  output logic [CFG.num_clusters-1:0]              freq_req,
  input  logic [CFG.num_clusters-1:0]              freq_lock,
  output logic [CFG.num_clusters-1:0][VCODE_W-1:0] volt_target,
  output logic [CFG.num_clusters-1:0][ SLEW_W-1:0] volt_slew,
  output logic [CFG.num_clusters-1:0]              volt_req,
  input  logic [CFG.num_clusters-1:0]              volt_done,

  // Core regulators
  output logic [CFG.num_cores-1:0][VCODE_W-1:0] core_vtarget,
  output logic [CFG.num_cores-1:0]              core_vreq,
  input  logic [CFG.num_cores-1:0]              core_vdone,

  // Thermal sensors
  input logic [CFG.num_sensors-1:0][THERMAL_W-1:0] thermal_code,
  input logic [CFG.num_sensors-1:0]                thermal_valid,

  // Platform
  input  logic ext_throttle_in,
  output logic ext_throttle_out,
  output logic irq
);

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned NS = CFG.num_sensors;
  localparam int unsigned NC = CFG.num_cores;
  localparam int unsigned CLUSTER_W = $clog2(NCL);

  // ==========================================================================
  // Reset and synchronizers
  // ==========================================================================
  logic           rst_sync_n;
  logic           ext_throttle_sync;
  logic [NCL-1:0] freq_lock_sync;
  logic [NCL-1:0] volt_done_sync;
  logic [ NC-1:0] core_vdone_sync;

  chb_reset_sync u_reset_sync (
    .clk    (clk),
    .rst_n_i(rst_n),
    .rst_n_o(rst_sync_n)
  );

  chb_sync #(
    .WIDTH(1)
  ) u_sync_ext (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .d_i  (ext_throttle_in),
    .q_o  (ext_throttle_sync)
  );

  // Acknowledges may come from regulator and PLL clock domains
  chb_sync #(
    .WIDTH(NCL)
  ) u_sync_lock (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .d_i  (freq_lock),
    .q_o  (freq_lock_sync)
  );

  chb_sync #(
    .WIDTH(NCL)
  ) u_sync_done (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .d_i  (volt_done),
    .q_o  (volt_done_sync)
  );

  chb_sync #(
    .WIDTH(NC)
  ) u_sync_core_done (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .d_i  (core_vdone),
    .q_o  (core_vdone_sync)
  );

  // ==========================================================================
  // Epoch, timestamp and release slots
  // ==========================================================================
  localparam logic [EPOCH_CYCLE_W-1:0] EPOCH_LAST = EPOCH_CYCLE_W'(CFG.epoch_cycles - 1);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(NCL - 1);

  logic           [EPOCH_CYCLE_W-1:0] epoch_cycle;
  logic                               epoch_last;
  logic           [  TIMESTAMP_W-1:0] timestamp;
  logic           [              7:0] slot_count;
  logic           [       SLOT_W-1:0] slot_index;
  logic                               slot_start;
  logic                               slot_end;

  chb_droop_cfg_t                     droop_cfg;

  assign epoch_last = (epoch_cycle == EPOCH_LAST);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      epoch_cycle <= '0;
      timestamp   <= '0;
    end else begin
      epoch_cycle <= epoch_last ? '0 : epoch_cycle + 1'b1;
      timestamp   <= timestamp + 1'b1;
    end
  end

  // Slot length 0 behaves as 1; a shortened length ends the slot at once
  assign slot_end = (slot_count + 8'd1 >= droop_cfg.slot_len);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      slot_count <= '0;
      slot_index <= '0;
      slot_start <= 1'b1;
    end else begin
      slot_start <= slot_end;
      if (slot_end) begin
        slot_count <= '0;
        slot_index <= (slot_index == SLOT_LAST) ? '0 : slot_index + 1'b1;
      end else begin
        slot_count <= slot_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Register block
  // ==========================================================================
  logic                                                     bus_setup;
  logic                                                     bus_write;
  logic                                                     bus_read;
  logic                [       APB_ADDR_W-1:0]              bus_addr;
  logic                [       APB_DATA_W-1:0]              bus_wdata;
  logic                [     APB_DATA_W/8-1:0]              bus_wstrb;
  logic                [       APB_DATA_W-1:0]              bus_rdata;
  logic                                                     bus_late;
  logic                [       APB_DATA_W-1:0]              bus_late_rdata;
  logic                                                     bus_error;

  chb_margin_cfg_t                                          margin_cfg;
  chb_thermal_cfg_t                                         thermal_cfg;
  chb_act_cfg_t                                             act_cfg;
  chb_power_cfg_t                                           power_cfg;
  chb_limit_cfg_t                                           limit_cfg;
  chb_dvfs_cfg_t                                            dvfs_cfg;
  logic                [               NS-1:0]              sensor_clear;
  logic                [              NCL-1:0]              fault_clear;
  logic                                                     commit_pending;
  logic                                                     commit_hold;

  chb_margin_status_t                                       margin_status;
  chb_droop_status_t                                        droop_status;
  chb_thermal_status_t                                      thermal_status;
  chb_power_status_t                                        power_status;
  chb_limit_status_t                                        limit_status;
  chb_dvfs_status_t                                         dvfs_status;
  chb_lns_status_t                                          lns_status;

  logic                                                     telemetry_setup;
  logic                                                     telemetry_read;
  logic                                                     telemetry_write;
  logic                [       TEL_WORD_W-1:0]              telemetry_word;
  logic                [       APB_DATA_W-1:0]              telemetry_wdata;
  logic                [       APB_DATA_W-1:0]              telemetry_rdata;
  logic                                                     telemetry_late;
  logic                [       APB_DATA_W-1:0]              telemetry_late_rdata;
  logic                                                     telemetry_error;
  logic                                                     log_level;
  logic                                                     log_drop;

  logic                                                     power_set_read;
  chb_set_addr_t                                            power_set_addr;
  chb_set_data_t                                            power_set_data;
  logic                [        CLUSTER_W-1:0]              trim_cluster;
  logic                [CORES_PER_CLUSTER-1:0][ TRIM_W-1:0] dvfs_trim;
  logic                [        CLUSTER_W-1:0]              code_cluster;
  logic                [CORES_PER_CLUSTER-1:0][VCODE_W-1:0] code_payload;
  logic                                                     limit_set_read;
  chb_set_addr_t                                            limit_set_addr;
  chb_set_data_t                                            limit_set_data;

  chb_apb_slave u_apb_slave (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .paddr_i         (paddr),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .pprot_i         (pprot),
    .pready_o        (pready),
    .prdata_o        (prdata),
    .pslverr_o       (pslverr),
    .bus_setup_o     (bus_setup),
    .bus_write_o     (bus_write),
    .bus_read_o      (bus_read),
    .bus_addr_o      (bus_addr),
    .bus_wdata_o     (bus_wdata),
    .bus_wstrb_o     (bus_wstrb),
    .bus_rdata_i     (bus_rdata),
    .bus_late_i      (bus_late),
    .bus_late_rdata_i(bus_late_rdata),
    .bus_error_i     (bus_error)
  );

  // Telemetry gives its counter words in the access phase, after the slave's
  // read data flop, and drives 0 in every other cycle

  chb_regs #(
    .CFG(CFG)
  ) u_regs (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .epoch_last_i          (epoch_last),
    .commit_hold_i         (commit_hold),
    .commit_pending_o      (commit_pending),
    .timestamp_i           (timestamp),
    .bus_setup_i           (bus_setup),
    .bus_write_i           (bus_write),
    .bus_read_i            (bus_read),
    .bus_addr_i            (bus_addr),
    .bus_wdata_i           (bus_wdata),
    .bus_wstrb_i           (bus_wstrb),
    .bus_rdata_o           (bus_rdata),
    .bus_late_o            (bus_late),
    .bus_late_rdata_o      (bus_late_rdata),
    .bus_error_o           (bus_error),
    .margin_cfg_o          (margin_cfg),
    .droop_cfg_o           (droop_cfg),
    .thermal_cfg_o         (thermal_cfg),
    .act_cfg_o             (act_cfg),
    .power_cfg_o           (power_cfg),
    .limit_cfg_o           (limit_cfg),
    .dvfs_cfg_o            (dvfs_cfg),
    .sensor_clear_o        (sensor_clear),
    .fault_clear_o         (fault_clear),
    .power_set_read_i      (power_set_read),
    .power_set_addr_i      (power_set_addr),
    .power_set_data_o      (power_set_data),
    .limit_set_read_i      (limit_set_read),
    .trim_cluster_i        (trim_cluster),
    .trim_o                (dvfs_trim),
    .code_cluster_i        (code_cluster),
    .code_payload_i        (code_payload),
    .limit_set_addr_i      (limit_set_addr),
    .limit_set_data_o      (limit_set_data),
    .margin_status_i       (margin_status),
    .droop_status_i        (droop_status),
    .thermal_status_i      (thermal_status),
    .power_status_i        (power_status),
    .limit_status_i        (limit_status),
    .dvfs_status_i         (dvfs_status),
    .lns_status_i          (lns_status),
    .telemetry_setup_o     (telemetry_setup),
    .telemetry_read_o      (telemetry_read),
    .telemetry_write_o     (telemetry_write),
    .telemetry_word_o      (telemetry_word),
    .telemetry_wdata_o     (telemetry_wdata),
    .telemetry_rdata_i     (telemetry_rdata),
    .telemetry_late_i      (telemetry_late),
    .telemetry_late_rdata_i(telemetry_late_rdata),
    .telemetry_error_i     (telemetry_error),
    .log_level_i           (log_level),
    .log_drop_i            (log_drop),
    .irq_o                 (irq)
  );

  // ==========================================================================
  // Fast path
  // ==========================================================================
  logic           [         NCL-1:0]                emergency;
  logic           [         NCL-1:0]                warning;
  logic                                             droop_rec_valid;
  chb_droop_rec_t                                   droop_rec;
  logic           [DROOP_LOST_W-1:0]                droop_rec_lost;
  logic           [         NCL-1:0]                hot;
  logic           [         NCL-1:0]                critical;
  logic                                             ext_active;
  logic           [          NS-1:0][THERMAL_W-1:0] temperature;
  logic           [         NCL-1:0]                dvfs_fault;
  logic           [         NCL-1:0]                dvfs_stuck;

  chb_margin_agg #(
    .CFG(CFG)
  ) u_margin_agg (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .cfg_i      (margin_cfg),
    .code_i     (margin_code),
    .timestamp_i(timestamp),
    .emergency_o(emergency),
    .warning_o  (warning),
    .rec_valid_o(droop_rec_valid),
    .rec_o      (droop_rec),
    .rec_ready_i(1'b1),
    .rec_lost_o (droop_rec_lost),
    .status_o   (margin_status)
  );

  chb_droop_seq #(
    .CFG(CFG)
  ) u_droop_seq (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .cfg_i       (droop_cfg),
    .slot_index_i(slot_index),
    .slot_start_i(slot_start),
    .emergency_i (emergency),
    .warning_i   (warning),
    .critical_i  (critical),
    .ext_active_i(ext_active),
    .fault_i     (dvfs_stuck),
    .throttle_o  (issue_throttle),
    .stretch_o   (clock_stretch),
    .status_o    (droop_status)
  );

  chb_thermal #(
    .CFG(CFG)
  ) u_thermal (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .cfg_i           (thermal_cfg),
    .code_i          (thermal_code),
    .valid_i         (thermal_valid),
    .ext_in_i        (ext_throttle_sync),
    .sensor_clear_i  (sensor_clear),
    .emergency_i     (|emergency),
    .limit_exceeded_i(|limit_status.exceeded),
    .dvfs_fault_i    (|dvfs_fault),
    .hot_o           (hot),
    .critical_o      (critical),
    .ext_active_o    (ext_active),
    .temperature_o   (temperature),
    .ext_out_o       (ext_throttle_out),
    .status_o        (thermal_status)
  );

  // ==========================================================================
  // Epoch path: activity, power model, shared arithmetic
  // ==========================================================================
  logic                                       act_valid;
  logic         [           4:0]              act_core;
  logic         [ACTIVITY_W-1:0]              act_sum;

  logic                                       log_req_valid;
  chb_log_req_t                               log_req;
  logic                                       log_rsp_valid;
  chb_log_rsp_t                               log_rsp;

  logic                                       power_lns_valid;
  logic                                       power_lns_ready;
  chb_lns_req_t                               power_lns_req;
  logic                                       limit_lns_valid;
  logic                                       limit_lns_ready;
  chb_lns_req_t                               limit_lns_req;
  logic                                       lns_req_valid;
  chb_lns_req_t                               lns_req;
  logic                                       lns_rsp_valid;
  chb_lns_rsp_t                               lns_rsp;

  logic                                       power_valid;
  logic         [       NCL-1:0][  LNS_W-1:0] cluster_power;
  logic         [     LNS_W-1:0]              die_power;
  logic         [       NCL-1:0][  LNS_W-1:0] cluster_log_v;
  logic         [       NCL-1:0][VCODE_W-1:0] applied_vcode;
  logic         [        NC-1:0][VCODE_W-1:0] core_vcode;

  // Status fields, sized for the product, carry the applied codes and flags
  assign applied_vcode = dvfs_status.vcode[NCL-1:0];
  assign core_vcode    = dvfs_status.core_vcode[NC-1:0];
  assign dvfs_fault    = dvfs_status.fault[NCL-1:0];
  assign dvfs_stuck    = dvfs_status.stuck[NCL-1:0];

  chb_activity_acc #(
    .CFG(CFG)
  ) u_activity_acc (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .cfg_i        (act_cfg),
    .epoch_cycle_i(epoch_cycle),
    .event_inc_i  (event_inc),
    .sum_valid_o  (act_valid),
    .sum_core_o   (act_core),
    .sum_o        (act_sum)
  );

  chb_log_conv #(
    .req_t(chb_log_req_t),
    .rsp_t(chb_log_rsp_t)
  ) u_log_conv (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .req_valid_i(log_req_valid),
    .req_i      (log_req),
    .rsp_valid_o(log_rsp_valid),
    .rsp_o      (log_rsp)
  );

  chb_power_seq #(
    .CFG(CFG)
  ) u_power_seq (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .cfg_i          (power_cfg),
    .epoch_cycle_i  (epoch_cycle),
    .epoch_last_i   (epoch_last),
    .act_valid_i    (act_valid),
    .act_core_i     (act_core),
    .act_sum_i      (act_sum),
    .vcode_i        (applied_vcode),
    .core_vcode_i   (core_vcode),
    .temperature_i  (temperature),
    .log_req_valid_o(log_req_valid),
    .log_req_o      (log_req),
    .log_rsp_valid_i(log_rsp_valid),
    .log_rsp_i      (log_rsp),
    .set_read_o     (power_set_read),
    .set_addr_o     (power_set_addr),
    .set_data_i     (power_set_data),
    .lns_req_valid_o(power_lns_valid),
    .lns_req_ready_i(power_lns_ready),
    .lns_req_o      (power_lns_req),
    .lns_rsp_valid_i(lns_rsp_valid),
    .lns_rsp_i      (lns_rsp),
    .result_valid_o (power_valid),
    .cluster_power_o(cluster_power),
    .die_power_o    (die_power),
    .cluster_log_v_o(cluster_log_v),
    .status_o       (power_status)
  );

  chb_arb_fixed #(
    .req_t(chb_lns_req_t)
  ) u_lns_arb (
    .high_valid_i(power_lns_valid),
    .high_req_i  (power_lns_req),
    .high_ready_o(power_lns_ready),
    .low_valid_i (limit_lns_valid),
    .low_req_i   (limit_lns_req),
    .low_ready_o (limit_lns_ready),
    .req_valid_o (lns_req_valid),
    .req_o       (lns_req)
  );

  chb_lns_unit #(
    .req_t(chb_lns_req_t),
    .rsp_t(chb_lns_rsp_t)
  ) u_lns_unit (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .req_valid_i(lns_req_valid),
    .req_i      (lns_req),
    .rsp_valid_o(lns_rsp_valid),
    .rsp_o      (lns_rsp)
  );

  assign lns_status.overflow  = lns_rsp_valid & lns_rsp.overflow;
  assign lns_status.underflow = lns_rsp_valid & lns_rsp.underflow;

  // ==========================================================================
  // Control path: limit controller, antilog, DVFS
  // ==========================================================================
  logic                                 limit_alog_valid;
  logic                                 limit_alog_ready;
  chb_alog_req_t                        limit_alog_req;
  logic                                 alog_req_valid;
  chb_alog_req_t                        alog_req;
  logic                                 alog_rsp_valid;
  chb_alog_rsp_t                        alog_rsp;
  logic                                 target_valid;
  logic          [NCL-1:0][RATIO_W-1:0] target_ratio;
  logic                                 telemetry_alog_valid;
  logic                                 telemetry_alog_ready;
  chb_alog_req_t                        telemetry_alog_req;

  chb_limit_ctrl #(
    .CFG(CFG)
  ) u_limit_ctrl (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .cfg_i           (limit_cfg),
    .manual_i        (dvfs_cfg.manual_enable),
    .epoch_cycle_i   (epoch_cycle),
    .epoch_last_i    (epoch_last),
    .power_valid_i   (power_valid),
    .cluster_power_i (cluster_power),
    .die_power_i     (die_power),
    .cluster_log_v_i (cluster_log_v),
    .hot_i           (hot),
    .critical_i      (critical),
    .ext_active_i    (ext_active),
    .fault_i         (dvfs_fault),
    .lns_req_valid_o (limit_lns_valid),
    .lns_req_ready_i (limit_lns_ready),
    .lns_req_o       (limit_lns_req),
    .lns_rsp_valid_i (lns_rsp_valid),
    .lns_rsp_i       (lns_rsp),
    .alog_req_valid_o(limit_alog_valid),
    .alog_req_ready_i(limit_alog_ready),
    .alog_req_o      (limit_alog_req),
    .alog_rsp_valid_i(alog_rsp_valid),
    .alog_rsp_i      (alog_rsp),
    .set_read_o      (limit_set_read),
    .set_addr_o      (limit_set_addr),
    .set_data_i      (limit_set_data),
    .target_valid_o  (target_valid),
    .target_ratio_o  (target_ratio),
    .status_o        (limit_status)
  );

  chb_arb_fixed #(
    .req_t(chb_alog_req_t)
  ) u_alog_arb (
    .high_valid_i(limit_alog_valid),
    .high_req_i  (limit_alog_req),
    .high_ready_o(limit_alog_ready),
    .low_valid_i (telemetry_alog_valid),
    .low_req_i   (telemetry_alog_req),
    .low_ready_o (telemetry_alog_ready),
    .req_valid_o (alog_req_valid),
    .req_o       (alog_req)
  );

  chb_alog_conv #(
    .req_t(chb_alog_req_t),
    .rsp_t(chb_alog_rsp_t)
  ) u_alog_conv (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .req_valid_i(alog_req_valid),
    .req_i      (alog_req),
    .rsp_valid_o(alog_rsp_valid),
    .rsp_o      (alog_rsp)
  );

  chb_dvfs_seq #(
    .CFG(CFG)
  ) u_dvfs_seq (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .cfg_i           (dvfs_cfg),
    .trim_cluster_o  (trim_cluster),
    .trim_i          (dvfs_trim),
    .target_ratio_i  (target_ratio),
    .commit_pending_i(commit_pending),
    .epoch_last_i    (epoch_last),
    .commit_hold_o   (commit_hold),
    .hot_i           (hot),
    .critical_i      (critical),
    .ext_active_i    (ext_active),
    .fault_clear_i   (fault_clear),
    .freq_ratio_o    (freq_ratio),
    .freq_req_o      (freq_req),
    .freq_lock_i     (freq_lock_sync),
    .volt_target_o   (volt_target),
    .volt_slew_o     (volt_slew),
    .volt_req_o      (volt_req),
    .volt_done_i     (volt_done_sync),
    .core_vtarget_o  (core_vtarget),
    .core_vreq_o     (core_vreq),
    .core_vdone_i    (core_vdone_sync),
    .code_cluster_o  (code_cluster),
    .code_payload_o  (code_payload),
    .status_o        (dvfs_status)
  );

  // ==========================================================================
  // Telemetry
  // ==========================================================================
  chb_telemetry #(
    .CFG(CFG)
  ) u_telemetry (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .epoch_last_i    (epoch_last),
    .cluster_power_i (cluster_power),
    .alog_req_valid_o(telemetry_alog_valid),
    .alog_req_ready_i(telemetry_alog_ready),
    .alog_req_o      (telemetry_alog_req),
    .alog_rsp_valid_i(alog_rsp_valid),
    .alog_rsp_i      (alog_rsp),
    .rec_valid_i     (droop_rec_valid),
    .rec_i           (droop_rec),
    .rec_lost_i      (droop_rec_lost),
    .bus_setup_i     (telemetry_setup),
    .bus_read_i      (telemetry_read),
    .bus_write_i     (telemetry_write),
    .bus_word_i      (telemetry_word),
    .bus_wdata_i     (telemetry_wdata),
    .bus_rdata_o     (telemetry_rdata),
    .bus_late_o      (telemetry_late),
    .bus_late_rdata_o(telemetry_late_rdata),
    .bus_error_o     (telemetry_error),
    .log_level_o     (log_level),
    .log_drop_o      (log_drop)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_cores == NCL * CORES_PER_CLUSTER)
    else $error("chb_top: cores must be four per cluster");
    assert (NS == NCL)
    else $error("chb_top: one thermal sensor per cluster");
  end

  a_epoch_range :
  assert property (@(posedge clk) disable iff (!rst_sync_n) epoch_cycle <= EPOCH_LAST);

  // A lower in flight is a voltage request at or below the applied code
  for (genvar c = 0; c < NCL; c++) begin : g_assert_lower
    logic [VCODE_W-1:0] table_need;

    always_comb begin
      table_need = dvfs_cfg.op_vcode[NUM_OP_POINTS-1];
      for (int i = NUM_OP_POINTS - 1; i >= 0; i--) begin
        if (dvfs_cfg.op_ratio[i] >= dvfs_status.ratio[c]) begin
          table_need = dvfs_cfg.op_vcode[i];
        end
      end
    end

    a_lower_meets_table :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
      volt_req[c] && (volt_target[c] <= dvfs_status.vcode[c]) && $past(
        volt_req[c]
    ) |-> volt_target[c] >= table_need);
  end

  // The hold covers the whole table bank, trims and dropout included
  a_table_held_under_lower :
  assert property (@(posedge clk) disable iff (!rst_sync_n) $past(
      commit_hold
  ) |-> $stable(
      dvfs_cfg.op_ratio
  ) && $stable(
      dvfs_cfg.op_vcode
  ) && $stable(
      dvfs_cfg.dropout
  ));

  a_lns_one_grant :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    !(power_lns_valid && power_lns_ready && limit_lns_valid && limit_lns_ready));

  a_alog_one_grant :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    !(limit_alog_valid && limit_alog_ready && telemetry_alog_valid && telemetry_alog_ready));

  // The limit stage reads one set of powers for a whole epoch
  a_powers_change_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !$stable(
      {cluster_power, die_power}
  ) |-> $past(
      epoch_last
  ));

  c_emergency_during_volt_request :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    |(emergency & volt_req & ~volt_done_sync));

  logic [NCL-1:0] core_step_open;

  always_comb begin
    for (int c = 0; c < NCL; c++) begin
      core_step_open[c] = |core_vreq[c*(NC/NCL)+:(NC/NCL)];
    end
  end

  c_emergency_during_core_step :
  cover property (@(posedge clk) disable iff (!rst_sync_n) |(emergency & core_step_open));
`endif

endmodule
