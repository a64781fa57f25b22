// ============================================================================
// harness.sv : DVFS sequencer unit harness with acknowledge synchronizers
// ============================================================================

module chb_dvfs_harness
  import chb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Settings
  input logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] op_ratio,
  input logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] op_vcode,
  input logic [       SLEW_W-1:0]              volt_slew,
  input logic [             15:0]              volt_timeout,
  input logic [             15:0]              pll_timeout,
  input logic [             15:0]              drain_time,
  input logic [      RATIO_W-1:0]              safe_ratio,
  input logic [      RATIO_W-1:0]              hot_ratio,
  input logic [      RATIO_W-1:0]              ext_ratio,
  input logic                                  manual_enable,
  input logic [ NUM_CLUSTERS-1:0][RATIO_W-1:0] manual_ratio,
  input logic [    NUM_CORES-1:0][ TRIM_W-1:0] core_trim,
  input logic [    DROPOUT_W-1:0]              dropout,
  input logic [       SLEW_W-1:0]              core_slew,
  input logic [             15:0]              core_timeout,

  // Targets, caps and commit
  input  logic                                 commit_pending,
  input  logic                                 epoch_last,
  output logic                                 commit_hold,
  input  logic [NUM_CLUSTERS-1:0][RATIO_W-1:0] target_ratio,
  input  logic [NUM_CLUSTERS-1:0]              hot,
  input  logic [NUM_CLUSTERS-1:0]              critical,
  input  logic                                 ext_active,
  input  logic [NUM_CLUSTERS-1:0]              fault_clear,

  // Platform pins
  output logic [NUM_CLUSTERS-1:0][RATIO_W-1:0] freq_ratio,
  output logic [NUM_CLUSTERS-1:0]              freq_req,
  input  logic [NUM_CLUSTERS-1:0]              freq_lock,
  output logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] volt_target,
  output logic [NUM_CLUSTERS-1:0][ SLEW_W-1:0] volt_slew_out,
  output logic [NUM_CLUSTERS-1:0]              volt_req,
  input  logic [NUM_CLUSTERS-1:0]              volt_done,
  output logic [   NUM_CORES-1:0][VCODE_W-1:0] core_vtarget,
  output logic [   NUM_CORES-1:0]              core_vreq,
  input  logic [   NUM_CORES-1:0]              core_vdone,

  // Results
  output logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] vcode,
  output logic [NUM_CLUSTERS-1:0]              fault,
  output logic [NUM_CLUSTERS-1:0]              stuck,
  output logic [NUM_CLUSTERS-1:0][RATIO_W-1:0] status_ratio,
  output logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] status_vcode,
  output logic [NUM_CLUSTERS-1:0]              status_busy,
  output logic [NUM_CLUSTERS-1:0]              status_fault,
  output logic [NUM_CLUSTERS-1:0]              status_stuck,
  output logic [   NUM_CORES-1:0][VCODE_W-1:0] status_core_vcode,
  output logic [   NUM_CORES-1:0]              status_core_req,
  output logic [   NUM_CORES-1:0]              status_core_uncertain,
  output logic [   NUM_CORES-1:0]              status_core_cause,
  output logic                                 status_timeout,
  output logic                                 status_fault_rise,

  // Core codes of the visit, a cycle late
  output logic [                            2:0]              code_cluster,
  output logic [CORES_PER_CLUSTER-1:0][VCODE_W-1:0] code_payload
);

  // CHB_DVFS_SMALL builds the two-cluster, two-core size of the proof with the
  // product timebase. Ports keep the product size, and unused entries read 0.
`ifdef CHB_DVFS_SMALL
  localparam chb_cfg_t CFG = '{
      num_cores: 4,
      num_clusters: 2,
      num_sensors: 2,
      epoch_cycles: EPOCH_CYCLES,
      boot_ratio: 16,
      boot_vcode: 64,
      boot_core_vcode: 64,
      dvfs_tick_shift: 5,
      dvfs_timer_w: 12
  };
`else
  localparam chb_cfg_t CFG = CHB_CFG_DEFAULT;
`endif

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned NCO = CFG.num_cores;
  localparam int unsigned CORES = NCO / NCL;
  localparam int unsigned CLUSTER_W = $clog2(NCL);

  chb_dvfs_cfg_t                                    cfg;
  chb_dvfs_status_t                                 status;
  logic             [         NCL-1:0][RATIO_W-1:0] dut_freq_ratio;
  logic             [         NCL-1:0]              dut_freq_req;
  logic             [         NCL-1:0][VCODE_W-1:0] dut_volt_target;
  logic             [         NCL-1:0][ SLEW_W-1:0] dut_volt_slew;
  logic             [         NCL-1:0]              dut_volt_req;
  logic             [         NCO-1:0][VCODE_W-1:0] dut_core_vtarget;
  logic             [         NCO-1:0]              dut_core_vreq;
  logic             [NUM_CLUSTERS-1:0]              freq_lock_sync;
  logic             [NUM_CLUSTERS-1:0]              volt_done_sync;
  logic             [   NUM_CORES-1:0]              core_vdone_sync;
  logic             [   CLUSTER_W-1:0]              trim_cluster;
  logic             [   CLUSTER_W-1:0]              trim_cluster_q;
  logic             [       CORES-1:0][ TRIM_W-1:0] trim;
  logic             [   CLUSTER_W-1:0]              dut_code_cluster;
  logic             [       CORES-1:0][VCODE_W-1:0] dut_code_payload;

  always_comb begin
    cfg               = '0;
    cfg.op_ratio      = op_ratio;
    cfg.op_vcode      = op_vcode;
    cfg.volt_slew     = volt_slew;
    cfg.volt_timeout  = volt_timeout;
    cfg.pll_timeout   = pll_timeout;
    cfg.drain_time    = drain_time;
    cfg.safe_ratio    = safe_ratio;
    cfg.hot_ratio     = hot_ratio;
    cfg.ext_ratio     = ext_ratio;
    cfg.manual_enable = manual_enable;
    cfg.manual_ratio  = manual_ratio;
    cfg.core_trim     = core_trim;
    cfg.dropout       = dropout;
    cfg.core_slew     = core_slew;
    cfg.core_timeout  = core_timeout;
  end

  // Same synchronizers as the top level
  chb_sync #(
    .WIDTH(NUM_CLUSTERS)
  ) u_sync_lock (
    .clk  (clk),
    .rst_n(rst_n),
    .d_i  (freq_lock),
    .q_o  (freq_lock_sync)
  );

  chb_sync #(
    .WIDTH(NUM_CLUSTERS)
  ) u_sync_done (
    .clk  (clk),
    .rst_n(rst_n),
    .d_i  (volt_done),
    .q_o  (volt_done_sync)
  );

  chb_sync #(
    .WIDTH(NUM_CORES)
  ) u_sync_core_done (
    .clk  (clk),
    .rst_n(rst_n),
    .d_i  (core_vdone),
    .q_o  (core_vdone_sync)
  );

  // Trims of the named cluster a cycle later, as the register block serves them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_cluster_q <= '0;
    end else begin
      trim_cluster_q <= trim_cluster;
    end
  end

  always_comb begin
    trim = '0;
    for (int c = 0; c < NCL; c++) begin
      if (trim_cluster_q == CLUSTER_W'(c)) begin
        trim = core_trim[c*CORES+:CORES];
      end
    end
  end

  // Registered so that the bench reads them beside the pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_cluster <= '0;
      code_payload <= '0;
    end else begin
      code_cluster <= 3'(dut_code_cluster);
      code_payload <= (CORES_PER_CLUSTER * VCODE_W)'(dut_code_payload);
    end
  end

  chb_dvfs_seq #(
    .CFG(CFG)
  ) u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_i           (cfg),
    .trim_cluster_o  (trim_cluster),
    .trim_i          (trim),
    .target_ratio_i  (target_ratio[NCL-1:0]),
    .commit_pending_i(commit_pending),
    .epoch_last_i    (epoch_last),
    .commit_hold_o   (commit_hold),
    .hot_i           (hot[NCL-1:0]),
    .critical_i      (critical[NCL-1:0]),
    .ext_active_i    (ext_active),
    .fault_clear_i   (fault_clear[NCL-1:0]),
    .freq_ratio_o    (dut_freq_ratio),
    .freq_req_o      (dut_freq_req),
    .freq_lock_i     (freq_lock_sync[NCL-1:0]),
    .volt_target_o   (dut_volt_target),
    .volt_slew_o     (dut_volt_slew),
    .volt_req_o      (dut_volt_req),
    .volt_done_i     (volt_done_sync[NCL-1:0]),
    .core_vtarget_o  (dut_core_vtarget),
    .core_vreq_o     (dut_core_vreq),
    .core_vdone_i    (core_vdone_sync[NCO-1:0]),
    .code_cluster_o  (dut_code_cluster),
    .code_payload_o  (dut_code_payload),
    .status_o        (status)
  );

  assign freq_ratio            = (NUM_CLUSTERS * RATIO_W)'(dut_freq_ratio);
  assign freq_req              = NUM_CLUSTERS'(dut_freq_req);
  assign volt_target           = (NUM_CLUSTERS * VCODE_W)'(dut_volt_target);
  assign volt_slew_out         = (NUM_CLUSTERS * SLEW_W)'(dut_volt_slew);
  assign volt_req              = NUM_CLUSTERS'(dut_volt_req);
  assign core_vtarget          = (NUM_CORES * VCODE_W)'(dut_core_vtarget);
  assign core_vreq             = NUM_CORES'(dut_core_vreq);

  assign vcode                 = status.vcode;
  assign fault                 = status.fault;
  assign stuck                 = status.stuck;
  assign status_ratio          = status.ratio;
  assign status_vcode          = status.vcode;
  assign status_busy           = status.busy;
  assign status_fault          = status.fault;
  assign status_stuck          = status.stuck;
  assign status_core_vcode     = status.core_vcode;
  assign status_core_req       = status.core_req;
  assign status_core_uncertain = status.core_uncertain;
  assign status_core_cause     = status.core_cause;
  assign status_timeout        = status.timeout_pulse;
  assign status_fault_rise     = status.fault_rise;

endmodule
