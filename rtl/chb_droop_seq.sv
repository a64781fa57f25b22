// ============================================================================
// chb_droop_seq.sv : throttle levels with slotted one-step release
// ============================================================================

module chb_droop_seq
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                                                     clk,
  // The clock gates also open while rst_n is low
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                     rst_n,
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */
  // The slot length is used by the slot counter in the top level
  input  chb_droop_cfg_t                                           cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic              [          SLOT_W-1:0]                 slot_index_i,
  input  logic                                                     slot_start_i,
  input  logic              [CFG.num_clusters-1:0]                 emergency_i,
  input  logic              [CFG.num_clusters-1:0]                 warning_i,
  input  logic              [CFG.num_clusters-1:0]                 critical_i,
  input  logic                                                     ext_active_i,
  input  logic              [CFG.num_clusters-1:0]                 fault_i,
  output logic              [   CFG.num_cores-1:0][THROTTLE_W-1:0] throttle_o,
  output logic              [CFG.num_clusters-1:0]                 stretch_o,
  output chb_droop_status_t                                        status_o
);

  localparam int unsigned NC = CFG.num_cores;
  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned CPC = NC / NCL;
  localparam int unsigned COUNT_W = $bits(cfg_i.hold);

  typedef logic [THROTTLE_W-1:0] level_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam level_t LEVEL_MAX = '1;

  // ==========================================================================
  // Level requests
  // ==========================================================================
  level_t [NCL-1:0] request;
  logic   [NCL-1:0] raise;
  logic   [NCL-1:0] restart;
  logic   [NCL-1:0] visit;
  level_t [NCL-1:0] level_q;
  level_t           ext_request;
  level_t           warn_request;
  level_t           crit_request;
  level_t [    3:0] shared_request;

  // The programmed levels are common to all clusters, so the largest request
  // for each mix of warning and critical is formed once, indexed by {critical, warning}
  assign ext_request       = ext_active_i ? cfg_i.ext_level : '0;
  assign warn_request      = (cfg_i.warn_level > ext_request) ? cfg_i.warn_level : ext_request;
  assign crit_request      = (cfg_i.crit_level > ext_request) ? cfg_i.crit_level : ext_request;

  assign shared_request[0] = ext_request;
  assign shared_request[1] = warn_request;
  assign shared_request[2] = crit_request;
  assign shared_request[3] = (warn_request > crit_request) ? warn_request : crit_request;

  always_comb begin
    for (int c = 0; c < NCL; c++) begin
      request[c] = shared_request[{critical_i[c], warning_i[c]}];
      if (emergency_i[c] || fault_i[c]) request[c] = LEVEL_MAX;

      raise[c]   = request[c] > level_q[c];
      restart[c] = request[c] >= level_q[c];
      visit[c]   = slot_start_i && (slot_index_i == SLOT_W'(c));
    end
  end

  // ==========================================================================
  // Step engine
  // ==========================================================================
  // The counts form a ring that turns once per slot start, so the head always
  // belongs to the cluster whose slot starts. This relies on slot_index_i
  // stepping by one per slot from 0 after reset, as the top-level slot counter does.
  // Every hop stores the complement, because the library flops have only a QN
  // output and a plain shift would need an inverter per bit.
  localparam bit RING_FLIP = ((NCL - 1) % 2) == 1;

  count_t [NCL-1:0] count_q;
  logic   [NCL-1:0] fresh_q;
  logic   [NCL-1:0] step_visit;
  logic   [NCL-1:0] step;
  logic             ring_clk;
  logic             fresh_slot;
  logic             serve;
  count_t           count_head;
  count_t           count_next;
  logic             expired;

  always_comb begin
    fresh_slot = fresh_q[0];
    for (int c = 1; c < NCL; c++) begin
      if (slot_index_i == SLOT_W'(c)) fresh_slot = fresh_q[c];
    end
  end

  // A count of 1 or 0 steps at this visit. A restart takes the hold at the
  // first visit after it, not when it happens.
  assign count_head = RING_FLIP ? ~count_q[0] : count_q[0];
  assign expired    = fresh_slot ? (cfg_i.hold == '0) : (count_head[COUNT_W-1:1] == '0);

  assign step_visit = visit & ~restart;
  assign step       = expired ? step_visit : '0;
  assign serve      = |step_visit;

  always_comb begin
    count_next = count_head;
    if (serve) begin
      if (expired) begin
        count_next = cfg_i.dwell;
      end else if (fresh_slot) begin
        count_next = cfg_i.hold;
      end else begin
        count_next = count_head - 1'b1;
      end
    end
  end

  chb_clock_gate u_ring_gate (
    .clk      (clk),
    .en_i     (slot_start_i || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (ring_clk)
  );

  always_ff @(posedge ring_clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= {count_next, ~count_q[NCL-1:1]};
    end
  end

  // ==========================================================================
  // Levels and clock stretch
  // ==========================================================================
  logic [NCL-1:0] stretch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q   <= '0;
      fresh_q   <= '1;
      stretch_q <= '0;
    end else begin
      for (int c = 0; c < NCL; c++) begin
        if (raise[c]) begin
          level_q[c] <= request[c];
        end else if (step[c]) begin
          level_q[c] <= level_q[c] - 1'b1;
        end

        if (restart[c]) begin
          fresh_q[c] <= 1'b1;
        end else if (step_visit[c]) begin
          fresh_q[c] <= 1'b0;
        end

        if (emergency_i[c]) begin
          stretch_q[c] <= 1'b1;
        end else if (step[c] && level_q[c] == LEVEL_MAX) begin
          stretch_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    for (int n = 0; n < NC; n++) begin
      throttle_o[n] = level_q[n/CPC];
    end
  end

  assign stretch_o = stretch_q;

  always_comb begin
    status_o = '0;
    for (int c = 0; c < NCL; c++) begin
      status_o.level[c]   = level_q[c];
      status_o.stretch[c] = stretch_q[c];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (NC == NCL * CPC)
    else $error("chb_droop_seq: cores must divide evenly into clusters");
    assert (NCL <= NUM_CLUSTERS && NCL <= 2 ** SLOT_W)
    else $error("chb_droop_seq: cluster count exceeds slots or settings");
  end

  logic   [NCL-1:0] cluster_fall;
  level_t [ NC-1:0] throttle_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      throttle_prev <= '0;
    end else begin
      throttle_prev <= throttle_o;
    end
  end

  always_comb begin
    for (int c = 0; c < NCL; c++) begin
      cluster_fall[c] = throttle_o[c*CPC] < throttle_prev[c*CPC];
    end
  end

  logic [SLOT_W-1:0] slot_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_expected <= '0;
    end else if (slot_start_i) begin
      slot_expected <= (slot_expected == SLOT_W'(NCL - 1)) ? '0 : slot_expected + 1'b1;
    end
  end

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_start_i |-> slot_index_i == slot_expected);

  a_one_cluster_falls :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cluster_fall));

  for (genvar c = 0; c < NCL; c++) begin : g_assert_cluster

    a_emergency_outputs :
    assert property (@(posedge clk) disable iff (!rst_n)
      emergency_i[c] |=> throttle_o[c*CPC] == LEVEL_MAX && stretch_o[c]);

    a_step_above_zero :
    assert property (@(posedge clk) disable iff (!rst_n) step[c] |-> level_q[c] != '0);

    a_raise_at_once :
    assert property (@(posedge clk) disable iff (!rst_n) raise[c] |=> level_q[c] == $past(
        request[c]
    ));

    a_stretch_only_at_max :
    assert property (@(posedge clk) disable iff (!rst_n) stretch_o[c] |-> level_q[c] == LEVEL_MAX);

  end

  for (genvar n = 0; n < NC; n++) begin : g_assert_core

    a_fall_one_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      throttle_o[n] < throttle_prev[n] |-> throttle_prev[n] - throttle_o[n] == level_t'(1));

    a_fall_after_visit :
    assert property (@(posedge clk) disable iff (!rst_n) throttle_o[n] < throttle_prev[n] |-> $past(
        slot_start_i && slot_index_i == SLOT_W'(n / CPC)
    ));

  end
`endif

endmodule
