// ============================================================================
// harness.sv : DVFS ordering and progress proof harness
// ============================================================================

module chb_dvfs_formal
  import chb_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] op_ratio,
  input logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] op_vcode,
  input logic [       SLEW_W-1:0]              volt_slew,
  input logic [              1:0]              volt_timeout,
  input logic [              1:0]              pll_timeout,
  input logic [              1:0]              drain_time,
  input logic [      RATIO_W-1:0]              safe_ratio,
  input logic [      RATIO_W-1:0]              hot_ratio,
  input logic [      RATIO_W-1:0]              ext_ratio,
  input logic                                  manual_enable,
  input logic [ NUM_CLUSTERS-1:0][RATIO_W-1:0] manual_ratio,
  input logic                                  target_valid,
  input logic [              1:0][RATIO_W-1:0] target_ratio,
  input logic [              1:0]              hot,
  input logic [              1:0]              critical,
  input logic                                  ext_active,
  input logic [              1:0]              fault_clear,
  input logic [              1:0]              freq_lock,
  input logic [              1:0]              volt_done
);

  localparam chb_cfg_t CFG = '{
    num_cores:    8,
    num_clusters: 2,
    num_sensors:  2,
    epoch_cycles: 320,
    boot_ratio:   16,
    boot_vcode:   64
  };

  localparam int unsigned NCL     = CFG.num_clusters;
  localparam int unsigned COUNT_W = 16;

  chb_dvfs_cfg_t                           cfg;
  logic             [NCL-1:0][RATIO_W-1:0] freq_ratio;
  logic             [NCL-1:0]              freq_req;
  logic             [NCL-1:0][VCODE_W-1:0] volt_target;
  logic             [NCL-1:0][ SLEW_W-1:0] volt_slew_out;
  logic             [NCL-1:0]              volt_req;
  logic             [NCL-1:0][VCODE_W-1:0] vcode;
  logic             [NCL-1:0]              fault;
  logic             [NCL-1:0]              stuck;
  chb_dvfs_status_t                        status;

  always_comb begin
    cfg               = '0;
    cfg.op_ratio      = op_ratio;
    cfg.op_vcode      = op_vcode;
    cfg.volt_slew     = volt_slew;
    cfg.volt_timeout  = 16'(volt_timeout);
    cfg.pll_timeout   = 16'(pll_timeout);
    cfg.drain_time    = 16'(drain_time);
    cfg.safe_ratio    = safe_ratio;
    cfg.hot_ratio     = hot_ratio;
    cfg.ext_ratio     = ext_ratio;
    cfg.manual_enable = manual_enable;
    cfg.manual_ratio  = manual_ratio;
  end

  chb_dvfs_seq #(
    .CFG(CFG)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_i         (cfg),
    .target_valid_i(target_valid),
    .target_ratio_i(target_ratio),
    .hot_i         (hot),
    .critical_i    (critical),
    .ext_active_i  (ext_active),
    .fault_clear_i (fault_clear),
    .freq_ratio_o  (freq_ratio),
    .freq_req_o    (freq_req),
    .freq_lock_i   (freq_lock),
    .volt_target_o (volt_target),
    .volt_slew_o   (volt_slew_out),
    .volt_req_o    (volt_req),
    .volt_done_i   (volt_done),
    .vcode_o       (vcode),
    .fault_o       (fault),
    .stuck_o       (stuck),
    .status_o      (status)
  );

  // Scanned from the top entry down, unlike the design
  function automatic logic [VCODE_W-1:0] table_need(
    input logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] ratios,
    input logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] codes, input logic [RATIO_W-1:0] ratio);
    table_need = codes[NUM_OP_POINTS-1];
    for (int i = NUM_OP_POINTS - 1; i >= 0; i--) begin
      if (ratios[i] >= ratio) begin
        table_need = codes[i];
      end
    end
  endfunction

  // Start in reset, later resets are free
  logic       started = 1'b0;
  logic [5:0] waits_first;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    waits_first <= {volt_timeout, pll_timeout, drain_time};
  end

  // Wait settings stay small and fixed so the bounds are reachable, and the
  // table is in the order firmware must keep
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume ({volt_timeout, pll_timeout, drain_time} == waits_first);
    end
    assume (volt_slew <= 3'd1);
    for (int i = 0; i < NUM_OP_POINTS - 1; i++) begin
      assume (op_ratio[i] <= op_ratio[i+1]);
      assume (op_vcode[i] <= op_vcode[i+1]);
    end
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  logic                                  past_valid;
  logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] op_ratio_past;
  logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] op_vcode_past;
  logic [          NCL-1:0]              freq_req_past;
  logic [          NCL-1:0]              volt_req_past;
  logic [          NCL-1:0]              freq_lock_past;
  logic [          NCL-1:0]              volt_done_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid     <= 1'b0;
      op_ratio_past  <= '0;
      op_vcode_past  <= '0;
      freq_req_past  <= '0;
      volt_req_past  <= '0;
      freq_lock_past <= '0;
      volt_done_past <= '0;
    end else begin
      past_valid     <= 1'b1;
      op_ratio_past  <= op_ratio;
      op_vcode_past  <= op_vcode;
      freq_req_past  <= freq_req;
      volt_req_past  <= volt_req;
      freq_lock_past <= freq_lock;
      volt_done_past <= volt_done;
    end
  end

  // ==========================================================================
  // Rail monitors
  // ==========================================================================
  for (genvar c = 0; c < NCL; c++) begin : g_rail
    logic [VCODE_W-1:0] rail_low;
    logic               rail_uncertain;
    logic [RATIO_W-1:0] rail_ratio;
    logic [VCODE_W-1:0] low_now;
    logic               uncertain_now;
    logic [RATIO_W-1:0] ratio_now;
    logic [COUNT_W-1:0] volt_bound;
    logic [COUNT_W-1:0] volt_high_count;
    logic [COUNT_W-1:0] freq_high_count;
    logic [COUNT_W-1:0] volt_drain_count;
    logic [COUNT_W-1:0] freq_drain_count;
    logic [VCODE_W-1:0] distance;
    logic               volt_rose;
    logic               freq_rose;
    logic               volt_fell;
    logic               freq_fell;
    logic               idle;

    assign volt_rose = volt_req[c] && !volt_req_past[c];
    assign freq_rose = freq_req[c] && !freq_req_past[c];
    assign volt_fell = !volt_req[c] && volt_req_past[c];
    assign freq_fell = !freq_req[c] && freq_req_past[c];

    // Rail point from the handshake seen at the pins, known in the cycle after the fall
    always_comb begin
      low_now       = rail_low;
      uncertain_now = rail_uncertain;
      ratio_now     = rail_ratio;
      if (volt_fell && volt_done_past[c]) begin
        low_now       = volt_target[c];
        uncertain_now = 1'b0;
      end else if (volt_fell) begin
        low_now       = (volt_target[c] < rail_low) ? volt_target[c] : rail_low;
        uncertain_now = 1'b1;
      end
      if (freq_fell && (freq_lock_past[c] || freq_ratio[c] > rail_ratio)) begin
        ratio_now = freq_ratio[c];
      end
    end

    always_comb begin
      if (uncertain_now) begin
        distance = '1;
      end else if (volt_target[c] > low_now) begin
        distance = volt_target[c] - low_now;
      end else begin
        distance = low_now - volt_target[c];
      end
    end

    assign idle = !volt_req[c] && !freq_req[c] && !stuck[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rail_low         <= VCODE_W'(CFG.boot_vcode);
        rail_uncertain   <= 1'b0;
        rail_ratio       <= RATIO_W'(CFG.boot_ratio);
        volt_bound       <= '0;
        volt_high_count  <= '0;
        freq_high_count  <= '0;
        volt_drain_count <= '0;
        freq_drain_count <= '0;
      end else begin
        rail_low       <= low_now;
        rail_uncertain <= uncertain_now;
        rail_ratio     <= ratio_now;

        if (volt_rose) begin
          volt_bound <= COUNT_W'(NCL) * (COUNT_W'(volt_timeout)
                      + (COUNT_W'(distance) << volt_slew_out[c]) + 1'b1);
        end
        volt_high_count  <= volt_req[c] ? volt_high_count + 1'b1 : '0;
        freq_high_count  <= freq_req[c] ? freq_high_count + 1'b1 : '0;
        volt_drain_count <= (idle && volt_done[c]) ? volt_drain_count + 1'b1 : '0;
        freq_drain_count <= (idle && freq_lock[c]) ? freq_drain_count + 1'b1 : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && past_valid) begin
        assert (!(volt_req[c] && freq_req[c]));
        if (freq_rose) begin
          assert (table_need(op_ratio_past, op_vcode_past, freq_ratio[c]) <= low_now);
          assert (!freq_lock_past[c]);
        end
        if (volt_rose) begin
          assert (volt_target[c] >= table_need(op_ratio_past, op_vcode_past, ratio_now));
          assert (!volt_done_past[c]);
        end
        if (volt_req[c] && !volt_rose) begin
          assert (volt_high_count <= volt_bound);
        end
        assert (freq_high_count <= COUNT_W'(NCL) * (COUNT_W'(pll_timeout) + 1));
        // The other rail can drain first, drop its retry and drain once more
        assert (volt_drain_count <= COUNT_W'(NCL) * (3 * COUNT_W'(drain_time) + 4) + 2);
        assert (freq_drain_count <= COUNT_W'(NCL) * (3 * COUNT_W'(drain_time) + 4) + 2);
        assert (vcode[c] == low_now);
      end
    end
  end

endmodule
