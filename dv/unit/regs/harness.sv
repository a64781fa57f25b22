// ============================================================================
// harness.sv : APB slave and register block with a timing base
// ============================================================================

module chb_regs_harness
  import chb_pkg::*;
#(
  parameter chb_cfg_t    CFG   = CHB_CFG_DEFAULT,
  parameter int unsigned CORES = CFG.num_cores / CFG.num_clusters
) (
  input  logic                                clk,
  input  logic                                rst_n,

  input  logic [APB_ADDR_W-1:0]               paddr,
  input  logic                                psel,
  input  logic                                penable,
  input  logic                                pwrite,
  input  logic [APB_DATA_W-1:0]               pwdata,
  input  logic [APB_DATA_W/8-1:0]             pstrb,
  input  logic [2:0]                          pprot,
  output logic                                pready,
  output logic [APB_DATA_W-1:0]               prdata,
  output logic                                pslverr,

  output logic [EPOCH_CYCLE_W-1:0]            epoch_cycle,
  output logic                                epoch_last,
  input  logic                                commit_hold,
  output logic                                commit_pending,

  output chb_margin_cfg_t                     margin_cfg,
  output chb_droop_cfg_t                      droop_cfg,
  output chb_thermal_cfg_t                    thermal_cfg,
  output chb_act_cfg_t                        act_cfg,
  output chb_power_cfg_t                      power_cfg,
  output chb_limit_cfg_t                      limit_cfg,
  output chb_dvfs_cfg_t                       dvfs_cfg,
  output logic [CFG.num_sensors-1:0]          sensor_clear,
  output logic [CFG.num_clusters-1:0]         fault_clear,

  input  logic                                power_set_read,
  input  chb_set_addr_t                       power_set_addr,
  output chb_set_data_t                       power_set_data,
  input  logic                                limit_set_read,
  input  chb_set_addr_t                       limit_set_addr,
  output chb_set_data_t                       limit_set_data,

  input  logic [$clog2(CFG.num_clusters)-1:0] trim_cluster,
  output logic [CORES-1:0][TRIM_W-1:0]        trim,
  input  logic [$clog2(CFG.num_clusters)-1:0] code_cluster,
  input  logic [CORES-1:0][VCODE_W-1:0]       code_payload,

  input  chb_margin_status_t                  margin_status,
  input  chb_droop_status_t                   droop_status,
  input  chb_thermal_status_t                 thermal_status,
  input  chb_power_status_t                   power_status,
  input  chb_limit_status_t                   limit_status,
  input  chb_dvfs_status_t                    dvfs_status,
  input  chb_lns_status_t                     lns_status,
  input  logic                                log_level,
  input  logic                                log_drop,
  output logic                                irq
);

  localparam logic [EPOCH_CYCLE_W-1:0] EPOCH_LAST = EPOCH_CYCLE_W'(CFG.epoch_cycles - 1);

  logic [TIMESTAMP_W-1:0]  timestamp;
  logic                    bus_setup;
  logic                    bus_write;
  logic                    bus_read;
  logic [APB_ADDR_W-1:0]   bus_addr;
  logic [APB_DATA_W-1:0]   bus_wdata;
  logic [APB_DATA_W/8-1:0] bus_wstrb;
  logic [APB_DATA_W-1:0]   bus_rdata;
  logic                    bus_late;
  logic [APB_DATA_W-1:0]   bus_late_rdata;
  logic                    bus_error;
  logic                    telemetry_read;
  logic                    telemetry_write;

  // No telemetry unit in this harness, so its whole page is undefined
  logic                    telemetry_error;

  assign telemetry_error = telemetry_read || telemetry_write;

  // Timing base as in the top level
  assign epoch_last = (epoch_cycle == EPOCH_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_cycle <= '0;
      timestamp   <= '0;
    end else begin
      epoch_cycle <= epoch_last ? '0 : epoch_cycle + 1'b1;
      timestamp   <= timestamp + 1'b1;
    end
  end

  chb_apb_slave u_apb_slave (
    .clk        (clk),
    .rst_n      (rst_n),
    .paddr_i    (paddr),
    .psel_i     (psel),
    .penable_i  (penable),
    .pwrite_i   (pwrite),
    .pwdata_i   (pwdata),
    .pstrb_i    (pstrb),
    .pprot_i    (pprot),
    .pready_o   (pready),
    .prdata_o   (prdata),
    .pslverr_o  (pslverr),
    .bus_setup_o(bus_setup),
    .bus_write_o(bus_write),
    .bus_read_o (bus_read),
    .bus_addr_o (bus_addr),
    .bus_wdata_o(bus_wdata),
    .bus_wstrb_o(bus_wstrb),
    .bus_rdata_i(bus_rdata),
    .bus_late_i (bus_late),
    .bus_late_rdata_i(bus_late_rdata),
    .bus_error_i(bus_error)
  );

  chb_regs #(
    .CFG(CFG)
  ) u_regs (
    .clk             (clk),
    .rst_n           (rst_n),
    .epoch_last_i    (epoch_last),
    .timestamp_i     (timestamp),
    .commit_hold_i   (commit_hold),
    .commit_pending_o(commit_pending),
    .bus_setup_i     (bus_setup),
    .bus_write_i     (bus_write),
    .bus_read_i      (bus_read),
    .bus_addr_i      (bus_addr),
    .bus_wdata_i     (bus_wdata),
    .bus_wstrb_i     (bus_wstrb),
    .bus_rdata_o     (bus_rdata),
    .bus_late_o      (bus_late),
    .bus_late_rdata_o(bus_late_rdata),
    .bus_error_o     (bus_error),
    .margin_cfg_o    (margin_cfg),
    .droop_cfg_o     (droop_cfg),
    .thermal_cfg_o   (thermal_cfg),
    .act_cfg_o       (act_cfg),
    .power_cfg_o     (power_cfg),
    .limit_cfg_o     (limit_cfg),
    .dvfs_cfg_o      (dvfs_cfg),
    .sensor_clear_o  (sensor_clear),
    .fault_clear_o   (fault_clear),
    .power_set_read_i(power_set_read),
    .power_set_addr_i(power_set_addr),
    .power_set_data_o(power_set_data),
    .limit_set_read_i(limit_set_read),
    .limit_set_addr_i(limit_set_addr),
    .limit_set_data_o(limit_set_data),
    .trim_cluster_i  (trim_cluster),
    .trim_o          (trim),
    .code_cluster_i  (code_cluster),
    .code_payload_i  (code_payload),
    .margin_status_i (margin_status),
    .droop_status_i  (droop_status),
    .thermal_status_i(thermal_status),
    .power_status_i  (power_status),
    .limit_status_i  (limit_status),
    .dvfs_status_i   (dvfs_status),
    .lns_status_i    (lns_status),
    .telemetry_setup_o(),
    .telemetry_read_o (telemetry_read),
    .telemetry_write_o(telemetry_write),
    .telemetry_word_o (),
    .telemetry_wdata_o(),
    .telemetry_rdata_i('0),
    .telemetry_late_i (1'b0),
    .telemetry_late_rdata_i('0),
    .telemetry_error_i(telemetry_error),
    .log_level_i     (log_level),
    .log_drop_i      (log_drop),
    .irq_o           (irq)
  );

endmodule
