// ============================================================================
// chb_dvfs_seq.sv : ordered voltage and frequency transaction sequencer
// ============================================================================

module chb_dvfs_seq
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                                                               clk,
  input  logic                                                               rst_n,
  input  chb_dvfs_cfg_t                                                      cfg_i,
  output logic             [      $clog2(CFG.num_clusters)-1:0]              trim_cluster_o,
  input  logic             [CFG.num_cores/CFG.num_clusters-1:0][ TRIM_W-1:0] trim_i,
  input  logic             [              CFG.num_clusters-1:0][RATIO_W-1:0] target_ratio_i,
  input  logic                                                               commit_pending_i,
  input  logic                                                               epoch_last_i,
  output logic                                                               commit_hold_o,
  input  logic             [              CFG.num_clusters-1:0]              hot_i,
  input  logic             [              CFG.num_clusters-1:0]              critical_i,
  input  logic                                                               ext_active_i,
  input  logic             [              CFG.num_clusters-1:0]              fault_clear_i,
  output logic             [              CFG.num_clusters-1:0][RATIO_W-1:0] freq_ratio_o,
  output logic             [              CFG.num_clusters-1:0]              freq_req_o,
  input  logic             [              CFG.num_clusters-1:0]              freq_lock_i,
  output logic             [              CFG.num_clusters-1:0][VCODE_W-1:0] volt_target_o,
  output logic             [              CFG.num_clusters-1:0][ SLEW_W-1:0] volt_slew_o,
  output logic             [              CFG.num_clusters-1:0]              volt_req_o,
  input  logic             [              CFG.num_clusters-1:0]              volt_done_i,
  output logic             [                 CFG.num_cores-1:0][VCODE_W-1:0] core_vtarget_o,
  output logic             [                 CFG.num_cores-1:0]              core_vreq_o,
  input  logic             [                 CFG.num_cores-1:0]              core_vdone_i,
  output logic             [      $clog2(CFG.num_clusters)-1:0]              code_cluster_o,
  output logic             [CFG.num_cores/CFG.num_clusters-1:0][VCODE_W-1:0] code_payload_o,
  output chb_dvfs_status_t                                                   status_o
);

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned CORES = CFG.num_cores / CFG.num_clusters;
  localparam int unsigned INDEX_W = $clog2(NCL);
  localparam int unsigned TICK_SHIFT = CFG.dvfs_tick_shift;
  localparam int unsigned PHASE_W = (TICK_SHIFT > 0) ? TICK_SHIFT : 1;
  localparam int unsigned TIMER_W = CFG.dvfs_timer_w;
  // A 16-bit timeout plus a code step of 255 shifted by up to 7
  localparam int unsigned BOUND_W = 17;
  localparam int unsigned SCALED_W = TIMER_W + TICK_SHIFT;
  localparam int unsigned COMPARE_W = (SCALED_W > BOUND_W) ? SCALED_W : BOUND_W;
  localparam int unsigned TOP_OP = NUM_OP_POINTS - 1;

  localparam logic [RATIO_W-1:0] BOOT_RATIO = RATIO_W'(CFG.boot_ratio);
  localparam logic [VCODE_W-1:0] BOOT_VCODE = VCODE_W'(CFG.boot_vcode);
  localparam logic [VCODE_W-1:0] BOOT_CORE_VCODE = VCODE_W'(CFG.boot_core_vcode);

  typedef enum logic [2:0] {
    ST_IDLE       = 3'd0,
    ST_VOLT_REQ   = 3'd1,
    ST_FREQ_REQ   = 3'd2,
    ST_VOLT_DRAIN = 3'd3,
    ST_FREQ_DRAIN = 3'd4,
    ST_CORE_REQ   = 3'd5,
    ST_CORE_DRAIN = 3'd6
  } state_e;

  // Core rails of a cluster seen by ports and status
  typedef struct packed {
    logic [CORES-1:0][VCODE_W-1:0] payload;
    logic [CORES-1:0]              request;
    logic [CORES-1:0]              uncertain;
    logic [CORES-1:0]              cause;
  } cores_t;

  // Control state of a cluster, carried round the ring. The old core codes
  // ride along because nothing outside the engine reads them. O is above P
  // only during or after a lower step, and falling records it, so lo and hi
  // need no comparator.
  typedef struct packed {
    logic [CORES-1:0][VCODE_W-1:0] old;
    logic [CORES-1:0]              falling;
    state_e                        state;
    logic [TIMER_W-1:0]            elapsed;
    logic                          retry;
    logic                          uncertain;
  } control_t;

  // Everything the engine reads and writes at a visit
  typedef struct packed {
    state_e             state;
    logic [TIMER_W-1:0] elapsed;
    logic               retry;
    logic               fault;
    logic               stuck;
    logic               holding;
    logic               uncertain;
    logic [RATIO_W-1:0] ratio;
    logic [VCODE_W-1:0] vcode;
    logic [RATIO_W-1:0] freq_ratio;
    logic [VCODE_W-1:0] volt_target;
    logic [SLEW_W-1:0]  volt_slew;
  } engine_t;

  // Pins and status of a cluster, held between its visits
  typedef struct packed {
    logic               freq_req;
    logic [RATIO_W-1:0] freq_ratio;
    logic               volt_req;
    logic [VCODE_W-1:0] volt_target;
    logic [SLEW_W-1:0]  volt_slew;
    logic [RATIO_W-1:0] ratio;
    logic [VCODE_W-1:0] vcode;
    logic               busy;
    logic               fault;
    logic               stuck;
    logic               holding;
    cores_t             cores;
  } pins_t;

  // Fields of the pins that a visit keeps or rewrites
  typedef struct packed {
    logic [RATIO_W-1:0] freq_ratio;
    logic [VCODE_W-1:0] volt_target;
    logic [SLEW_W-1:0]  volt_slew;
    logic [RATIO_W-1:0] ratio;
    logic [VCODE_W-1:0] vcode;
    logic               fault;
    logic               stuck;
    logic               holding;
    cores_t             cores;
  } kept_t;

  // Look-ahead results for the visit of the next cycle. The visit needs only
  // the outcome of most compares, so booleans are kept where a value is not
  // loaded into the pins.
  typedef struct packed {
    kept_t                         visited;
    logic [RATIO_W-1:0]            target;
    logic [VCODE_W-1:0]            rail_target;
    logic [SLEW_W-1:0]             volt_slew;
    logic [CORES-1:0][VCODE_W-1:0] step;
    logic [CORES-1:0]              settled;
    logic [CORES-1:0]              falls;
    logic                          tick;
    logic                          expired;
    logic                          clear;
    logic                          stale;
    logic                          again;
    logic                          raise;
    logic                          cores;
    logic                          restore;
    logic                          freq_up;
    logic                          freq_down;
    logic                          lower;
  } ahead_t;

  localparam int unsigned CONTROL_W = $bits(control_t);

  localparam control_t CONTROL_RESET = '{
      old: {CORES{BOOT_CORE_VCODE}},
      falling: '0,
      state: ST_IDLE,
      elapsed: '0,
      retry: 1'b0,
      uncertain: 1'b0
  };

  localparam pins_t PINS_RESET = '{
      freq_req: 1'b0,
      freq_ratio: BOOT_RATIO,
      volt_req: 1'b0,
      volt_target: BOOT_VCODE,
      volt_slew: '0,
      ratio: BOOT_RATIO,
      vcode: BOOT_VCODE,
      busy: 1'b0,
      fault: 1'b0,
      stuck: 1'b0,
      holding: 1'b0,
      cores: '{payload: {CORES{BOOT_CORE_VCODE}}, request: '0, uncertain: '0, cause: '0}
  };

  localparam kept_t KEPT_RESET = '{
      freq_ratio: BOOT_RATIO,
      volt_target: BOOT_VCODE,
      volt_slew: '0,
      ratio: BOOT_RATIO,
      vcode: BOOT_VCODE,
      fault: 1'b0,
      stuck: 1'b0,
      holding: 1'b0,
      cores: '{payload: {CORES{BOOT_CORE_VCODE}}, request: '0, uncertain: '0, cause: '0}
  };

  localparam ahead_t AHEAD_RESET = '{visited: KEPT_RESET, default: '0};

  // Ring stage i holds its control state inverted when NCL - 1 - i is odd
  function automatic logic [CONTROL_W-1:0] stage_polarity(input int unsigned stage);
    stage_polarity = ((NCL - 1 - stage) % 2 == 1) ? '1 : '0;
  endfunction

  // First entry whose ratio reaches the argument, else the top entry, which
  // therefore needs no comparator of its own
  function automatic logic [VCODE_W-1:0] need_code(
      input logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] op_ratio,
      input logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] op_vcode, input logic [RATIO_W-1:0] ratio);
    logic seen;
    logic first;
    seen      = 1'b0;
    need_code = '0;
    for (int i = 0; i < TOP_OP; i++) begin
      first = !seen && (op_ratio[i] >= ratio);
      seen  = seen || first;
      need_code |= first ? op_vcode[i] : '0;
    end
    need_code |= seen ? '0 : op_vcode[TOP_OP];
  endfunction

  function automatic logic [RATIO_W-1:0] min_ratio(input logic [RATIO_W-1:0] a,
                                                   input logic [RATIO_W-1:0] b);
    min_ratio = (a < b) ? a : b;
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(input logic [NCL-1:0] one_hot);
    index_of = '0;
    for (int c = 0; c < NCL; c++) begin
      index_of |= one_hot[c] ? INDEX_W'(c) : '0;
    end
  endfunction

  // ==========================================================================
  // Visit schedule and timebase
  // ==========================================================================
  // Acknowledges come through two synchronizer flops that leave reset low, so
  // the visits of the first two cycles change nothing. The phase register
  // holds the tick phase of the next cycle, for the look-ahead.
  logic [        1:0] warmup_q;
  logic               engine_on;
  logic               ahead_on;
  logic [    NCL-1:0] visiting;
  logic [    NCL-1:0] coming;
  logic [    NCL-1:0] trimmed;
  logic [PHASE_W-1:0] phase;
  logic               tick_ahead;

  assign engine_on  = warmup_q[1];
  assign ahead_on   = warmup_q[0];
  assign tick_ahead = (TICK_SHIFT == 0) || (phase == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warmup_q <= '0;
      visiting <= NCL'(1);
      phase    <= '0;
    end else begin
      warmup_q <= {warmup_q[0], 1'b1};
      visiting <= {visiting[NCL-2:0], visiting[NCL-1]};
      if (coming[NCL-1]) begin
        phase <= phase + 1'b1;
      end
    end
  end

  // Visits of the next cycle and of the one after
  always_comb begin
    for (int c = 0; c < NCL; c++) begin
      coming[(c+1)%NCL]  = visiting[c];
      trimmed[(c+2)%NCL] = visiting[c];
    end
  end

  assign trim_cluster_o = index_of(trimmed);
  assign code_cluster_o = index_of(visiting);

  // ==========================================================================
  // Cluster state
  // ==========================================================================
  // Control state rotates one place per cycle, so the visited cluster is always
  // at the head, and the one visited next is one stage behind it.
  logic     [CONTROL_W-1:0] ring           [NCL];
  control_t                 head;
  control_t                 coming_control;
  control_t                 tail;
  pins_t                    pins           [NCL];
  pins_t                    pins_next;
  logic     [      NCL-1:0] clear_pending;
  logic     [      NCL-1:0] holding;

  assign head           = control_t'(ring[0] ^ stage_polarity(0));
  assign coming_control = control_t'(ring[1] ^ stage_polarity(1));

  // Each stage stores the complement of the one behind it, so the inverted
  // flop output feeds the next stage directly
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NCL; i++) begin
        ring[i] <= CONTROL_RESET ^ stage_polarity(i);
      end
    end else begin
      for (int i = 0; i < NCL - 1; i++) begin
        ring[i] <= ~ring[i+1];
      end
      ring[NCL-1] <= tail;
    end
  end

  // Gates stay open during reset, so the banks behind them are reset even when
  // reset is already low at power-up and no reset edge ever reaches them.
  for (genvar c = 0; c < NCL; c++) begin : g_cluster
    logic  pins_clk;
    pins_t pins_inverted;


    chb_clock_gate u_pins_gate (
      .clk      (clk),
      .en_i     (visiting[c] || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (pins_clk)
    );

    // Stored inverted because the outputs drive ports and the reset flops
    // only have an inverted output; the inversion at the input is shared
    always_ff @(posedge pins_clk or negedge rst_n) begin
      if (!rst_n) begin
        pins_inverted <= ~PINS_RESET;
      end else begin
        pins_inverted <= ~pins_next;
      end
    end

    assign pins[c]    = ~pins_inverted;
    assign holding[c] = pins[c].holding;

    // Clears are one-cycle pulses and visits come every NCL cycles. The
    // look-ahead takes a pending clear one cycle before the visit.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_pending[c] <= 1'b0;
      end else begin
        clear_pending[c] <= (clear_pending[c] || fault_clear_i[c]) && !(coming[c] && ahead_on);
      end
    end
  end

  assign commit_hold_o = |holding;

  // ==========================================================================
  // Look-ahead stage
  // ==========================================================================
  // The state of a cluster changes only on the edges of its own visits, so
  // the cycle before a visit already holds it. Everything that depends on the
  // settings and the table is formed here and registered for the visit.
  pins_t               coming_pins;
  logic  [RATIO_W-1:0] manual_coming;
  logic  [RATIO_W-1:0] target_coming;

  // One-hot selects map to AND-OR trees, far smaller than a binary index here
  always_comb begin
    coming_pins   = '0;
    manual_coming = '0;
    target_coming = '0;
    for (int c = 0; c < NCL; c++) begin
      coming_pins |= coming[c] ? pins[c] : '0;
      manual_coming |= coming[c] ? cfg_i.manual_ratio[c] : '0;
      target_coming |= coming[c] ? target_ratio_i[c] : '0;
    end
  end

  logic               clear_coming;
  logic               fault_coming;
  logic [RATIO_W-1:0] source;
  logic [RATIO_W-1:0] target;

  assign clear_coming = |((clear_pending | fault_clear_i) & coming);
  assign fault_coming = coming_pins.fault && !clear_coming;

  // Effective target, as a tree of minimums. A cap that does not apply takes
  // the top table ratio, which bounds the target anyway.
  logic [RATIO_W-1:0] safe_cap;
  logic [RATIO_W-1:0] ext_cap;
  logic [RATIO_W-1:0] hot_cap;
  logic [RATIO_W-1:0] cap;

  always_comb begin
    source   = cfg_i.manual_enable ? manual_coming : target_coming;
    safe_cap = cfg_i.op_ratio[TOP_OP];
    ext_cap  = cfg_i.op_ratio[TOP_OP];
    hot_cap  = cfg_i.op_ratio[TOP_OP];
    if (fault_coming || |(critical_i & coming)) begin
      safe_cap = cfg_i.safe_ratio;
    end
    if (ext_active_i) begin
      ext_cap = cfg_i.ext_ratio;
    end
    if (|(hot_i & coming)) begin
      hot_cap = cfg_i.hot_ratio;
    end
    cap    = min_ratio(min_ratio(safe_cap, cfg_i.op_ratio[TOP_OP]), min_ratio(ext_cap, hot_cap));
    target = min_ratio(source, cap);
  end

  // Table lookup, one per visit
  logic               volt_retry;
  logic               freq_retry;
  logic [RATIO_W-1:0] lookup_ratio;
  logic [VCODE_W-1:0] need;

  assign volt_retry = (coming_control.state == ST_VOLT_DRAIN) && coming_control.retry;
  assign freq_retry = (coming_control.state == ST_FREQ_DRAIN) && coming_control.retry;

  // With the table in ascending order need(max(R, T)) is the larger of the two needs
  always_comb begin
    if (volt_retry) begin
      lookup_ratio = coming_pins.ratio;
    end else if (freq_retry) begin
      lookup_ratio = coming_pins.freq_ratio;
    end else if (fault_coming) begin
      lookup_ratio = target;
    end else begin
      lookup_ratio = (target > coming_pins.ratio) ? target : coming_pins.ratio;
    end
  end

  assign need = need_code(cfg_i.op_ratio, cfg_i.op_vcode, lookup_ratio);

  // Core rails of the cluster visited next
  logic [VCODE_W-1:0]              rail_target;
  logic                            rail_above;
  logic                            rail_below;
  logic [  CORES-1:0]              settled;
  logic                            cores_fit;
  logic                            cores_supported;
  logic                            cores_raising;
  logic                            rail_covers;
  logic [VCODE_W-1:0]              spread;
  logic [  CORES-1:0][VCODE_W-1:0] step_payload;
  logic [  CORES-1:0]              falls;

  chb_dvfs_core_rails #(
    .CFG(CFG)
  ) u_core_rails (
    .trim_i       (trim_i),
    .dropout_i    (cfg_i.dropout),
    .need_i       (need),
    .vcode_i      (coming_pins.vcode),
    .payload_i    (coming_pins.cores.payload),
    .old_i        (coming_control.old),
    .uncertain_i  (coming_pins.cores.uncertain),
    .falling_i    (coming_control.falling),
    .rail_retry_i (volt_retry),
    .rail_code_i  (coming_pins.volt_target),
    .rail_target_o(rail_target),
    .rail_above_o (rail_above),
    .rail_below_o (rail_below),
    .settled_o    (settled),
    .fits_o       (cores_fit),
    .supported_o  (cores_supported),
    .raising_o    (cores_raising),
    .rail_covers_o(rail_covers),
    .spread_o     (spread),
    .step_o       (step_payload),
    .falls_o      (falls)
  );

  // Wait bounds in visits, elapsed time in ticks. The volt and core steps share
  // one shifter and adder.
  logic [    VCODE_W:0] difference;
  logic [  VCODE_W-1:0] distance;
  logic [   SLEW_W-1:0] shift;
  logic [         15:0] base;
  logic [  BOUND_W-1:0] bound;
  logic [COMPARE_W-1:0] scaled;
  logic                 expired;

  always_comb begin
    difference = {1'b0, coming_pins.volt_target} - {1'b0, coming_pins.vcode};
    if (coming_control.uncertain) begin
      distance = '1;
    end else if (difference[VCODE_W]) begin
      distance = ~difference[VCODE_W-1:0] + 1'b1;
    end else begin
      distance = difference[VCODE_W-1:0];
    end

    unique case (coming_control.state)
      ST_VOLT_REQ: begin
        base  = cfg_i.volt_timeout;
        shift = coming_pins.volt_slew;
      end
      ST_CORE_REQ: begin
        base     = cfg_i.core_timeout;
        distance = spread;
        shift    = cfg_i.core_slew;
      end
      ST_FREQ_REQ: begin
        base     = cfg_i.pll_timeout;
        distance = '0;
        shift    = '0;
      end
      default: begin
        base     = cfg_i.drain_time;
        distance = '0;
        shift    = '0;
      end
    endcase
    bound = BOUND_W'(base) + (BOUND_W'(distance) << shift);
  end

  // A full timer also expires, which only a reduced proof configuration reaches
  assign scaled  = COMPARE_W'(coming_control.elapsed) << TICK_SHIFT;
  assign expired = tick_ahead && ((scaled >= COMPARE_W'(bound)) || (coming_control.elapsed == '1));

  // Decision rules, less the inputs of the visit cycle itself. A frequency
  // lower only adds margin, so it needs no check of the rails. A faulted
  // cluster then reaches the safe ratio under any committed table.
  //
  // A table-bank commit on the edge that ends this cycle leaves the visit
  // with the lookups of the old bank, so that visit takes no rule and raises
  // no retry.
  logic   freq_up;
  logic   freq_down;
  logic   again;
  logic   stale;
  logic   rail_rules;
  logic   rail_lower;
  ahead_t ahead_d;
  ahead_t ahead_q;

  assign freq_up   = target > coming_pins.ratio;
  assign freq_down = target < coming_pins.ratio;

  // A retry is raised again only while it still holds in the active bank
  always_comb begin
    unique case (coming_control.state)
      ST_VOLT_DRAIN: again = !fault_coming && (coming_pins.volt_target >= need) && rail_covers;
      ST_FREQ_DRAIN:
      again = (coming_pins.freq_ratio < coming_pins.ratio)
              || ((need <= coming_pins.vcode) && cores_supported);
      default: again = 1'b1;
    endcase
  end

  assign stale = epoch_last_i && commit_pending_i && !commit_hold_o;
  assign rail_rules = !stale && !fault_coming;
  assign rail_lower = rail_rules && !freq_up && !freq_down && (settled == '1)
                      && (rail_above || coming_control.uncertain);

  always_comb begin
    ahead_d.visited = '{
        freq_ratio: coming_pins.freq_ratio,
        volt_target: coming_pins.volt_target,
        volt_slew: coming_pins.volt_slew,
        ratio: coming_pins.ratio,
        vcode: coming_pins.vcode,
        fault: coming_pins.fault,
        stuck: coming_pins.stuck,
        holding: coming_pins.holding,
        cores: coming_pins.cores
    };
    ahead_d.target = target;
    ahead_d.rail_target = rail_target;
    ahead_d.volt_slew = cfg_i.volt_slew;
    ahead_d.step = step_payload;
    ahead_d.settled = settled;
    ahead_d.falls = falls;
  end

  always_comb begin
    ahead_d.tick      = tick_ahead;
    ahead_d.expired   = expired;
    ahead_d.clear     = clear_coming;
    ahead_d.stale     = stale;
    ahead_d.again     = again;
    ahead_d.raise     = rail_rules && rail_below;
    ahead_d.cores     = rail_rules && !freq_down && (settled != '1) && cores_fit;
    ahead_d.restore   = (target == coming_pins.ratio) && cores_raising;
    ahead_d.freq_up   = !stale && freq_up && (need <= coming_pins.vcode) && cores_supported;
    ahead_d.freq_down = freq_down;
    ahead_d.lower     = rail_lower;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= AHEAD_RESET;
    end else begin
      ahead_q <= ahead_d;
    end
  end

  // ==========================================================================
  // Engine
  // ==========================================================================
  kept_t                 visited;
  engine_t               current;
  engine_t               next;
  logic    [  CORES-1:0] done_visited;
  logic                  ack_volt;
  logic                  ack_freq;
  logic                  ack_core;
  logic                  clear;
  logic                  fault_now;
  logic    [TIMER_W-1:0] counted;

  assign visited = ahead_q.visited;

  always_comb begin
    done_visited = '0;
    for (int c = 0; c < NCL; c++) begin
      done_visited |= visiting[c] ? core_vdone_i[c*CORES+:CORES] : '0;
    end
  end

  always_comb begin
    current.state       = head.state;
    current.elapsed     = head.elapsed;
    current.retry       = head.retry;
    current.uncertain   = head.uncertain;
    current.fault       = visited.fault;
    current.stuck       = visited.stuck;
    current.holding     = visited.holding;
    current.ratio       = visited.ratio;
    current.vcode       = visited.vcode;
    current.freq_ratio  = visited.freq_ratio;
    current.volt_target = visited.volt_target;
    current.volt_slew   = visited.volt_slew;
  end

  assign ack_volt  = |(volt_done_i & visiting);
  assign ack_freq  = |(freq_lock_i & visiting);
  assign ack_core  = |done_visited;
  assign clear     = ahead_q.clear;
  assign fault_now = current.fault && !clear;
  assign counted   = current.elapsed + TIMER_W'(ahead_q.tick);

  // Decision rules, taken in this order by a ready cluster. A core step that
  // restores a need at the running ratio may start under a pending commit,
  // but never in the last cycle of an epoch. The hold it sets is registered
  // and would come too late for a commit on that edge.
  logic rule_raise;
  logic rule_cores;
  logic rule_freq;
  logic rule_lower;

  assign rule_raise = ahead_q.raise;
  assign rule_cores = ahead_q.cores && (!commit_pending_i || (ahead_q.restore && !epoch_last_i));
  assign rule_freq = (ahead_q.freq_down && !ahead_q.stale) || (ahead_q.freq_up && !commit_pending_i);
  assign rule_lower = ahead_q.lower && !commit_pending_i;

  // A done stuck high would hold a stuck cluster above the safe ratio, so the
  // cluster may still lower its PLL while its regulator or core dones are high
  logic lower_past_done;

  assign lower_past_done = current.stuck && !clear && !ack_freq && ahead_q.freq_down;

  // Next state of the visited cluster
  logic             timeout_event;
  logic             stuck_event;
  logic             ready;
  logic             drained;
  logic             core_step;
  logic             core_serve;
  logic             core_expire;
  logic             core_again;
  logic [CORES-1:0] remaining;

  assign remaining = visited.cores.request & ~done_visited;

  always_comb begin
    next          = current;
    next.fault    = fault_now;
    next.stuck    = current.stuck && !clear;
    timeout_event = 1'b0;
    stuck_event   = 1'b0;
    ready         = 1'b0;
    core_step     = 1'b0;
    core_serve    = 1'b0;
    core_expire   = 1'b0;
    core_again    = 1'b0;

    unique case (current.state)
      ST_VOLT_DRAIN: drained = !ack_volt;
      ST_CORE_DRAIN: drained = !ack_core;
      default:       drained = !ack_freq;
    endcase

    unique case (current.state)
      ST_IDLE: begin
        ready = 1'b1;
      end

      ST_VOLT_REQ: begin
        if (ack_volt) begin
          next.vcode     = current.volt_target;
          next.uncertain = 1'b0;
          next.retry     = 1'b0;
          next.state     = ST_VOLT_DRAIN;
          next.elapsed   = '0;
        end else if (ahead_q.expired) begin
          timeout_event = 1'b1;
          next.vcode = (current.volt_target < current.vcode) ? current.volt_target : current.vcode;
          next.uncertain = 1'b1;
          next.retry = !current.retry;
          next.fault = fault_now || current.retry;
          next.state = ST_VOLT_DRAIN;
          next.elapsed = '0;
        end else begin
          next.elapsed = counted;
        end
      end

      ST_FREQ_REQ: begin
        if (ack_freq) begin
          next.ratio   = current.freq_ratio;
          next.retry   = 1'b0;
          next.state   = ST_FREQ_DRAIN;
          next.elapsed = '0;
        end else if (ahead_q.expired) begin
          timeout_event = 1'b1;
          next.ratio    = (current.freq_ratio > current.ratio) ? current.freq_ratio : current.ratio;
          next.retry    = !current.retry;
          next.fault    = fault_now || current.retry;
          next.state    = ST_FREQ_DRAIN;
          next.elapsed  = '0;
        end else begin
          next.elapsed = counted;
        end
      end

      // Each core completes on its own done, and the step ends with the last
      ST_CORE_REQ: begin
        core_serve = 1'b1;
        if (remaining == '0) begin
          next.retry   = 1'b0;
          next.state   = ST_CORE_DRAIN;
          next.elapsed = '0;
        end else if (ahead_q.expired) begin
          timeout_event = 1'b1;
          core_expire   = 1'b1;
          next.retry    = !current.retry;
          next.fault    = fault_now || current.retry;
          next.state    = ST_CORE_DRAIN;
          next.elapsed  = '0;
        end else begin
          next.elapsed = counted;
        end
      end

      // A retry after a table commit waits for the next visit in a new drain wait
      ST_VOLT_DRAIN, ST_FREQ_DRAIN, ST_CORE_DRAIN: begin
        if (drained) begin
          next.retry = 1'b0;
          next.state = ST_IDLE;
          if (!current.retry) begin
            ready = 1'b1;
          end else if (ahead_q.stale) begin
            next.retry   = 1'b1;
            next.state   = current.state;
            next.elapsed = '0;
          end else if (ahead_q.again) begin
            next.retry   = 1'b1;
            next.elapsed = '0;
            unique case (current.state)
              ST_VOLT_DRAIN: next.state = ST_VOLT_REQ;
              ST_FREQ_DRAIN: next.state = ST_FREQ_REQ;
              default: begin
                core_again = 1'b1;
                next.state = ST_CORE_REQ;
              end
            endcase
          end
        end else if (ahead_q.expired) begin
          stuck_event = 1'b1;
          next.fault  = 1'b1;
          next.stuck  = 1'b1;
          next.retry  = 1'b0;
          next.state  = ST_IDLE;
        end else begin
          next.elapsed = counted;
        end
      end

      default: begin
        next.state = ST_IDLE;
        next.retry = 1'b0;
      end
    endcase

    // Decision of a ready cluster, after the drain of any acknowledge still high
    if (ready) begin
      if (ack_volt && !lower_past_done) begin
        next.state   = ST_VOLT_DRAIN;
        next.elapsed = '0;
      end else if (ack_core && !lower_past_done) begin
        next.state   = ST_CORE_DRAIN;
        next.elapsed = '0;
      end else if (ack_freq) begin
        next.state   = ST_FREQ_DRAIN;
        next.elapsed = '0;
      end else if (rule_raise) begin
        next.volt_target = ahead_q.rail_target;
        next.volt_slew   = ahead_q.volt_slew;
        next.holding     = 1'b0;
        next.state       = ST_VOLT_REQ;
        next.elapsed     = '0;
      end else if (rule_cores) begin
        core_step    = 1'b1;
        next.holding = 1'b1;
        next.state   = ST_CORE_REQ;
        next.elapsed = '0;
      end else if (rule_freq) begin
        next.freq_ratio = ahead_q.target;
        next.holding    = !ahead_q.freq_down;
        next.state      = ST_FREQ_REQ;
        next.elapsed    = '0;
      end else if (rule_lower) begin
        next.volt_target = ahead_q.rail_target;
        next.volt_slew   = ahead_q.volt_slew;
        next.holding     = 1'b1;
        next.state       = ST_VOLT_REQ;
        next.elapsed     = '0;
      end
    end

    // The table hold lasts through the retry, which belongs to the same request
    next.holding = next.holding && ((next.state == ST_VOLT_REQ) || (next.state == ST_FREQ_REQ)
                                    || (next.state == ST_CORE_REQ) || next.retry);

    if (!engine_on) begin
      next          = current;
      timeout_event = 1'b0;
      stuck_event   = 1'b0;
      core_step     = 1'b0;
      core_serve    = 1'b0;
      core_expire   = 1'b0;
      core_again    = 1'b0;
    end
  end

  // Core rails after the visit. O moves only to P. A step leaves O at lo,
  // which differs from O only for a core still falling from an earlier lower.
  logic [CORES-1:0]              stepping;
  logic [CORES-1:0]              served;
  logic [CORES-1:0]              expiring;
  logic [CORES-1:0][VCODE_W-1:0] payload_next;
  logic [CORES-1:0][VCODE_W-1:0] old_next;
  logic [CORES-1:0]              request_next;
  logic [CORES-1:0]              uncertain_next;
  logic [CORES-1:0]              falling_next;
  logic [CORES-1:0]              cause_next;

  assign stepping = {CORES{core_step}} & ~ahead_q.settled;
  assign served   = {CORES{core_serve}} & visited.cores.request & done_visited;
  assign expiring = {CORES{core_serve && core_expire}} & remaining;

  always_comb begin
    for (int n = 0; n < CORES; n++) begin
      payload_next[n] = stepping[n] ? ahead_q.step[n] : visited.cores.payload[n];
      old_next[n]     = ((stepping[n] && head.falling[n]) || served[n]) ? visited.cores.payload[n]
                                                                         : head.old[n];
    end
  end

  assign request_next   = core_again ? visited.cores.uncertain
                                     : (visited.cores.request | stepping) & ~served & ~expiring;
  assign uncertain_next = (visited.cores.uncertain & ~served) | expiring;
  assign falling_next = (stepping & ahead_q.falls) | (~stepping & head.falling & ~served);

  // Cause bits clear with the fault and name the cores of the latest timeout or stuck done
  always_comb begin
    if (timeout_event) begin
      cause_next = core_expire ? remaining : '0;
    end else if (stuck_event) begin
      cause_next = (current.state == ST_CORE_DRAIN) ? done_visited : '0;
    end else if (clear && engine_on) begin
      cause_next = '0;
    end else begin
      cause_next = visited.cores.cause;
    end
  end

  // Pins and status of the visited cluster
  always_comb begin
    pins_next.freq_req = (next.state == ST_FREQ_REQ);
    pins_next.freq_ratio = next.freq_ratio;
    pins_next.volt_req = (next.state == ST_VOLT_REQ);
    pins_next.volt_target = next.volt_target;
    pins_next.volt_slew = next.volt_slew;
    pins_next.ratio = next.ratio;
    pins_next.vcode = next.vcode;
    pins_next.busy = (next.state != ST_IDLE);
    pins_next.fault = next.fault;
    pins_next.stuck = next.stuck;
    pins_next.holding = next.holding;
    pins_next.cores = '{
        payload: payload_next,
        request: request_next,
        uncertain: uncertain_next,
        cause: cause_next
    };
  end

  assign code_payload_o = payload_next;

  // Control state back onto the ring
  always_comb begin
    tail.old       = old_next;
    tail.falling   = falling_next;
    tail.state     = next.state;
    tail.elapsed   = next.elapsed;
    tail.retry     = next.retry;
    tail.uncertain = next.uncertain;
  end

  // ==========================================================================
  // Event pulses
  // ==========================================================================
  logic timeout_q;
  logic fault_rise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q    <= 1'b0;
      fault_rise_q <= 1'b0;
    end else begin
      timeout_q    <= timeout_event;
      fault_rise_q <= engine_on && next.fault && !current.fault;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    status_o               = '0;
    status_o.timeout_pulse = timeout_q;
    status_o.fault_rise    = fault_rise_q;
    for (int c = 0; c < NCL; c++) begin
      freq_ratio_o[c]   = pins[c].freq_ratio;
      freq_req_o[c]     = pins[c].freq_req;
      volt_target_o[c]  = pins[c].volt_target;
      volt_slew_o[c]    = pins[c].volt_slew;
      volt_req_o[c]     = pins[c].volt_req;
      status_o.ratio[c] = pins[c].ratio;
      status_o.vcode[c] = pins[c].vcode;
      status_o.busy[c]  = pins[c].busy;
      status_o.fault[c] = pins[c].fault;
      status_o.stuck[c] = pins[c].stuck;
      for (int n = 0; n < CORES; n++) begin
        core_vtarget_o[c*CORES+n]          = pins[c].cores.payload[n];
        core_vreq_o[c*CORES+n]             = pins[c].cores.request[n];
        status_o.core_vcode[c*CORES+n]     = pins[c].cores.payload[n];
        status_o.core_req[c*CORES+n]       = pins[c].cores.request[n];
        status_o.core_uncertain[c*CORES+n] = pins[c].cores.uncertain[n];
        status_o.core_cause[c*CORES+n]     = pins[c].cores.cause[n];
      end
    end
  end
  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (NCL >= 2 && NCL <= NUM_CLUSTERS)
    else $error("chb_dvfs_seq: two to eight clusters");
    assert (NCL < NUM_CLUSTERS || ((2 ** TIMER_W) - 1) * (2 ** TICK_SHIFT) >= (2 ** 16) - 1 + (255 << 7))
    else $error("chb_dvfs_seq: the product timer must hold the largest bound");
  end

  // Written apart from need_code so the checks do not share its structure
  function automatic logic [VCODE_W-1:0] table_need(
      input logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] op_ratio,
      input logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] op_vcode, input logic [RATIO_W-1:0] ratio);
    table_need = op_vcode[TOP_OP];
    for (int i = TOP_OP; i >= 0; i--) begin
      if (op_ratio[i] >= ratio) begin
        table_need = op_vcode[i];
      end
    end
  endfunction

  // Requests are decided on the table of the cycle before the visit, two
  // cycles before they rise. Trims are kept per cluster as the engine reads them.
  logic [NUM_OP_POINTS-1:0][RATIO_W-1:0]             op_ratio_past;
  logic [NUM_OP_POINTS-1:0][VCODE_W-1:0]             op_vcode_past;
  logic [    DROPOUT_W-1:0]                          dropout_past;
  logic [NUM_OP_POINTS-1:0][RATIO_W-1:0]             op_ratio_decided;
  logic [NUM_OP_POINTS-1:0][VCODE_W-1:0]             op_vcode_decided;
  logic [    DROPOUT_W-1:0]                          dropout_decided;
  logic [          NCL-1:0][RATIO_W-1:0]             source_past;
  logic [      RATIO_W-1:0]                          safe_past;
  logic [      RATIO_W-1:0]                          ext_ratio_past;
  logic [      RATIO_W-1:0]                          hot_ratio_past;
  logic [          NCL-1:0]                          hot_past;
  logic [          NCL-1:0]                          critical_past;
  logic                                              ext_past;
  logic [          NCL-1:0]                          clear_pulse_past;
  logic [          NCL-1:0][  CORES-1:0][TRIM_W-1:0] trim_seen;
  logic [          NCL-1:0]                          trims_changed;

  always_ff @(posedge clk) begin
    op_ratio_past    <= cfg_i.op_ratio;
    op_vcode_past    <= cfg_i.op_vcode;
    dropout_past     <= cfg_i.dropout;
    op_ratio_decided <= op_ratio_past;
    op_vcode_decided <= op_vcode_past;
    dropout_decided  <= dropout_past;
    for (int c = 0; c < NCL; c++) begin
      source_past[c] <= cfg_i.manual_enable ? cfg_i.manual_ratio[c] : target_ratio_i[c];
    end
    safe_past        <= cfg_i.safe_ratio;
    ext_ratio_past   <= cfg_i.ext_ratio;
    hot_ratio_past   <= cfg_i.hot_ratio;
    hot_past         <= hot_i;
    critical_past    <= critical_i;
    ext_past         <= ext_active_i;
    clear_pulse_past <= fault_clear_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_seen <= '0;
    end else begin
      for (int c = 0; c < NCL; c++) begin
        if (coming[c]) begin
          trim_seen[c] <= trim_i;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NCL; c++) begin
      trims_changed[c] = coming[c] && (trim_i != trim_seen[c]);
    end
  end

  // Effective target of a cluster, written apart from the look-ahead stage
  function automatic logic [RATIO_W-1:0] effective_target(input logic [RATIO_W-1:0] source_ratio,
                                                          input logic fault, input logic hot,
                                                          input logic critical, input logic ext);
    effective_target = source_ratio;
    if (op_ratio_past[TOP_OP] < effective_target) begin
      effective_target = op_ratio_past[TOP_OP];
    end
    if ((fault || critical) && safe_past < effective_target) begin
      effective_target = safe_past;
    end
    if (ext && ext_ratio_past < effective_target) begin
      effective_target = ext_ratio_past;
    end
    if (hot && hot_ratio_past < effective_target) begin
      effective_target = hot_ratio_past;
    end
  endfunction

  // Code a core needs at a table code, not limited to the code range
  function automatic int core_need(input logic [VCODE_W-1:0] code, input logic [TRIM_W-1:0] trim);
    core_need = int'(code) + int'(signed'(trim));
  endfunction

  function automatic logic table_ordered(input logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] op_ratio,
                                         input logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] op_vcode);
    table_ordered = 1'b1;
    for (int i = 0; i < TOP_OP; i++) begin
      table_ordered &= (op_ratio[i] <= op_ratio[i+1]) && (op_vcode[i] <= op_vcode[i+1]);
    end
  endfunction

  function automatic control_t held_control(input logic [INDEX_W-1:0] stage);
    held_control = control_t'(ring[stage] ^ stage_polarity(int'(stage)));
  endfunction

  logic [INDEX_W-1:0] visit;

  assign visit = code_cluster_o;

  // Helper invariants, also stated in the proof harness for k-induction
  // Wait bound in visits of a cluster that is not at the engine
  function automatic logic [BOUND_W-1:0] held_bound(
      input state_e state, input logic uncertain, input logic [VCODE_W-1:0] request_code,
      input logic [VCODE_W-1:0] vcode, input logic [SLEW_W-1:0] request_slew,
      input logic [CORES-1:0][VCODE_W-1:0] payload, input logic [CORES-1:0][VCODE_W-1:0] old,
      input logic [CORES-1:0] request);
    logic [VCODE_W-1:0] step;
    logic [VCODE_W-1:0] widest_gap;
    widest_gap = '0;
    for (int n = 0; n < CORES; n++) begin
      logic [VCODE_W-1:0] gap;
      gap = (payload[n] > old[n]) ? payload[n] - old[n] : old[n] - payload[n];
      if (request[n] && gap > widest_gap) begin
        widest_gap = gap;
      end
    end
    if (uncertain) begin
      step = '1;
    end else if (request_code >= vcode) begin
      step = request_code - vcode;
    end else begin
      step = vcode - request_code;
    end
    unique case (state)
      ST_VOLT_REQ: held_bound = BOUND_W'(cfg_i.volt_timeout) + (BOUND_W'(step) << request_slew);
      ST_FREQ_REQ: held_bound = BOUND_W'(cfg_i.pll_timeout);
      ST_CORE_REQ:
      held_bound = BOUND_W'(cfg_i.core_timeout) + (BOUND_W'(widest_gap) << cfg_i.core_slew);
      default: held_bound = BOUND_W'(cfg_i.drain_time);
    endcase
  endfunction

  // The table invariants of a request in flight assume the register block
  // commits no table under the hold. A unit bench that writes the table freely
  // turns them off for that request only. Trims are compared as they are read.
  logic table_changed;

  assign table_changed = (cfg_i.op_ratio != op_ratio_past) || (cfg_i.op_vcode != op_vcode_past)
                         || (cfg_i.dropout != dropout_past);

  // A drain wait that restarts after a table commit
  logic restart;

  assign restart = engine_on && ahead_q.stale && drained && current.retry
                   && (current.state inside {ST_VOLT_DRAIN, ST_FREQ_DRAIN, ST_CORE_DRAIN});

  a_visit_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(visiting));

  a_warmup_legal :
  assert property (@(posedge clk) disable iff (!rst_n) warmup_q != 2'b10);

  // Bound in ticks of a wait, as the engine evaluates it at a tick visit
  function automatic logic [BOUND_W-1:0] ticks_of(input logic [BOUND_W-1:0] visits);
    logic [BOUND_W:0] rounded;
    rounded = ({1'b0, visits} + (BOUND_W + 1)'((2 ** TICK_SHIFT) - 1)) >> TICK_SHIFT;
    ticks_of = (rounded > (BOUND_W + 1)'((2 ** TIMER_W) - 1)) ? BOUND_W'((2 ** TIMER_W) - 1)
                                                              : BOUND_W'(rounded);
  endfunction

  // The trims are read for the cluster visited two cycles after it is named
  a_trim_cluster :
  assert property (@(posedge clk) disable iff (!rst_n) engine_on |-> code_cluster_o == $past(
      trim_cluster_o, 2
  ));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    current.state inside {ST_IDLE, ST_VOLT_REQ, ST_FREQ_REQ, ST_VOLT_DRAIN, ST_FREQ_DRAIN,
                          ST_CORE_REQ, ST_CORE_DRAIN});

  for (genvar c = 0; c < NCL; c++) begin : g_assert_cluster
    logic [  INDEX_W:0] offset;
    logic [INDEX_W-1:0] position;

    // Voltage and frequency ordering
    a_freq_supported :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        freq_req_o[c]
    ) && (freq_ratio_o[c] > status_o.ratio[c]) && table_ordered(
        op_ratio_decided, op_vcode_decided
    ) |-> table_need(
        op_ratio_decided, op_vcode_decided, freq_ratio_o[c]
    ) <= status_o.vcode[c]);

    a_volt_sufficient :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        volt_req_o[c]
    ) && table_ordered(
        op_ratio_decided, op_vcode_decided
    ) |-> volt_target_o[c] >= table_need(
        op_ratio_decided, op_vcode_decided, status_o.ratio[c]
    ));

    // The look-ahead registers hold the state and the target formed for the
    // cluster visited next
    a_ahead_pins :
    assert property (@(posedge clk) disable iff (!rst_n)
      visiting[c] |-> visited.cores == pins[c].cores && visited.fault == pins[c].fault
                      && visited.stuck == pins[c].stuck && visited.holding == pins[c].holding
                      && visited.ratio == pins[c].ratio && visited.vcode == pins[c].vcode
                      && visited.freq_ratio == pins[c].freq_ratio
                      && visited.volt_target == pins[c].volt_target
                      && visited.volt_slew == pins[c].volt_slew);

    a_ahead_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] |-> ahead_q.target == effective_target(
        source_past[c], visited.fault && !ahead_q.clear, hot_past[c], critical_past[c], ext_past
    ));

    // A clear pulse in the cycle before a visit applies at it, one in the
    // visit cycle at the next visit
    a_clear_before_visit :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] && clear_pulse_past[c] |-> ahead_q.clear);

    a_clear_in_visit :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] && fault_clear_i[c] |=> clear_pending[c]);

    // A visit after a table-bank commit raises nothing
    a_stale_visit_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) engine_on && visiting[c] && $past(
        epoch_last_i && commit_pending_i && !commit_hold_o
    ) |=> !$rose(
        volt_req_o[c]
    ) && !$rose(
        freq_req_o[c]
    ) && !$rose(
        |core_vreq_o[c*CORES+:CORES]
    ));

    c_stale_restart :
    cover property (@(posedge clk) disable iff (!rst_n) visiting[c] && restart);

    a_one_rail :
    assert property (@(posedge clk) disable iff (!rst_n) !(freq_req_o[c] && volt_req_o[c]));

    // Four-phase handshakes
    a_volt_rise_ack_low :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        volt_req_o[c]
    ) |-> !$past(
        volt_done_i[c]
    ));

    a_freq_rise_ack_low :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        freq_req_o[c]
    ) |-> !$past(
        freq_lock_i[c]
    ));

    a_volt_payload_stable :
    assert property (@(posedge clk) disable iff (!rst_n) volt_req_o[c] && $past(
        volt_req_o[c]
    ) |-> $stable(
        volt_target_o[c]
    ) && $stable(
        volt_slew_o[c]
    ));

    a_freq_payload_stable :
    assert property (@(posedge clk) disable iff (!rst_n) freq_req_o[c] && $past(
        freq_req_o[c]
    ) |-> $stable(
        freq_ratio_o[c]
    ));

    // Bounded waits
    a_volt_request_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] && (current.state == ST_VOLT_REQ) && !volt_done_i[c]
      && ahead_q.expired
      |=> !volt_req_o[c]);

    a_freq_request_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] && (current.state == ST_FREQ_REQ) && !freq_lock_i[c]
      && ahead_q.expired
      |=> !freq_req_o[c]);

    a_volt_drain_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] && (current.state == ST_VOLT_DRAIN) && volt_done_i[c]
      && ahead_q.expired
      |=> status_o.stuck[c]);

    a_freq_drain_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] && (current.state == ST_FREQ_DRAIN) && freq_lock_i[c]
      && ahead_q.expired
      |=> status_o.stuck[c]);

    // Pins match the control state wherever it is on the ring
    assign offset = (INDEX_W + 1)'(c + NCL) - {1'b0, visit};
    assign position = INDEX_W'((offset >= (INDEX_W + 1)'(NCL)) ? offset - (INDEX_W + 1)'(NCL)
                                                                : offset);

    state_e                            held_state;
    logic                              held_retry;
    logic                              held_uncertain;
    logic   [TIMER_W-1:0]              held_elapsed;
    logic   [  CORES-1:0][VCODE_W-1:0] held_old;
    logic   [  CORES-1:0]              held_falling;
    logic                              volt_flight;
    logic                              freq_flight;
    logic                              core_flight;

    assign held_state     = held_control(position).state;
    assign held_retry     = held_control(position).retry;
    assign held_uncertain = held_control(position).uncertain;
    assign held_elapsed   = held_control(position).elapsed;
    assign held_old       = held_control(position).old;
    assign held_falling   = held_control(position).falling;

    a_pins_follow_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
      (volt_req_o[c] == (held_state == ST_VOLT_REQ))
      && (freq_req_o[c] == (held_state == ST_FREQ_REQ))
      && ((pins[c].cores.request != '0) == (held_state == ST_CORE_REQ))
      && (status_o.busy[c] == (held_state != ST_IDLE)));

    // Request in flight or awaiting its retry
    assign volt_flight = (held_state == ST_VOLT_REQ) || (held_state == ST_VOLT_DRAIN && held_retry);
    assign freq_flight = (held_state == ST_FREQ_REQ) || (held_state == ST_FREQ_DRAIN && held_retry);
    assign core_flight = (held_state == ST_CORE_REQ) || (held_state == ST_CORE_DRAIN && held_retry);

    // The hold marks a lower at or below VL or a frequency raise, in flight or awaiting its retry
    a_hold_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      holding[c] |-> (volt_flight && (volt_target_o[c] <= status_o.vcode[c]))
                     || (freq_flight && (freq_ratio_o[c] >= status_o.ratio[c])) || core_flight);

    // Every core step is held, and so is its retry
    a_core_step_held :
    assert property (@(posedge clk) disable iff (!rst_n) core_flight |-> holding[c]);

    // Table invariants while the hold stands
    logic table_kept_q;
    logic table_kept;

    // A change in the cycle before the hold starts counts too, because the
    // visit decided on the table of that cycle
    assign table_kept = table_kept_q && !table_changed && !trims_changed[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_kept_q <= 1'b1;
      end else begin
        table_kept_q <= (!holding[c] && !table_changed && !trims_changed[c]) || table_kept;
      end
    end

    a_lower_sufficient :
    assert property (@(posedge clk) disable iff (!rst_n)
      holding[c] && volt_flight && table_kept && table_ordered(
        cfg_i.op_ratio, cfg_i.op_vcode
    ) |-> volt_target_o[c] >= table_need(
        cfg_i.op_ratio, cfg_i.op_vcode, status_o.ratio[c]
    ));

    a_raise_supported :
    assert property (@(posedge clk) disable iff (!rst_n)
      holding[c] && freq_flight && table_kept && table_ordered(
        cfg_i.op_ratio, cfg_i.op_vcode
    ) |-> table_need(
        cfg_i.op_ratio, cfg_i.op_vcode, freq_ratio_o[c]
    ) <= status_o.vcode[c]);

    a_idle_no_retry :
    assert property (@(posedge clk) disable iff (!rst_n) (held_state == ST_IDLE) |-> !held_retry);

    // Largest bound in force since the wait started, and the cycles it has run.
    // A commit can move the bound under a running wait, so both are kept here
    // rather than taken from the settings of one cycle.
    localparam int unsigned WAIT_W = TIMER_W + TICK_SHIFT + INDEX_W + 2;

    logic               wait_start;
    logic [BOUND_W-1:0] bound_ticks;
    logic [BOUND_W-1:0] widest_q;
    logic [BOUND_W-1:0] widest;
    logic [ WAIT_W-1:0] wait_cycles;

    // A drain wait that restarts after a table commit is a new wait
    assign wait_start = engine_on && visiting[c]
                        && (((next.state != current.state) && (next.state != ST_IDLE)) || restart);
    assign bound_ticks = ticks_of(
        held_bound(
            held_state,
            held_uncertain,
            pins[c].volt_target,
            pins[c].vcode,
            pins[c].volt_slew,
            pins[c].cores.payload,
            held_old,
            pins[c].cores.request)
    );
    assign widest = (bound_ticks > widest_q) ? bound_ticks : widest_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        widest_q    <= '0;
        wait_cycles <= '0;
      end else if (wait_start) begin
        widest_q    <= '0;
        wait_cycles <= WAIT_W'(1);
      end else begin
        widest_q    <= widest;
        wait_cycles <= wait_cycles + WAIT_W'(held_state != ST_IDLE);
      end
    end

    a_elapsed_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (held_state != ST_IDLE) |-> BOUND_W'(held_elapsed) <= widest);

    a_wait_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (held_state != ST_IDLE)
      |-> wait_cycles <= WAIT_W'(NCL * (2 ** TICK_SHIFT)) * (WAIT_W'(widest) + 1'b1));

    // Record of a core step decided at the running ratio with a core below its target
    logic restore_started;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restore_started <= 1'b0;
      end else begin
        restore_started <= engine_on && visiting[c] && core_step && ahead_q.restore;
      end
    end

    // Only a restoring core step starts under a pending commit, and never on a commit edge
    a_no_hold_start_while_pending :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        holding[c]
    ) |-> !$past(
        commit_pending_i
    ) || (restore_started && (held_state == ST_CORE_REQ) && !$past(
        epoch_last_i
    )));

    // Core rails of the cluster
    a_step_covers_uncertain :
    assert property (@(posedge clk) disable iff (!rst_n)
      (held_state == ST_CORE_REQ) |-> (pins[c].cores.uncertain & ~pins[c].cores.request) == '0);

    a_one_transaction :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pins[c].cores.request != '0) |-> !volt_req_o[c] && !freq_req_o[c]);

    // Corner cases of the core rails
    c_core_retry :
    cover property (@(posedge clk) disable iff (!rst_n) engine_on && visiting[c] && core_again);

    c_core_done_stuck :
    cover property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] && stuck_event && (current.state == ST_CORE_DRAIN));

    c_commit_held_by_core_step :
    cover property (@(posedge clk) disable iff (!rst_n)
      commit_pending_i && holding[c] && (held_state == ST_CORE_REQ));

    c_cap_during_core_step :
    cover property (@(posedge clk) disable iff (!rst_n)
      (held_state == ST_CORE_REQ) && (critical_i[c] || hot_i[c]));

    a_stuck_faulted :
    assert property (@(posedge clk) disable iff (!rst_n) status_o.stuck[c] |-> status_o.fault[c]);

    // A retry pending after a core step lowers every request and keeps the cores it will raise
    a_core_retry_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      (held_state == ST_CORE_DRAIN) && held_retry
      |-> (pins[c].cores.request == '0) && (pins[c].cores.uncertain != '0));

    a_core_drain_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_on && visiting[c] && (current.state == ST_CORE_DRAIN) && ack_core
      && ahead_q.expired
      |=> status_o.stuck[c]);

    for (genvar n = 0; n < CORES; n++) begin : g_assert_core
      localparam int unsigned CORE = c * CORES + n;

      logic [VCODE_W-1:0] low;
      logic [VCODE_W-1:0] high;
      logic               in_step;

      assign low     = (core_vtarget_o[CORE] < held_old[n]) ? core_vtarget_o[CORE] : held_old[n];
      assign high    = (core_vtarget_o[CORE] > held_old[n]) ? core_vtarget_o[CORE] : held_old[n];
      assign in_step = core_vreq_o[CORE] || status_o.core_uncertain[CORE];

      a_core_bounds :
      assert property (@(posedge clk) disable iff (!rst_n)
        (held_falling[n] == (core_vtarget_o[CORE] < held_old[n]))
        && (in_step || held_old[n] == core_vtarget_o[CORE]));

      // Frequency raises against the lower bound of every core and the rail
      a_freq_cores_supported :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          freq_req_o[c]
      ) && (freq_ratio_o[c] > status_o.ratio[c]) && table_ordered(
          op_ratio_decided, op_vcode_decided
      ) |-> core_need(
          table_need(op_ratio_decided, op_vcode_decided, freq_ratio_o[c]), trim_seen[c][n]
      ) <= int'(low));

      a_freq_cores_under_rail :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          freq_req_o[c]
      ) && (freq_ratio_o[c] > status_o.ratio[c]) && table_ordered(
          op_ratio_decided, op_vcode_decided
      ) |-> core_need(
          table_need(op_ratio_decided, op_vcode_decided, freq_ratio_o[c]), trim_seen[c][n]
      ) + int'(dropout_decided) <= int'(status_o.vcode[c]));

      // Step payloads between the need of the running ratio and the rail less the dropout
      a_core_payload_range :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          core_vreq_o[CORE]
      ) && table_ordered(
          op_ratio_decided, op_vcode_decided
      ) && (!held_retry || table_kept) |-> (int'(core_vtarget_o[CORE]) >= core_need(
          table_need(op_ratio_decided, op_vcode_decided, status_o.ratio[c]), trim_seen[c][n]
      ) || core_vtarget_o[CORE] == '1) &&
          (int'(core_vtarget_o[CORE]) + int'(dropout_decided) <= int'(status_o.vcode[c])));

      // The rail keeps the dropout above every core, on retries too
      a_rail_above_core :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          volt_req_o[c]
      ) |-> int'(volt_target_o[c]) >= int'(high) + int'(dropout_decided) || volt_target_o[c] == '1);

      a_core_step_in_bounds :
      assert property (@(posedge clk) disable iff (!rst_n)
        holding[c] && core_flight && in_step && table_kept && table_ordered(
          cfg_i.op_ratio, cfg_i.op_vcode
      ) |-> (int'(core_vtarget_o[CORE]) >= core_need(
          table_need(cfg_i.op_ratio, cfg_i.op_vcode, status_o.ratio[c]), trim_seen[c][n]
      ) || core_vtarget_o[CORE] == '1) &&
          (int'(core_vtarget_o[CORE]) + int'(cfg_i.dropout) <= int'(status_o.vcode[c])));

      // Four-phase handshake of the core regulator
      a_core_rise_done_low :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          core_vreq_o[CORE]
      ) |-> !$past(
          core_vdone_i[CORE]
      ));

      a_core_payload_stable :
      assert property (@(posedge clk) disable iff (!rst_n) core_vreq_o[CORE] && $past(
          core_vreq_o[CORE]
      ) |-> $stable(
          core_vtarget_o[CORE]
      ));

      a_core_request_ends :
      assert property (@(posedge clk) disable iff (!rst_n)
        engine_on && visiting[c] && (current.state == ST_CORE_REQ) && !core_vdone_i[CORE]
        && ahead_q.expired |=> !core_vreq_o[CORE]);

      a_core_rise_in_step :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(core_vreq_o[CORE]) |-> holding[c]);

      // Payloads move only with a rising request, and a step starts from a quiet cluster
      a_core_payload_on_rise :
      assert property (@(posedge clk) disable iff (!rst_n) !$stable(
          core_vtarget_o[CORE]
      ) |-> $rose(
          core_vreq_o[CORE]
      ));

      a_core_rise_from_quiet :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          core_vreq_o[CORE]
      ) |-> !$past(
          |core_vreq_o[c*CORES+:CORES]
      ));
    end

  end
`endif

endmodule
