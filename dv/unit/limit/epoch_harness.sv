// ============================================================================
// epoch_harness.sv : power and limit stages on the real arithmetic
// ============================================================================

module epoch_harness
  import chb_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  chb_power_cfg_t                                       power_cfg_i,
    input  chb_limit_cfg_t                                       limit_cfg_i,
    input  chb_set_data_t     [NUM_POWER_SET-1:0]                power_set_words_i,
    input  chb_set_data_t     [NUM_LIMIT_SET-1:0]                limit_set_words_i,
    input  logic                                                 manual_i,
    input  logic              [EPOCH_CYCLE_W-1:0]                epoch_cycle_i,
    input  logic                                                 epoch_last_i,
    input  logic                                                 act_valid_i,
    input  logic              [              4:0]                act_core_i,
    input  logic              [   ACTIVITY_W-1:0]                act_sum_i,
    input  logic              [ NUM_CLUSTERS-1:0][  VCODE_W-1:0] vcode_i,
    input  logic              [    NUM_CORES-1:0][  VCODE_W-1:0] core_vcode_i,
    input  logic              [  NUM_SENSORS-1:0][THERMAL_W-1:0] temperature_i,
    input  logic              [ NUM_CLUSTERS-1:0]                hot_i,
    input  logic              [ NUM_CLUSTERS-1:0]                critical_i,
    input  logic                                                 ext_active_i,
    input  logic              [ NUM_CLUSTERS-1:0]                fault_i,
    output logic                                                 result_valid_o,
    output logic              [ NUM_CLUSTERS-1:0][    LNS_W-1:0] cluster_power_o,
    output logic              [        LNS_W-1:0]                die_power_o,
    output logic              [ NUM_CLUSTERS-1:0][    LNS_W-1:0] cluster_log_v_o,
    output chb_power_status_t                                    power_status_o,
    output logic                                                 target_valid_o,
    output logic              [ NUM_CLUSTERS-1:0][  RATIO_W-1:0] target_ratio_o,
    output chb_limit_status_t                                    limit_status_o,
    output logic                                                 lns_req_valid_o,
    output chb_lns_req_t                                         lns_req_o,
    output logic                                                 lns_rsp_valid_o,
    output logic                                                 alog_req_valid_o,
    output logic                                                 alog_rsp_valid_o
);

  logic          log_req_valid;
  chb_log_req_t  log_req;
  logic          log_rsp_valid;
  chb_log_rsp_t  log_rsp;
  logic          power_valid;
  logic          power_ready;
  chb_lns_req_t  power_req;
  logic          limit_valid;
  logic          limit_ready;
  chb_lns_req_t  limit_req;
  logic          lns_rsp_valid;
  chb_lns_rsp_t  lns_rsp;
  logic          alog_valid;
  logic          alog_ready;
  chb_alog_req_t alog_req;
  logic          alog_req_valid;
  chb_alog_req_t alog_req_arb;
  logic          alog_rsp_valid;
  chb_alog_rsp_t alog_rsp;
  logic          power_set_read;
  chb_set_addr_t power_set_addr;
  chb_set_data_t power_set_data;
  logic          limit_set_read;
  chb_set_addr_t limit_set_addr;
  chb_set_data_t limit_set_data;

  assign lns_rsp_valid_o  = lns_rsp_valid;
  assign alog_req_valid_o = alog_req_valid;
  assign alog_rsp_valid_o = alog_rsp_valid;

  chb_log_conv u_log_conv (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid_i(log_req_valid),
      .req_i      (log_req),
      .rsp_valid_o(log_rsp_valid),
      .rsp_o      (log_rsp)
  );

  chb_power_seq u_power_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_i          (power_cfg_i),
      .epoch_cycle_i  (epoch_cycle_i),
      .epoch_last_i   (epoch_last_i),
      .act_valid_i    (act_valid_i),
      .act_core_i     (act_core_i),
      .act_sum_i      (act_sum_i),
      .vcode_i        (vcode_i),
      .core_vcode_i   (core_vcode_i),
      .temperature_i  (temperature_i),
      .log_req_valid_o(log_req_valid),
      .log_req_o      (log_req),
      .log_rsp_valid_i(log_rsp_valid),
      .log_rsp_i      (log_rsp),
      .set_read_o     (power_set_read),
      .set_addr_o     (power_set_addr),
      .set_data_i     (power_set_data),
      .lns_req_valid_o(power_valid),
      .lns_req_ready_i(power_ready),
      .lns_req_o      (power_req),
      .lns_rsp_valid_i(lns_rsp_valid),
      .lns_rsp_i      (lns_rsp),
      .result_valid_o (result_valid_o),
      .cluster_power_o(cluster_power_o),
      .die_power_o    (die_power_o),
      .cluster_log_v_o(cluster_log_v_o),
      .status_o       (power_status_o)
  );

  // Power settings file, answered from the settings on the ports one cycle after the read
  always_ff @(posedge clk) begin
    if (power_set_read) begin
      unique case (power_set_addr)
        PSET_LOG_C:  power_set_data <= power_set_words_i[PSET_LOG_C];
        PSET_LEAK_A: power_set_data <= power_set_words_i[PSET_LEAK_A];
        default:     power_set_data <= 'x;
      endcase
    end else begin
      power_set_data <= 'x;
    end
  end

  chb_arb_fixed #(
      .req_t(chb_lns_req_t)
  ) u_lns_arb (
      .high_valid_i(power_valid),
      .high_req_i  (power_req),
      .high_ready_o(power_ready),
      .low_valid_i (limit_valid),
      .low_req_i   (limit_req),
      .low_ready_o (limit_ready),
      .req_valid_o (lns_req_valid_o),
      .req_o       (lns_req_o)
  );

  chb_lns_unit u_lns_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid_i(lns_req_valid_o),
      .req_i      (lns_req_o),
      .rsp_valid_o(lns_rsp_valid),
      .rsp_o      (lns_rsp)
  );

  chb_limit_ctrl u_limit_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (limit_cfg_i),
      .manual_i        (manual_i),
      .epoch_cycle_i   (epoch_cycle_i),
      .epoch_last_i    (epoch_last_i),
      .power_valid_i   (result_valid_o),
      .cluster_power_i (cluster_power_o),
      .die_power_i     (die_power_o),
      .cluster_log_v_i (cluster_log_v_o),
      .hot_i           (hot_i),
      .critical_i      (critical_i),
      .ext_active_i    (ext_active_i),
      .fault_i         (fault_i),
      .lns_req_valid_o (limit_valid),
      .lns_req_ready_i (limit_ready),
      .lns_req_o       (limit_req),
      .lns_rsp_valid_i (lns_rsp_valid),
      .lns_rsp_i       (lns_rsp),
      .alog_req_valid_o(alog_valid),
      .alog_req_ready_i(alog_ready),
      .alog_req_o      (alog_req),
      .alog_rsp_valid_i(alog_rsp_valid),
      .alog_rsp_i      (alog_rsp),
      .set_read_o      (limit_set_read),
      .set_addr_o      (limit_set_addr),
      .set_data_i      (limit_set_data),
      .target_valid_o  (target_valid_o),
      .target_ratio_o  (target_ratio_o),
      .status_o        (limit_status_o)
  );

  // Limit settings file, answered from the settings the test drives, one cycle after the read
  always_ff @(posedge clk) begin
    limit_set_data <= limit_set_read ? limit_set_words_i[limit_set_addr[3:0]] : 'x;
  end

  chb_arb_fixed #(
      .req_t(chb_alog_req_t)
  ) u_alog_arb (
      .high_valid_i(alog_valid),
      .high_req_i  (alog_req),
      .high_ready_o(alog_ready),
      .low_valid_i (1'b0),
      .low_req_i   ('0),
      .low_ready_o (),
      .req_valid_o (alog_req_valid),
      .req_o       (alog_req_arb)
  );

  chb_alog_conv u_alog_conv (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid_i(alog_req_valid),
      .req_i      (alog_req_arb),
      .rsp_valid_o(alog_rsp_valid),
      .rsp_o      (alog_rsp)
  );

endmodule
