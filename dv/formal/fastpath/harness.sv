// ============================================================================
// harness.sv : emergency latency and release step proof harness
// ============================================================================

module chb_fastpath_formal
  import chb_pkg::*;
(
  input logic                      clk,
  input logic                      rst_n,
  input logic [7:0][MARGIN_W-1:0]  code,
  input logic [1:0][MARGIN_W-1:0]  warn_threshold,
  input logic [1:0][MARGIN_W-1:0]  emerg_threshold,
  input logic [1:0]                debounce,
  input logic [THROTTLE_W-1:0]     warn_level,
  input logic [THROTTLE_W-1:0]     crit_level,
  input logic [THROTTLE_W-1:0]     ext_level,
  input logic [1:0]                hold,
  input logic [1:0]                dwell,
  input logic [1:0]                slot_len,
  input logic [1:0]                critical,
  input logic                      ext_active,
  input logic [1:0]                fault,
  input logic                      rec_ready
);

  localparam chb_cfg_t CFG = '{
    num_cores:       8,
    num_clusters:    2,
    num_sensors:     2,
    epoch_cycles:    320,
    boot_ratio:      16,
    boot_vcode:      64,
    boot_core_vcode: 64,
    dvfs_tick_shift: 0,
    dvfs_timer_w:    4
  };

  localparam int unsigned NC  = CFG.num_cores;
  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned CPC = NC / NCL;

  localparam logic [THROTTLE_W-1:0] LEVEL_MAX = '1;

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  chb_margin_cfg_t                 margin_cfg;
  chb_droop_cfg_t                  droop_cfg;
  logic [NCL-1:0]                  emergency;
  logic [NCL-1:0]                  warning;
  logic                            rec_valid;
  chb_droop_rec_t                  rec;
  logic [DROOP_LOST_W-1:0]         rec_lost;
  chb_margin_status_t              margin_status;
  logic [NC-1:0][THROTTLE_W-1:0]   throttle;
  logic [NCL-1:0]                  stretch;
  chb_droop_status_t               droop_status;
  logic [TIMESTAMP_W-1:0]          timestamp;

  always_comb begin
    margin_cfg          = '0;
    margin_cfg.debounce = 8'(debounce);
    for (int c = 0; c < NCL; c++) begin
      margin_cfg.warn_threshold[c]  = warn_threshold[c];
      margin_cfg.emerg_threshold[c] = emerg_threshold[c];
    end

    droop_cfg            = '0;
    droop_cfg.warn_level = warn_level;
    droop_cfg.crit_level = crit_level;
    droop_cfg.ext_level  = ext_level;
    droop_cfg.hold       = 16'(hold);
    droop_cfg.dwell      = 16'(dwell);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timestamp <= '0;
    end else begin
      timestamp <= timestamp + 1'b1;
    end
  end

  // Release slots as the top level makes them, with a free slot length
  logic [7:0]        slot_count;
  logic [SLOT_W-1:0] slot_index;
  logic              slot_start;
  logic              slot_end;

  assign slot_end = (slot_count + 8'd1 >= 8'(slot_len));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= '0;
      slot_index <= '0;
      slot_start <= 1'b1;
    end else begin
      slot_start <= slot_end;
      if (slot_end) begin
        slot_count <= '0;
        slot_index <= (slot_index == SLOT_W'(NCL - 1)) ? '0 : slot_index + 1'b1;
      end else begin
        slot_count <= slot_count + 1'b1;
      end
    end
  end

  chb_margin_agg #(
    .CFG(CFG)
  ) u_margin_agg (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_i      (margin_cfg),
    .code_i     (code),
    .timestamp_i(timestamp),
    .emergency_o(emergency),
    .warning_o  (warning),
    .rec_valid_o(rec_valid),
    .rec_o      (rec),
    .rec_ready_i(rec_ready),
    .rec_lost_o (rec_lost),
    .status_o   (margin_status)
  );

  chb_droop_seq #(
    .CFG(CFG)
  ) u_droop_seq (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_i       (droop_cfg),
    .slot_index_i(slot_index),
    .slot_start_i(slot_start),
    .emergency_i (emergency),
    .warning_i   (warning),
    .critical_i  (critical),
    .ext_active_i(ext_active),
    .fault_i     (fault),
    .throttle_o  (throttle),
    .stretch_o   (stretch),
    .status_o    (droop_status)
  );

  // Start in reset, later resets are free
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  chb_formal_clock u_clock (
    .clk(clk)
  );

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // The harness keeps its own comparison and input register, so the latency
  // is checked against the port codes
  logic [NCL-1:0]                emergency_code;
  logic [NCL-1:0]                emergency_seen;
  logic [NCL-1:0]                emergency_past;
  logic                          past_valid;
  logic [NC-1:0][THROTTLE_W-1:0] throttle_past;
  logic [NCL-1:0]                visit_past;
  logic                          rec_held_past;
  chb_droop_rec_t                rec_past;
  logic [7:0]                    records_owed;
  logic [7:0]                    records_ended;

  always_comb begin
    for (int c = 0; c < NCL; c++) begin
      emergency_code[c] = 1'b0;
      for (int k = 0; k < CPC; k++) begin
        if (code[c*CPC+k] <= emerg_threshold[c]) emergency_code[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emergency_seen <= '0;
      emergency_past <= '0;
      past_valid     <= 1'b0;
      throttle_past  <= '0;
      visit_past     <= '0;
      rec_held_past  <= 1'b0;
      rec_past       <= '0;
      records_owed   <= '0;
    end else begin
      emergency_seen <= emergency_code;
      emergency_past <= emergency_seen;
      past_valid     <= 1'b1;
      throttle_past  <= throttle;
      rec_held_past  <= rec_valid && !rec_ready;
      rec_past       <= rec;
      records_owed   <= records_owed + records_ended - 8'(rec_valid && rec_ready) - 8'(rec_lost);
      for (int c = 0; c < NCL; c++) begin
        visit_past[c] <= slot_start && slot_index == SLOT_W'(c);
      end
    end
  end

  // Ended events whose record has neither been accepted nor counted as lost
  always_comb begin
    records_ended = '0;
    for (int c = 0; c < NCL; c++) begin
      records_ended = records_ended + 8'(margin_status.event_end[c]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [NCL-1:0] cluster_fall;

  always_comb begin
    for (int c = 0; c < NCL; c++) begin
      cluster_fall[c] = throttle[c*CPC] < throttle_past[c*CPC];
    end
  end

  always_comb begin
    if (rst_n && past_valid) begin
      // Emergency code in the input register: full throttle and stretch on the next edge
      for (int c = 0; c < NCL; c++) begin
        if (emergency_past[c]) begin
          assert (stretch[c]);
          for (int k = 0; k < CPC; k++) begin
            assert (throttle[c*CPC+k] == LEVEL_MAX);
          end
        end
      end

      // A code falls by one step, only after its cluster's slot start
      for (int n = 0; n < NC; n++) begin
        if (throttle[n] < throttle_past[n]) begin
          assert (throttle_past[n] - throttle[n] == THROTTLE_W'(1));
          assert (visit_past[n/CPC]);
        end
      end

      // No two clusters fall on one edge
      assert ((cluster_fall & (cluster_fall - 1'b1)) == '0);

      // A record waits with a stable payload
      if (rec_held_past) begin
        assert (rec_valid);
        assert (rec == rec_past);
      end

      // Every ended event leaves once, as a record or a lost count. The owed
      // count wraps on a double count and grows past the bound on a silent loss.
      assert (records_owed <= 8'(NCL + 1));
      if (records_owed == '0) begin
        assert (!rec_valid);
      end
    end
  end

endmodule
