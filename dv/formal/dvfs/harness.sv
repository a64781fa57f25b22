// ============================================================================
// harness.sv : DVFS ordering and progress proof harness
// ============================================================================

module chb_dvfs_formal
  import chb_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  manual_enable,
  input logic [ NUM_CLUSTERS-1:0][RATIO_W-1:0] manual_ratio,
  input logic [              1:0][RATIO_W-1:0] target_ratio,
  input logic [              1:0]              hot,
  input logic [              1:0]              critical,
  input logic                                  ext_active,
  input logic [              1:0]              fault_clear,
  input logic [              1:0]              freq_lock,
  input logic [              1:0]              volt_done,
  input logic                                  commit_write,
  input logic                                  boundary,
  input logic [1:0][RATIO_W-1:0]               low_ratio,
  input logic [1:0][VCODE_W-1:0]               low_vcode,
  input logic [1:0][RATIO_W-1:0]               high_ratio,
  input logic [1:0][VCODE_W-1:0]               high_vcode,
  input logic [1:0][3:0]                       split,
  input logic [SLEW_W-1:0]                     volt_slew,
  input logic [1:0]                            volt_timeout,
  input logic [1:0]                            pll_timeout,
  input logic [1:0]                            drain_time,
  input logic [RATIO_W-1:0]                    safe_ratio,
  input logic [RATIO_W-1:0]                    hot_ratio,
  input logic [RATIO_W-1:0]                    ext_ratio,
  input logic [3:0]                            core_vdone,
  input logic [1:0][3:0][TRIM_W-1:0]           trim,
  input logic [1:0][DROPOUT_W-1:0]             dropout,
  input logic [SLEW_W-1:0]                     core_slew,
  input logic [1:0]                            core_timeout
);

  // Two clusters of two cores, a tick of two visits and a two-bit timer
  localparam chb_cfg_t CFG = '{
    num_cores:       4,
    num_clusters:    2,
    num_sensors:     2,
    epoch_cycles:    320,
    boot_ratio:      16,
    boot_vcode:      64,
    boot_core_vcode: 64,
    dvfs_tick_shift: 1,
    dvfs_timer_w:    2
  };

  localparam int unsigned NCL        = CFG.num_clusters;
  localparam int unsigned NCORE      = CFG.num_cores;
  localparam int unsigned CPC        = NCORE / NCL;
  localparam int unsigned TICK_SHIFT = CFG.dvfs_tick_shift;
  localparam int unsigned TICK_LIMIT = (2 ** CFG.dvfs_timer_w) - 1;
  localparam int unsigned TICK       = NCL * (2 ** TICK_SHIFT);
  localparam int unsigned COUNT_W    = 8;
  localparam int unsigned TOP_OP     = NUM_OP_POINTS - 1;

  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // A table bank is a table of two steps (entries below the split need the low
  // code, the rest the high code), four core trims and a dropout. A commit
  // switches between the two banks. The timeouts, the core timeout and the core
  // slew may change in any cycle, which covers a commit at every boundary, and
  // the other settings keep the value of the first cycle. Trims and dropouts
  // take any value, so the firmware rule that keeps need + trim + dropout at
  // most 255 is not assumed.
  localparam int unsigned SETTINGS_W = 4 * RATIO_W + 4 * VCODE_W + 8 + SLEW_W + 3 * RATIO_W
                                       + 8 * TRIM_W + 2 * DROPOUT_W;

  logic [SETTINGS_W-1:0] settings;
  logic [SETTINGS_W-1:0] settings_first;

  assign settings = {low_ratio, low_vcode, high_ratio, high_vcode, split, volt_slew, safe_ratio,
                     hot_ratio, ext_ratio, trim, dropout};

  always_ff @(posedge clk) begin
    settings_first <= settings;
  end

  logic                                  table_select;
  logic                                  table_select_past;
  logic                                  commit_pending;
  logic                                  commit_hold;
  logic                                  commit;
  logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] op_ratio;
  logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] op_vcode;
  chb_dvfs_cfg_t                         cfg;

  // Both tables are in order, as firmware must keep them, and the cluster
  // slew is 0 or 1
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      assume (low_ratio[t] <= high_ratio[t]);
      assume (low_vcode[t] <= high_vcode[t]);
    end
    assume (volt_slew <= 3'd1);
  end

  function automatic logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] table_ratios(input logic select);
    for (int i = 0; i < NUM_OP_POINTS; i++) begin
      table_ratios[i] = (4'(i) < split[select]) ? low_ratio[select] : high_ratio[select];
    end
  endfunction

  function automatic logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] table_codes(input logic select);
    for (int i = 0; i < NUM_OP_POINTS; i++) begin
      table_codes[i] = (4'(i) < split[select]) ? low_vcode[select] : high_vcode[select];
    end
  endfunction

  // Need of a ratio in one table, from its two steps
  function automatic logic [VCODE_W-1:0] step_need(input logic select, input logic [RATIO_W-1:0] ratio);
    if (split[select] != 4'd0 && low_ratio[select] >= ratio) begin
      step_need = low_vcode[select];
    end else begin
      step_need = high_vcode[select];
    end
  endfunction

  // Need of core n at a ratio, with its signed trim and not limited to a code
  function automatic logic signed [VCODE_W+1:0] core_need(input logic select,
                                                         input logic [RATIO_W-1:0] ratio,
                                                         input int unsigned core);
    logic [TRIM_W-1:0] offset;
    offset    = trim[select][core];
    core_need = $signed({2'b00, step_need(select, ratio)})
                + $signed({{(VCODE_W + 2 - TRIM_W){offset[TRIM_W-1]}}, offset});
  endfunction

  function automatic logic core_supported(input logic select, input logic [RATIO_W-1:0] ratio,
                                          input int unsigned core,
                                          input logic [VCODE_W-1:0] code);
    core_supported = core_need(select, ratio, core) <= $signed({2'b00, code});
  endfunction

  // Lowest rail code above a core code. The rail target is limited to 255, so
  // a core whose code plus the dropout passes 255 is covered by a rail at 255.
  function automatic logic [VCODE_W-1:0] rail_floor(input logic select,
                                                    input logic [VCODE_W-1:0] code);
    logic [VCODE_W:0] sum;
    sum        = {1'b0, code} + (VCODE_W + 1)'(dropout[select]);
    rail_floor = sum[VCODE_W] ? '1 : sum[VCODE_W-1:0];
  endfunction

  // Need of core n at a ratio plus the dropout, at or below a rail code
  function automatic logic carried(input logic select, input logic [RATIO_W-1:0] ratio,
                                   input int unsigned core, input logic [VCODE_W-1:0] rail);
    carried = core_need(select, ratio, core) + $signed((VCODE_W + 2)'(dropout[select]))
              <= $signed({2'b00, rail});
  endfunction

  function automatic logic below_rail(input logic select, input logic [VCODE_W-1:0] code,
                                      input logic [VCODE_W-1:0] rail);
    below_rail = ({1'b0, code} + (VCODE_W + 1)'(dropout[select])) <= {1'b0, rail};
  endfunction

  assign op_ratio = table_ratios(table_select);
  assign op_vcode = table_codes(table_select);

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
    cfg.dropout       = dropout[table_select];
    cfg.core_slew     = core_slew;
    cfg.core_timeout  = 16'(core_timeout);
  end

  // Commit as the register block makes it, at any boundary
  logic commit_past;

  assign commit = commit_pending && boundary && !commit_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending    <= 1'b0;
      commit_past       <= 1'b0;
      table_select      <= 1'b0;
      table_select_past <= 1'b0;
    end else begin
      commit_pending    <= commit_write || (commit_pending && !commit);
      commit_past       <= commit;
      table_select      <= table_select ^ commit;
      table_select_past <= table_select;
    end
  end

  // Trims of the cluster named in the cycle before, from the active bank
  logic                      trim_cluster;
  logic                      trim_cluster_q;
  logic [CPC-1:0][TRIM_W-1:0] trim_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_cluster_q <= 1'b0;
    end else begin
      trim_cluster_q <= trim_cluster;
    end
  end

  always_comb begin
    for (int m = 0; m < CPC; m++) begin
      trim_active[m] = trim[table_select][int'(trim_cluster_q)*CPC+m];
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic             [NCL-1:0][RATIO_W-1:0] freq_ratio;
  logic             [NCL-1:0]              freq_req;
  logic             [NCL-1:0][VCODE_W-1:0] volt_target;
  logic             [NCL-1:0][ SLEW_W-1:0] volt_slew_out;
  logic             [NCL-1:0]              volt_req;
  logic           [NCORE-1:0][VCODE_W-1:0] core_vtarget;
  logic           [NCORE-1:0]              core_vreq;
  chb_dvfs_status_t                        status;
  logic                                    code_cluster;
  logic [CPC-1:0][VCODE_W-1:0]             code_payload;

  chb_dvfs_seq #(
    .CFG(CFG)
  ) u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_i           (cfg),
    .trim_cluster_o  (trim_cluster),
    .trim_i          (trim_active),
    .target_ratio_i  (target_ratio),
    .commit_pending_i(commit_pending),
    .epoch_last_i    (boundary),
    .commit_hold_o   (commit_hold),
    .hot_i           (hot),
    .critical_i      (critical),
    .ext_active_i    (ext_active),
    .fault_clear_i   (fault_clear),
    .freq_ratio_o    (freq_ratio),
    .freq_req_o      (freq_req),
    .freq_lock_i     (freq_lock),
    .volt_target_o   (volt_target),
    .volt_slew_o     (volt_slew_out),
    .volt_req_o      (volt_req),
    .volt_done_i     (volt_done),
    .core_vtarget_o  (core_vtarget),
    .core_vreq_o     (core_vreq),
    .core_vdone_i    (core_vdone),
    .code_cluster_o  (code_cluster),
    .code_payload_o  (code_payload),
    .status_o        (status)
  );

  chb_formal_clock u_clock (
    .clk(clk)
  );

  // Start in reset, later resets are free. Acknowledges and core dones are
  // free in every cycle, as they are after the synchronizers.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (settings == settings_first);
    end
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  logic           past_valid;
  logic [NCL-1:0] freq_req_past;
  logic [NCL-1:0] volt_req_past;
  logic [NCL-1:0] freq_lock_past;
  logic [NCL-1:0] volt_done_past;
  logic [NCORE-1:0] core_vreq_past;
  logic [NCORE-1:0] core_vdone_past;
  logic [NCORE-1:0][VCODE_W-1:0] core_vtarget_past;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid        <= 1'b0;
      freq_req_past     <= '0;
      volt_req_past     <= '0;
      freq_lock_past    <= '0;
      volt_done_past    <= '0;
      core_vreq_past    <= '0;
      core_vdone_past   <= '0;
      core_vtarget_past <= {NCORE{VCODE_W'(CFG.boot_core_vcode)}};
    end else begin
      past_valid        <= 1'b1;
      freq_req_past     <= freq_req;
      volt_req_past     <= volt_req;
      freq_lock_past    <= freq_lock;
      volt_done_past    <= volt_done;
      core_vreq_past    <= core_vreq;
      core_vdone_past   <= core_vdone;
      core_vtarget_past <= core_vtarget;
    end
  end

  // Bound of a wait in cycles, one tick included
  function automatic count_t wait_cycles(input logic [16:0] bound);
    logic [16:0] ticks;
    ticks = (bound + 17'((2 ** TICK_SHIFT) - 1)) >> TICK_SHIFT;
    if (ticks > 17'(TICK_LIMIT)) begin
      ticks = 17'(TICK_LIMIT);
    end
    wait_cycles = count_t'(TICK) * (count_t'(ticks) + 1'b1);
  endfunction

  count_t pll_cycles;
  count_t drain_cycles;

  assign pll_cycles   = wait_cycles(17'(pll_timeout));
  assign drain_cycles = wait_cycles(17'(drain_time));

  // ==========================================================================
  // Schedule seen from the design
  // ==========================================================================
  localparam int unsigned TIMER_W   = CFG.dvfs_timer_w;
  localparam int unsigned STATE_AT   = 2 + TIMER_W;
  localparam int unsigned FALLING_AT = 5 + TIMER_W;
  localparam int unsigned OLD_AT     = FALLING_AT + CPC;
  localparam int unsigned CONTROL_W  = OLD_AT + CPC * VCODE_W;

  logic [$clog2(NCL)-1:0] visit;
  logic [$clog2(TICK)-1:0] slot;

  always_comb begin
    visit = '0;
    for (int c = 0; c < NCL; c++) begin
      visit |= u_dut.visiting[c] ? ($clog2(NCL))'(c) : '0;
    end
  end

  // Position in the tick period, cluster c has its tick visit at slot c. The
  // phase register holds the phase of the next cycle.
  assign slot = ($clog2(TICK))'(u_dut.phase * NCL + ((visit + 1) % NCL) - 1);

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      assert (u_dut.visiting != 0 && (u_dut.visiting & (u_dut.visiting - 1)) == 0);
      assert (u_dut.warmup_q != 2'b10);
      assert (past_valid == (u_dut.warmup_q != 2'b00));
    end
  end

  // Look-ahead registers: the pins of the visited cluster as they stood a
  // cycle before, the tick of the visit and the commit of the edge before
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      assert (u_dut.ahead_q.tick == (slot < NCL));
      assert (!u_dut.ahead_q.expired || u_dut.ahead_q.tick);
      if (past_valid) begin
        assert (u_dut.ahead_q.stale == commit_past);
      end
      for (int c = 0; c < NCL; c++) begin
        if (u_dut.visiting[c]) begin
          assert (u_dut.ahead_q.visited.ratio == status.ratio[c]);
          assert (u_dut.ahead_q.visited.vcode == status.vcode[c]);
          assert (u_dut.ahead_q.visited.fault == status.fault[c]);
          assert (u_dut.ahead_q.visited.stuck == status.stuck[c]);
          assert (u_dut.ahead_q.visited.holding == u_dut.holding[c]);
          assert (u_dut.ahead_q.visited.freq_ratio == freq_ratio[c]);
          assert (u_dut.ahead_q.visited.volt_target == volt_target[c]);
          assert (u_dut.ahead_q.visited.volt_slew == volt_slew_out[c]);
          for (int m = 0; m < CPC; m++) begin
            assert (u_dut.ahead_q.visited.cores.payload[m] == core_vtarget[c*CPC+m]);
            assert (u_dut.ahead_q.visited.cores.request[m] == core_vreq[c*CPC+m]);
            assert (u_dut.ahead_q.visited.cores.uncertain[m] == status.core_uncertain[c*CPC+m]);
            assert (u_dut.ahead_q.visited.cores.cause[m] == status.core_cause[c*CPC+m]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Core rail monitors
  // ==========================================================================
  logic [  NCL-1:0][VCODE_W-1:0] rail_low_now;
  logic [  NCL-1:0][RATIO_W-1:0] rail_ratio_now;
  logic [  NCL-1:0]              cluster_core_req;
  logic [  NCL-1:0]              cluster_core_req_past;
  logic [NCORE-1:0][VCODE_W-1:0] core_old_now;
  logic [NCORE-1:0][VCODE_W-1:0] core_low_now;
  logic [NCORE-1:0][VCODE_W-1:0] core_high_now;
  logic [NCORE-1:0][VCODE_W-1:0] core_gap;
  logic [NCORE-1:0]              core_uncertain_now;

  always_comb begin
    cluster_core_req      = '0;
    cluster_core_req_past = '0;
    for (int n = 0; n < NCORE; n++) begin
      cluster_core_req[n/CPC]      |= core_vreq[n];
      cluster_core_req_past[n/CPC] |= core_vreq_past[n];
    end
  end

  for (genvar n = 0; n < NCORE; n++) begin : g_core
    localparam int unsigned C = n / CPC;

    logic [VCODE_W-1:0] old_code;
    logic               uncertain;
    logic [VCODE_W-1:0] old_now;
    logic               uncertain_now;
    logic [VCODE_W-1:0] payload;
    logic [VCODE_W-1:0] payload_past;
    logic               rose;
    logic               fell;

    assign payload      = core_vtarget[n];
    assign payload_past = core_vtarget_past[n];
    assign rose         = core_vreq[n] && !core_vreq_past[n];
    assign fell         = !core_vreq[n] && core_vreq_past[n];

    // Old code of the core from its handshake at the pins. A retry raises the
    // same payload again and keeps the old code of its first attempt, and a
    // new step that keeps the payload has an old code at or below it.
    always_comb begin
      old_now       = old_code;
      uncertain_now = uncertain;
      if (fell && core_vdone_past[n]) begin
        old_now       = payload;
        uncertain_now = 1'b0;
      end else if (fell) begin
        uncertain_now = 1'b1;
      end else if (rose && (payload != payload_past)) begin
        old_now = (payload_past < old_code) ? payload_past : old_code;
      end
    end

    assign core_old_now[n]       = old_now;
    assign core_low_now[n]       = (payload < old_now) ? payload : old_now;
    assign core_high_now[n]      = (payload < old_now) ? old_now : payload;
    assign core_gap[n]           = !core_vreq[n] ? '0 : core_high_now[n] - core_low_now[n];
    assign core_uncertain_now[n] = uncertain_now;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        old_code  <= VCODE_W'(CFG.boot_core_vcode);
        uncertain <= 1'b0;
      end else begin
        old_code  <= old_now;
        uncertain <= uncertain_now;
      end
    end

`ifndef CHECK_DRAIN
    always_ff @(posedge clk) begin
      if (rst_n && past_valid) begin
        // One transaction of the cluster, one core step at a time
        assert (!(core_vreq[n] && (volt_req[C] || freq_req[C])));
        if (rose) begin
          assert (!cluster_core_req_past[C]);
        end

        // Four-phase handshake, the payload is checked with the invariants
        if (rose) begin
          assert (!core_vdone_past[n]);
        end

        // Core step in the bank of the cycle it was decided in. A core target
        // is limited to 255, so a payload of 255 with a dropout of 0 is the
        // step to a need beyond the code range.
        if (rose) begin
          assert (core_supported(table_select_past, rail_ratio_now[C], n, payload) || payload == '1);
          assert (below_rail(table_select_past, payload, rail_low_now[C]));
        end

        // Core step in flight, under the table hold
        if (core_vreq[n]) begin
          assert (commit_hold);
          assert (core_supported(table_select, rail_ratio_now[C], n, payload) || payload == '1);
          assert (below_rail(table_select, payload, rail_low_now[C]));
        end

      end
    end
`endif

    always_ff @(posedge clk) begin
      if (rst_n && past_valid) begin
        assert (status.core_vcode[n] == payload);
        assert (status.core_uncertain[n] == uncertain_now);
        assert (status.core_req[n] == core_vreq[n]);
        if (!core_vreq[n] && !uncertain_now) begin
          assert (old_now == payload);
        end
        if (!rose) begin
          assert (payload == payload_past);
        end
      end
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
    count_t             volt_now;
    count_t             volt_widest_q;
    count_t             volt_widest;
    count_t             freq_widest_q;
    count_t             freq_widest;
    count_t             volt_high_count;
    count_t             freq_high_count;
    logic [VCODE_W-1:0] gap;
    logic               step_rose;
    count_t             core_now;
    count_t             core_widest_q;
    count_t             core_widest;
    count_t             core_high_count;
    logic [VCODE_W-1:0] distance;
    logic               volt_rose;
    logic               volt_retry_past;
    logic [VCODE_W-1:0] volt_target_past;
    logic               freq_rose;
    logic               volt_fell;
    logic               freq_fell;
    logic               lower;
    logic               raise;
    logic               volt_flight;
    logic               freq_flight;
    logic               core_flight;
    logic [CONTROL_W-1:0] control;
    logic [2:0]           held_state;
    logic [TIMER_W-1:0]   held_elapsed;
    logic                 held_retry;
    logic                 held_uncertain;
    count_t               until_tick;
    count_t               volt_ticks;
    count_t               freq_ticks;
    count_t               core_ticks;
    logic [2:0]           state_past;
    logic                 in_drain;
    logic                 drain_start;
    count_t               wait_count;
    count_t               wait_prior;
    count_t               wait_widest_q;
    count_t               wait_widest;
    count_t               wait_ticks;

    assign volt_rose = volt_req[c] && !volt_req_past[c];
    assign freq_rose = freq_req[c] && !freq_req_past[c];
    assign volt_fell = !volt_req[c] && volt_req_past[c];
    assign freq_fell = !freq_req[c] && freq_req_past[c];
    assign lower     = volt_req[c] && (volt_target[c] <= low_now);
    assign raise     = freq_req[c] && (freq_ratio[c] > ratio_now);
    assign step_rose = cluster_core_req[c] && !cluster_core_req_past[c];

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

    assign rail_low_now[c]   = low_now;
    assign rail_ratio_now[c] = ratio_now;

    // Largest code step among the cores still requested
    always_comb begin
      gap = '0;
      for (int m = 0; m < CPC; m++) begin
        if (core_gap[c*CPC+m] > gap) begin
          gap = core_gap[c*CPC+m];
        end
      end
    end

    // Control state of cluster c on the ring, stage 0 stored inverted
    always_comb begin
      control = ((c + NCL - visit) % NCL == 0) ? ~u_dut.ring[0] : u_dut.ring[1];
    end

    assign held_state     = control[STATE_AT+:3];
    assign held_elapsed   = control[2+:TIMER_W];
    assign held_retry     = control[1];
    assign held_uncertain = control[0];
    assign volt_flight    = (held_state == 3'd1) || (held_state == 3'd3 && held_retry);
    assign freq_flight    = (held_state == 3'd2) || (held_state == 3'd4 && held_retry);
    assign core_flight    = (held_state == 3'd5) || (held_state == 3'd6 && held_retry);
    assign until_tick     = count_t'((c + TICK - slot) % TICK);

    // Largest bound in force since the request rose or the acknowledge went high
    assign volt_now          = wait_cycles(17'(volt_timeout) + (17'(distance) << volt_slew_out[c]));
    assign volt_widest       = (volt_rose || volt_now > volt_widest_q) ? volt_now : volt_widest_q;
    assign freq_widest       = (freq_rose || pll_cycles > freq_widest_q)
                               ? pll_cycles : freq_widest_q;
    assign core_now          = wait_cycles(17'(core_timeout) + (17'(gap) << core_slew));
    assign core_widest       = (step_rose || core_now > core_widest_q) ? core_now : core_widest_q;
    assign volt_ticks        = volt_widest / TICK - 1;
    assign freq_ticks        = freq_widest / TICK - 1;
    assign core_ticks        = core_widest / TICK - 1;

    // Drain wait from the state of the cluster. A drain that ends can start
    // one on another rail at the same visit, which changes the state. A
    // retry that meets a table commit on the edge before its visit restarts
    // its drain wait on the visit edge, which is a new wait.
    logic drained_now;
    logic restart_now;
    logic restart_q;

    always_comb begin
      unique case (held_state)
        3'd3:    drained_now = !volt_done[c];
        3'd6:    drained_now = core_vdone[c*CPC+:CPC] == '0;
        default: drained_now = !freq_lock[c];
      endcase
    end

    assign restart_now = u_dut.warmup_q[1] && u_dut.visiting[c] && commit_past && in_drain
                         && held_retry && drained_now;
    assign in_drain    = (held_state == 3'd3) || (held_state == 3'd4) || (held_state == 3'd6);
    assign drain_start = in_drain && ((held_state != state_past) || restart_q);
    assign wait_prior  = drain_start ? '0 : wait_count;
    assign wait_widest = (drain_start || drain_cycles > wait_widest_q) ? drain_cycles : wait_widest_q;
    assign wait_ticks  = wait_widest / TICK - 1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_past    <= 3'd0;
        restart_q     <= 1'b0;
        wait_count    <= '0;
        wait_widest_q <= '0;
      end else begin
        state_past    <= held_state;
        restart_q     <= restart_now;
        wait_count    <= in_drain ? wait_prior + 1'b1 : '0;
        wait_widest_q <= in_drain ? wait_widest : wait_widest_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rail_low         <= VCODE_W'(CFG.boot_vcode);
        volt_retry_past  <= 1'b0;
        volt_target_past <= VCODE_W'(CFG.boot_vcode);
        rail_uncertain   <= 1'b0;
        rail_ratio       <= RATIO_W'(CFG.boot_ratio);
        volt_widest_q       <= '0;
        freq_widest_q       <= '0;
        volt_high_count  <= '0;
        freq_high_count  <= '0;
        core_widest_q       <= '0;
        core_high_count     <= '0;
      end else begin
        rail_low       <= low_now;
        rail_uncertain <= uncertain_now;
        rail_ratio     <= ratio_now;
        volt_retry_past  <= (held_state == 3'd3) && held_retry;
        volt_target_past <= volt_target[c];

        volt_widest_q       <= volt_widest;
        freq_widest_q       <= freq_widest;
        volt_high_count  <= volt_req[c] ? volt_high_count + 1'b1 : '0;
        freq_high_count  <= freq_req[c] ? freq_high_count + 1'b1 : '0;
        core_widest_q       <= core_widest;
        core_high_count     <= cluster_core_req[c] ? core_high_count + 1'b1 : '0;
      end
    end

`ifdef CHECK_DRAIN
    always_ff @(posedge clk) begin
      if (rst_n && past_valid) begin
        assert (wait_count <= wait_widest_q);
      end
    end
`else
    always_ff @(posedge clk) begin
      if (rst_n && past_valid) begin
        assert (!(volt_req[c] && freq_req[c]));
        if (freq_rose) begin
          assert (!freq_lock_past[c]);
        end
        if (freq_rose && raise) begin
          assert (step_need(table_select_past, freq_ratio[c]) <= low_now);
          for (int m = 0; m < CPC; m++) begin
            assert (core_supported(table_select_past, freq_ratio[c], c * CPC + m,
                                   core_low_now[c*CPC+m]));
            assert (carried(table_select_past, freq_ratio[c], c * CPC + m, low_now));
          end
        end
        if (volt_rose) begin
          assert (volt_target[c] >= step_need(table_select_past, ratio_now));
          assert (!volt_done_past[c]);
        end

        // A retry keeps the code of its first attempt, and a rail raise is not
        // held, so a dropout commit before the retry must drop the retry
        if (volt_rose) begin
          for (int m = 0; m < CPC; m++) begin
            assert (volt_target[c] >= rail_floor(table_select_past, core_high_now[c*CPC+m]));
          end
        end
        if (volt_rose && volt_retry_past) begin
          assert (volt_target[c] == volt_target_past);
        end

        // Lower and frequency raise in flight, under the table hold
        if (lower || raise) begin
          assert (commit_hold);
        end
        if (lower || (u_dut.holding[c] && volt_flight)) begin
          assert (volt_target[c] >= step_need(table_select, ratio_now));
          for (int m = 0; m < CPC; m++) begin
            assert (volt_target[c] >= rail_floor(table_select, core_high_now[c*CPC+m]));
          end
        end
        if (raise || (u_dut.holding[c] && freq_flight)) begin
          assert (step_need(table_select, freq_ratio[c]) <= status.vcode[c]);
          for (int m = 0; m < CPC; m++) begin
            assert (core_supported(table_select, freq_ratio[c], c * CPC + m,
                                   core_low_now[c*CPC+m]));
            assert (carried(table_select, freq_ratio[c], c * CPC + m, status.vcode[c]));
          end
        end

        if (u_dut.holding[c] && core_flight) begin
          for (int m = 0; m < CPC; m++) begin
            if (core_vreq[c*CPC+m] || core_uncertain_now[c*CPC+m]) begin
              assert (core_supported(table_select, ratio_now, c * CPC + m, core_vtarget[c*CPC+m])
                      || core_vtarget[c*CPC+m] == '1);
              assert (below_rail(table_select, core_vtarget[c*CPC+m], low_now));
            end
          end
        end

        // Request bounds
        if (volt_req[c] && !volt_rose) begin
          assert (volt_high_count <= volt_widest);
        end
        assert (freq_high_count <= freq_widest);
        assert (core_high_count <= core_widest);
      end
    end
`endif

    // Helper invariants for k-induction
    always_ff @(posedge clk) begin
      if (rst_n && past_valid) begin
        assert (status.vcode[c] == low_now);
        assert (status.ratio[c] == ratio_now);
        assert (held_uncertain == uncertain_now);
        assert (held_state <= 3'd6);
        assert (volt_req[c] == (held_state == 3'd1));
        assert (freq_req[c] == (held_state == 3'd2));
        assert (cluster_core_req[c] == (held_state == 3'd5));
        assert (status.busy[c] == (held_state != 3'd0));
        assert (held_state != 3'd0 || !held_retry);
        assert (!status.stuck[c] || status.fault[c]);
        assert (u_dut.holding[c] == ((volt_flight && volt_target[c] <= status.vcode[c])
                                        || (freq_flight && freq_ratio[c] >= status.ratio[c])
                                        || core_flight));
        for (int m = 0; m < CPC; m++) begin
          assert (control[OLD_AT+m*VCODE_W+:VCODE_W] == core_old_now[c*CPC+m]);
          assert (control[FALLING_AT+m] == (core_vtarget[c*CPC+m] < core_old_now[c*CPC+m]));
          if (held_state == 3'd6 && held_retry) begin
            assert (!core_vreq[c*CPC+m]);
          end
          if (held_state == 3'd5) begin
            assert (core_vreq[c*CPC+m] || !core_uncertain_now[c*CPC+m]);
          end
        end
        if (held_state == 3'd6 && held_retry) begin
          assert (core_uncertain_now[c*CPC+:CPC] != '0);
        end
        if (u_dut.visiting[c] || !u_dut.warmup_q[1]) begin
          assert (volt_req_past[c] == volt_req[c]);
          assert (freq_req_past[c] == freq_req[c]);
          for (int m = 0; m < CPC; m++) begin
            assert (core_vreq_past[c*CPC+m] == core_vreq[c*CPC+m]);
            assert (core_vtarget_past[c*CPC+m] == core_vtarget[c*CPC+m]);
          end
        end
        if (!u_dut.warmup_q[1]) begin
          assert (held_state == 3'd0);
          assert (status.vcode[c] == VCODE_W'(CFG.boot_vcode));
          assert (status.ratio[c] == RATIO_W'(CFG.boot_ratio));
          assert (!held_uncertain && !u_dut.holding[c]);
          for (int m = 0; m < CPC; m++) begin
            assert (core_vtarget[c*CPC+m] == VCODE_W'(CFG.boot_core_vcode));
            assert (core_old_now[c*CPC+m] == VCODE_W'(CFG.boot_core_vcode));
            assert (!core_uncertain_now[c*CPC+m]);
          end
        end
        if (volt_req[c]) begin
          assert (count_t'(held_elapsed) <= volt_ticks);
          assert (volt_high_count + until_tick + 1 <= (count_t'(held_elapsed) + 1) * TICK);
        end
        if (freq_req[c]) begin
          assert (count_t'(held_elapsed) <= freq_ticks);
          assert (freq_high_count + until_tick + 1 <= (count_t'(held_elapsed) + 1) * TICK);
        end
        if (cluster_core_req[c]) begin
          assert (count_t'(held_elapsed) <= core_ticks);
          assert (core_high_count + until_tick + 1 <= (count_t'(held_elapsed) + 1) * TICK);
        end
        if (in_drain) begin
          assert (count_t'(held_elapsed) <= wait_ticks);
          assert (wait_prior + until_tick + 1 <= (count_t'(held_elapsed) + 1) * TICK);
        end
        assert (state_past == held_state || u_dut.visiting[c] == 1'b0);
      end
    end
  end

endmodule
