// ============================================================================
// chb_limit_ctrl.sv : power limit and frequency law controller
// ============================================================================

module chb_limit_ctrl
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic                               clk,
  // rst_n also opens the clock gates and is sampled by assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic                               rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input chb_limit_cfg_t                     cfg_i,
  input logic                               manual_i,
  input logic           [EPOCH_CYCLE_W-1:0] epoch_cycle_i,
  input logic                               epoch_last_i,

  input logic                                   power_valid_i,
  input logic [CFG.num_clusters-1:0][LNS_W-1:0] cluster_power_i,
  input logic [           LNS_W-1:0]            die_power_i,
  input logic [CFG.num_clusters-1:0][LNS_W-1:0] cluster_log_v_i,
  input logic [CFG.num_clusters-1:0]            hot_i,
  input logic [CFG.num_clusters-1:0]            critical_i,
  input logic                                   ext_active_i,
  input logic [CFG.num_clusters-1:0]            fault_i,

  output logic         lns_req_valid_o,
  input  logic         lns_req_ready_i,
  output chb_lns_req_t lns_req_o,
  input  logic         lns_rsp_valid_i,
  input  chb_lns_rsp_t lns_rsp_i,

  output logic          alog_req_valid_o,
  input  logic          alog_req_ready_i,
  output chb_alog_req_t alog_req_o,
  input  logic          alog_rsp_valid_i,
  input  chb_alog_rsp_t alog_rsp_i,

  output logic          set_read_o,
  output chb_set_addr_t set_addr_o,
  input  chb_set_data_t set_data_i,

  output logic                                                  target_valid_o,
  output logic              [CFG.num_clusters-1:0][RATIO_W-1:0] target_ratio_o,
  output chb_limit_status_t                                     status_o
);

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned BANK_ADDR_W = 5;

  typedef logic signed [LNS_LOG_W-1:0] log_t;

  // ==========================================================================
  // Run control
  // ==========================================================================
  logic fresh;
  logic active;
  logic run_start;
  logic post;
  logic abort;
  logic overrun_q;

  // A run still active in cycle 319 cannot post before the boundary and ends there
  assign abort     = epoch_last_i && active;
  assign run_start = (epoch_cycle_i == '0) && fresh && cfg_i.enable && !overrun_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh     <= 1'b0;
      active    <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      if (epoch_last_i) begin
        fresh <= power_valid_i;
      end

      if (run_start) begin
        active <= 1'b1;
      end else if (post || abort) begin
        active <= 1'b0;
      end

      overrun_q <= abort;
    end
  end

  // ==========================================================================
  // Shared power read
  // ==========================================================================
  // One read port serves the request and the result side. Results that compare against P_c
  // never arrive while a term or step item is formed, because the term phase waits 9 cycles.
  logic     [2:0] index;
  logic     [2:0] result_index;
  logic           power_request;
  logic     [2:0] power_index;
  chb_lns_t       power_read;

  assign power_index = power_request ? index : result_index;

  always_comb begin
    power_read = '0;
    for (int k = 0; k < NCL; k++) begin
      if (power_index == 3'(k)) begin
        power_read = chb_lns_t'(cluster_power_i[k]);
      end
    end
  end

  // ==========================================================================
  // Item list and operand store
  // ==========================================================================
  logic           [            1:0][LNS_W+LNS_EXT_W-1:0] average;
  logic           [            1:0][      LNS_EXT_W-1:0] decay_ext;
  chb_lns_t                                              budget;
  logic           [            1:0][          LNS_W-1:0] headroom;
  logic           [        NCL-1:0]                      clamped;
  logic           [        NCL-1:0]                      current_limited;
  logic                                                  bank_x_read;
  logic           [BANK_ADDR_W-1:0]                      bank_x_addr;
  chb_lns_t                                              bank_x_data;
  logic                                                  bank_y_read;
  logic           [BANK_ADDR_W-1:0]                      bank_y_addr;
  chb_lns_t                                              bank_y_data;
  logic                                                  grant_open;
  // The result flag and destination are used by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                  result_hit;
  chb_limit_dst_e                                        result_dest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  step_valid;
  chb_lns_t                                              step;
  logic                                                  budget_empty;
  logic                                                  ratio_overflow;
  logic                                                  manual_q;
  logic                                                  at_upper;
  logic                                                  at_lower;

  chb_limit_seq #(
    .CFG        (CFG),
    .BANK_ADDR_W(BANK_ADDR_W)
  ) u_seq (
    .clk            (clk),
    .rst_n          (rst_n),
    .run_start_i    (run_start),
    .post_i         (post),
    .abort_i        (abort),
    .die_power_i    (die_power_i),
    .cluster_log_v_i(cluster_log_v_i),
    .power_read_i   (power_read),
    .power_request_o(power_request),
    .index_o        (index),
    .set_read_o     (set_read_o),
    .set_addr_o     (set_addr_o),
    .set_data_i     (set_data_i),
    .bank_x_read_o  (bank_x_read),
    .bank_x_addr_o  (bank_x_addr),
    .bank_x_data_i  (bank_x_data),
    .bank_y_read_o  (bank_y_read),
    .bank_y_addr_o  (bank_y_addr),
    .bank_y_data_i  (bank_y_data),
    .grant_open_o   (grant_open),
    .average_i      (average),
    .decay_ext_i    (decay_ext),
    .budget_i       (budget),
    .clamped_i      (clamped),
    .lns_req_valid_o(lns_req_valid_o),
    .lns_req_ready_i(lns_req_ready_i),
    .lns_req_o      (lns_req_o)
  );

  chb_limit_store #(
    .CFG        (CFG),
    .BANK_ADDR_W(BANK_ADDR_W)
  ) u_store (
    .clk              (clk),
    .rst_n            (rst_n),
    .enable_i         (cfg_i.enable),
    .active_i         (active),
    .die_power_i      (die_power_i),
    .power_read_i     (power_read),
    .lns_rsp_valid_i  (lns_rsp_valid_i),
    .lns_rsp_i        (lns_rsp_i),
    .result_hit_o     (result_hit),
    .result_dest_o    (result_dest),
    .result_index_o   (result_index),
    .manual_i         (manual_q),
    .at_upper_i       (at_upper),
    .at_lower_i       (at_lower),
    .bank_x_read_i    (bank_x_read),
    .bank_x_addr_i    (bank_x_addr),
    .bank_x_data_o    (bank_x_data),
    .bank_y_read_i    (bank_y_read),
    .bank_y_addr_i    (bank_y_addr),
    .bank_y_data_o    (bank_y_data),
    .grant_open_i     (grant_open),
    .average_o        (average),
    .decay_ext_o      (decay_ext),
    .budget_o         (budget),
    .headroom_o       (headroom),
    .clamped_o        (clamped),
    .current_limited_o(current_limited),
    .step_valid_o     (step_valid),
    .step_o           (step),
    .budget_empty_o   (budget_empty),
    .ratio_overflow_o (ratio_overflow)
  );

  // ==========================================================================
  // Frequency law and posting
  // ==========================================================================
  log_t [          NCL-1:0] log_f;
  logic [EPOCH_CYCLE_W-1:0] finish_cycle;

  chb_limit_law #(
    .CFG(CFG)
  ) u_law (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_i           (cfg_i),
    .epoch_cycle_i   (epoch_cycle_i),
    .run_start_i     (run_start),
    .active_i        (active),
    .abort_i         (abort),
    .manual_i        (manual_i),
    .hot_i           (hot_i),
    .critical_i      (critical_i),
    .ext_active_i    (ext_active_i),
    .fault_i         (fault_i),
    .cluster_i       (result_index),
    .step_valid_i    (step_valid),
    .step_i          (step),
    .step_underflow_i(lns_rsp_i.underflow),
    .step_overflow_i (lns_rsp_i.overflow),
    .power_zero_i    (power_read.zero),
    .budget_empty_i  (budget_empty),
    .ratio_overflow_i(ratio_overflow),
    .manual_o        (manual_q),
    .at_upper_o      (at_upper),
    .at_lower_o      (at_lower),
    .alog_req_valid_o(alog_req_valid_o),
    .alog_req_ready_i(alog_req_ready_i),
    .alog_req_o      (alog_req_o),
    .alog_rsp_valid_i(alog_rsp_valid_i),
    .alog_rsp_i      (alog_rsp_i),
    .post_o          (post),
    .target_valid_o  (target_valid_o),
    .target_ratio_o  (target_ratio_o),
    .log_f_o         (log_f),
    .finish_cycle_o  (finish_cycle)
  );

  // ==========================================================================
  // Status
  // ==========================================================================
  // Firmware sees the flags of completed runs only, so an aborted run never mixes with the last
  // one. The split keeps reading the working flags.
  logic           publish;
  logic           flags_clk;
  logic [NCL-1:0] clamped_published;
  logic [NCL-1:0] current_limited_published;

  assign publish = post && !abort;

  chb_clock_gate u_gate_flags (
    .clk      (clk),
    .en_i     (publish || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (flags_clk)
  );

  always_ff @(posedge flags_clk or negedge rst_n) begin
    if (!rst_n) begin
      clamped_published         <= '0;
      current_limited_published <= '0;
    end else begin
      clamped_published         <= clamped;
      current_limited_published <= current_limited;
    end
  end

  logic [1:0] exceeded;
  logic [1:0] exceeded_last;
  logic       exceeded_rise_q;

  // The zero and sign flags lead the word
  for (genvar w = 0; w < 2; w++) begin : g_exceeded
    assign exceeded[w] = headroom[w][LNS_W-2] && !headroom[w][LNS_W-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exceeded_last   <= '0;
      exceeded_rise_q <= 1'b0;
    end else begin
      exceeded_last   <= exceeded;
      exceeded_rise_q <= |(exceeded & ~exceeded_last);
    end
  end

  assign status_o.average         = average;
  assign status_o.headroom        = headroom;
  assign status_o.exceeded        = exceeded;
  assign status_o.log_f           = log_f;
  assign status_o.clamped         = clamped_published;
  assign status_o.current_limited = current_limited_published;
  assign status_o.finish_cycle    = finish_cycle;
  assign status_o.overrun         = overrun_q;
  assign status_o.exceeded_rise   = exceeded_rise_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (NCL == 8)
    else $error("chb_limit_ctrl: program is built for 8 clusters");
  end

  a_power_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hit && (result_dest inside {LIMIT_DST_CAP, LIMIT_DST_SHARE, LIMIT_DST_GAIN})
    |-> !power_request);

  a_idle_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_cycle_i == '0 |-> !active);

  a_overrun_skips_start :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_q |-> !run_start);

  a_flags_with_post :
  assert property (@(posedge clk) disable iff (!rst_n) !publish |=> $stable(
      clamped_published
  ) && $stable(
      current_limited_published
  ));

  a_abort_without_post :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !target_valid_o);
`endif

endmodule
