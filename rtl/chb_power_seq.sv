// ============================================================================
// chb_power_seq.sv : cluster and die power model sequencer
// ============================================================================

module chb_power_seq
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic                               clk,
  // rst_n also opens the clock gates and is sampled by assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic                               rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input chb_power_cfg_t                     cfg_i,
  input logic           [EPOCH_CYCLE_W-1:0] epoch_cycle_i,
  input logic                               epoch_last_i,

  input logic                                       act_valid_i,
  input logic [                 4:0]                act_core_i,
  input logic [      ACTIVITY_W-1:0]                act_sum_i,
  input logic [CFG.num_clusters-1:0][  VCODE_W-1:0] vcode_i,
  input logic [ CFG.num_sensors-1:0][THERMAL_W-1:0] temperature_i,

  output logic         log_req_valid_o,
  output chb_log_req_t log_req_o,
  input  logic         log_rsp_valid_i,
  // Converter and LNS flags are counted by the register block, not here
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_log_rsp_t log_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic         lns_req_valid_o,
  input  logic         lns_req_ready_i,
  output chb_lns_req_t lns_req_o,
  input  logic         lns_rsp_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_lns_rsp_t lns_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic                                                result_valid_o,
  output logic              [CFG.num_clusters-1:0][LNS_W-1:0] cluster_power_o,
  output logic              [           LNS_W-1:0]            die_power_o,
  output logic              [CFG.num_clusters-1:0][LNS_W-1:0] cluster_log_v_o,
  output chb_power_status_t                                   status_o
);

  localparam int unsigned NC = CFG.num_cores;
  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned NH = NC / 2;

  localparam logic [EPOCH_CYCLE_W-1:0] RUN_START = EPOCH_CYCLE_W'(24);
  localparam logic [EPOCH_CYCLE_W-1:0] VOLT_START = EPOCH_CYCLE_W'(16);
  localparam logic [EPOCH_CYCLE_W-1:0] WINDOW_LATE_END = EPOCH_CYCLE_W'(3);

  localparam logic [CONV_TAG_W-1:0] TAG_VOLT = CONV_TAG_W'(32);

  // LNS tag: {first, second, cluster, third, index}, no bank for the die power
  localparam logic [3:0] WRITE_FIRST = 4'b1000;
  localparam logic [3:0] WRITE_SECOND = 4'b0100;
  localparam logic [3:0] WRITE_CLUSTER = 4'b0010;
  localparam logic [3:0] WRITE_THIRD = 4'b0001;
  localparam logic [3:0] WRITE_DIE = 4'b0000;

  typedef enum logic [3:0] {
    RND_IDLE,
    RND_WAIT,
    RND_SOURCE,
    RND_FACTOR,
    RND_LEAD,
    RND_TRAIL,
    RND_PAIR,
    RND_QUAD,
    RND_CLUSTER,
    RND_DIE1,
    RND_DIE2,
    RND_DIE3,
    RND_DRAIN
  } round_e;

  // Log of a positive value, stored without its sign
  typedef struct packed {
    logic                        zero;
    logic signed [LNS_LOG_W-1:0] log_mag;
  } magnitude_t;

  function automatic chb_lns_t positive(input magnitude_t value);
    return '{zero: value.zero, sign: 1'b0, log_mag: value.log_mag};
  endfunction

  // Bank reads by decoded position, which maps to far fewer cells than a variable part-select
  function automatic chb_lns_t word_at(input chb_lns_t [NCL-1:0] bank, input logic [2:0] position);
    chb_lns_t value;
    value = '0;
    for (int k = 0; k < NCL; k++) begin
      if (position == 3'(k)) begin
        value = bank[k];
      end
    end
    return value;
  endfunction

  function automatic logic [LNS_TAG_W-1:0] bank_tag(input logic [3:0] banks,
                                                    input logic [2:0] index);
    return {banks, index};
  endfunction

  // ==========================================================================
  // Run control
  // ==========================================================================
  logic primed;
  logic active;
  logic complete;
  logic run_start;
  logic publish;
  logic die_done;
  logic overrun_q;

  assign publish   = epoch_last_i && complete;
  assign run_start = epoch_last_i && primed && !active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed    <= 1'b0;
      active    <= 1'b0;
      complete  <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      if (act_valid_i) begin
        primed <= 1'b1;
      end

      if (run_start) begin
        active <= 1'b1;
      end else if (die_done) begin
        active <= 1'b0;
      end

      if (die_done) begin
        complete <= 1'b1;
      end else if (publish) begin
        complete <= 1'b0;
      end

      overrun_q <= epoch_last_i && active;
    end
  end

  // ==========================================================================
  // Boundary samples
  // ==========================================================================
  logic                          sample_clk;
  logic [NCL-1:0][  VCODE_W-1:0] vcode_q;
  logic [NCL-1:0][THERMAL_W-1:0] temperature_q;

  chb_clock_gate u_gate_sample (
    .clk      (clk),
    .en_i     (run_start || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (sample_clk)
  );

  always_ff @(posedge sample_clk) begin
    vcode_q       <= vcode_i;
    temperature_q <= temperature_i[NCL-1:0];
  end

  // ==========================================================================
  // Log conversions
  // ==========================================================================
  // Voltage conversions wait for cycle 16 because cluster_log_v_o is the working store, and
  // the limit controller reads the previous run's logs from it in its first cycles.
  logic                 volt_pending;
  logic [          2:0] volt_cluster;
  logic                 volt_issue;
  logic [    VCODE_W:0] volt_value;
  logic [  VCODE_W-1:0] vcode_read;
  logic [THERMAL_W-1:0] temperature_read;

  assign volt_cluster = epoch_cycle_i[2:0];
  assign volt_value = {1'b0, vcode_read} + {1'b0, cfg_i.volt_offset};
  assign volt_issue   = volt_pending
                        && (epoch_cycle_i[EPOCH_CYCLE_W-1:3] == VOLT_START[EPOCH_CYCLE_W-1:3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      volt_pending    <= 1'b0;
      log_req_valid_o <= 1'b0;
    end else begin
      if (run_start) begin
        volt_pending <= 1'b1;
      end else if (volt_issue && volt_cluster == 3'(NCL - 1)) begin
        volt_pending <= 1'b0;
      end

      log_req_valid_o <= act_valid_i || volt_issue;
    end
  end

  // Cores 29 to 31 send their sums in cycles 0 to 2, after a commit on the boundary can have
  // changed ACT_EXPONENT. Those sums take the value held from cycle 319.
  logic                        window_clk;
  logic                        window_late;
  logic signed [LOG_EXP_W-1:0] window_exponent;

  chb_clock_gate u_gate_window (
    .clk      (clk),
    .en_i     (epoch_last_i || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (window_clk)
  );

  always_ff @(posedge window_clk) begin
    window_exponent <= cfg_i.act_exponent;
  end

  assign window_late = (epoch_cycle_i < WINDOW_LATE_END);

  // The payload loads every cycle and is ignored while the valid is low
  always_ff @(posedge clk) begin
    if (act_valid_i) begin
      log_req_o.tag      <= CONV_TAG_W'(act_core_i);
      log_req_o.value    <= act_sum_i;
      log_req_o.exponent <= window_late ? window_exponent : cfg_i.act_exponent;
    end else begin
      log_req_o.tag      <= TAG_VOLT + CONV_TAG_W'(volt_cluster);
      log_req_o.value    <= LOG_IN_W'(volt_value);
      log_req_o.exponent <= cfg_i.volt_exponent;
    end
  end

  // ==========================================================================
  // Schedule
  // ==========================================================================
  round_e       round;
  logic   [2:0] cluster;
  logic   [2:0] slot;
  logic   [3:0] gap;
  logic         advance;
  logic         form;
  logic   [2:0] slot_last;
  logic   [2:0] cluster_last;
  round_e       round_next;
  logic   [3:0] gap_next;

  assign advance = !lns_req_valid_o || lns_req_ready_i;
  assign form    = advance && (gap == '0) && (round inside {[RND_SOURCE : RND_DIE3]});

  // Shape of each round and the idle gap in front of the next one
  always_comb begin
    slot_last    = '0;
    cluster_last = 3'(NCL - 1);
    round_next   = RND_IDLE;
    gap_next     = '0;
    unique case (round)
      RND_SOURCE: begin
        slot_last  = 3'd1;
        round_next = RND_FACTOR;
      end
      RND_FACTOR: begin
        slot_last  = 3'd2;
        round_next = RND_LEAD;
      end
      RND_LEAD: begin
        slot_last  = 3'd2;
        round_next = RND_TRAIL;
      end
      RND_TRAIL: begin
        slot_last  = 3'd2;
        round_next = RND_PAIR;
        gap_next   = 4'd2;
      end
      RND_PAIR: begin
        round_next = RND_QUAD;
        gap_next   = 4'd2;
      end
      RND_QUAD: begin
        round_next = RND_CLUSTER;
        gap_next   = 4'd2;
      end
      RND_CLUSTER: begin
        round_next = RND_DIE1;
        gap_next   = 4'd9;
      end
      RND_DIE1: begin
        cluster_last = 3'd3;
        round_next   = RND_DIE2;
        gap_next     = 4'd8;
      end
      RND_DIE2: begin
        cluster_last = 3'd1;
        round_next   = RND_DIE3;
        gap_next     = 4'd9;
      end
      RND_DIE3: begin
        cluster_last = 3'd0;
        round_next   = RND_DRAIN;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round   <= RND_IDLE;
      cluster <= '0;
      slot    <= '0;
      gap     <= '0;
    end else if (run_start) begin
      round   <= RND_WAIT;
      cluster <= '0;
      slot    <= '0;
      gap     <= '0;
    end else if (round == RND_WAIT) begin
      if (epoch_cycle_i == RUN_START - 2) begin
        round <= RND_SOURCE;
      end
    end else if (round == RND_DRAIN) begin
      if (die_done) begin
        round <= RND_IDLE;
      end
    end else if (advance && gap != '0) begin
      gap <= gap - 1'b1;
    end else if (form) begin
      if (slot != slot_last) begin
        slot <= slot + 1'b1;
      end else begin
        slot <= '0;
        if (cluster != cluster_last) begin
          cluster <= cluster + 1'b1;
        end else begin
          cluster <= '0;
          round   <= round_next;
          gap     <= gap_next;
        end
      end
    end
  end

  // ==========================================================================
  // Result decode
  // ==========================================================================
  logic       result_hit;
  logic [3:0] result_banks;
  logic [2:0] result_index;

  assign result_hit   = lns_rsp_valid_i && (lns_rsp_i.src == LNS_SRC_POWER);
  assign result_banks = lns_rsp_i.tag[6:3];
  assign result_index = lns_rsp_i.tag[2:0];
  assign die_done     = result_hit && (result_banks == WRITE_DIE);

  // ==========================================================================
  // Log activity rings
  // ==========================================================================
  // Ring 0 holds cores 4c and 4c+1, ring 1 cores 4c+2 and 4c+3. Sums arrive in core order, and
  // each ring is read in its own round in the same order, so both are shift registers read at
  // their head. A read rotates the head to the tail, and a full round of reads restores the order.
  magnitude_t       log_result;
  magnitude_t [1:0] act_head;
  logic             act_push;
  logic       [1:0] act_rotate;

  assign log_result    = '{zero: log_rsp_i.res.zero, log_mag: log_rsp_i.res.log_mag};
  assign act_push      = log_rsp_valid_i && (log_rsp_i.tag < TAG_VOLT);
  assign act_rotate[0] = form && (round == RND_LEAD) && (slot != 3'd0);
  assign act_rotate[1] = form && (round == RND_TRAIL) && (slot != 3'd0);

  for (genvar r = 0; r < 2; r++) begin : g_act_ring
    logic                ring_push;
    logic                ring_clk;
    magnitude_t [NH-1:0] act_log;

    assign ring_push = act_push && (log_rsp_i.tag[1] == 1'(r));

    chb_clock_gate u_gate (
      .clk      (clk),
      .en_i     (ring_push || act_rotate[r] || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (ring_clk)
    );

    always_ff @(posedge ring_clk) begin
      act_log <= {(ring_push ? log_result : act_log[0]), act_log[NH-1:1]};
    end

    assign act_head[r] = act_log[0];
  end

  // ==========================================================================
  // Cluster stores
  // ==========================================================================
  // One clock gate per entry, so a write needs no hold mux. Every store is written before a
  // run reads it, so the stores carry no reset. A core power lands in a store of its cluster
  // and is replaced by the pair sum that consumes it.
  chb_lns_t [NCL-1:0] first_q;
  chb_lns_t [NCL-1:0] second_q;
  chb_lns_t [NCL-1:0] cluster_q;
  chb_lns_t [NCL-1:0] third_q;
  chb_lns_t           die_q;

  for (genvar c = 0; c < NCL; c++) begin : g_cluster_store
    logic       selected;
    logic       volt_clk;
    logic       first_clk;
    logic       second_clk;
    logic       cluster_clk;
    logic       third_clk;
    magnitude_t volt_entry;
    chb_lns_t   first_entry;
    chb_lns_t   second_entry;
    chb_lns_t   cluster_entry;
    chb_lns_t   third_entry;

    assign selected = result_hit && (result_index == 3'(c));

    chb_clock_gate u_gate_volt (
      .clk      (clk),
      .en_i     ((log_rsp_valid_i && (log_rsp_i.tag == TAG_VOLT + CONV_TAG_W'(c))) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (volt_clk)
    );

    chb_clock_gate u_gate_first (
      .clk      (clk),
      .en_i     ((selected && result_banks[3]) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (first_clk)
    );

    chb_clock_gate u_gate_second (
      .clk      (clk),
      .en_i     ((selected && result_banks[2]) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (second_clk)
    );

    chb_clock_gate u_gate_cluster (
      .clk      (clk),
      .en_i     ((selected && result_banks[1]) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (cluster_clk)
    );

    chb_clock_gate u_gate_third (
      .clk      (clk),
      .en_i     ((selected && result_banks[0]) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (third_clk)
    );

    always_ff @(posedge volt_clk) begin
      volt_entry <= log_result;
    end

    always_ff @(posedge first_clk) begin
      first_entry <= lns_rsp_i.res;
    end

    always_ff @(posedge second_clk) begin
      second_entry <= lns_rsp_i.res;
    end

    always_ff @(posedge cluster_clk) begin
      cluster_entry <= lns_rsp_i.res;
    end

    always_ff @(posedge third_clk) begin
      third_entry <= lns_rsp_i.res;
    end

    assign cluster_log_v_o[c] = positive(volt_entry);
    assign first_q[c]         = first_entry;
    assign second_q[c]        = second_entry;
    assign cluster_q[c]       = cluster_entry;
    assign third_q[c]         = third_entry;
  end

  logic die_clk;

  chb_clock_gate u_gate_die (
    .clk      (clk),
    .en_i     (die_done || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (die_clk)
  );

  always_ff @(posedge die_clk) begin
    die_q <= lns_rsp_i.res;
  end

  // ==========================================================================
  // Request forming
  // ==========================================================================
  // Die sums are written to two banks at once, so every bank is read at one index per cycle
  logic         [2:0] first_index;
  logic         [2:0] second_index;
  logic         [2:0] cluster_index;
  chb_lns_t           first_read;
  chb_lns_t           second_read;
  chb_lns_t           cluster_read;
  chb_lns_t           third_read;
  chb_lns_t           volt_read;
  chb_lns_req_t       request;

  always_comb begin
    first_index   = cluster;
    second_index  = cluster;
    cluster_index = cluster;
    unique case (round)
      RND_DIE1: begin
        second_index  = {cluster[1:0], 1'b1};
        cluster_index = {cluster[1:0], 1'b0};
      end
      RND_DIE2: begin
        first_index  = {1'b0, cluster[0], 1'b0};
        second_index = {1'b0, cluster[0], 1'b1};
      end
      RND_DIE3: begin
        first_index  = 3'd4;
        second_index = 3'd5;
      end
      default: ;
    endcase
  end

  assign first_read   = word_at(first_q, first_index);
  assign second_read  = word_at(second_q, second_index);
  assign cluster_read = word_at(cluster_q, cluster_index);
  assign third_read   = word_at(third_q, cluster);
  assign volt_read    = word_at(cluster_log_v_o, cluster);

  // The conversions end before the schedule reads the codes, so both share one read port
  always_comb begin
    vcode_read       = '0;
    temperature_read = '0;
    for (int k = 0; k < NCL; k++) begin
      if ((volt_pending ? volt_cluster : cluster) == 3'(k)) begin
        vcode_read = vcode_q[k];
      end
      if (cluster == 3'(k)) begin
        temperature_read = temperature_q[k];
      end
    end
  end

  always_comb begin
    request     = '0;
    request.src = LNS_SRC_POWER;
    request.op  = LNS_OP_ADD;
    request.b   = LNS_ZERO;
    unique case (round)
      RND_SOURCE: begin
        if (slot == 3'd0) begin
          request.op    = LNS_OP_SCALE;
          request.a     = '{zero: 1'b0, sign: 1'b0, log_mag: LNS_LOG_W'(temperature_read)};
          request.coef  = cfg_i.leak_b_coef;
          request.shift = cfg_i.leak_b_shift;
          request.tag   = bank_tag(WRITE_FIRST, cluster);
        end else begin
          request.op  = LNS_OP_MUL;
          request.a   = volt_read;
          request.b   = volt_read;
          request.tag = bank_tag(WRITE_SECOND, cluster);
        end
      end
      RND_FACTOR: begin
        if (slot == 3'd0) begin
          request.op  = LNS_OP_MUL;
          request.a   = cfg_i.leak_a;
          request.b   = first_read;
          request.tag = bank_tag(WRITE_FIRST, cluster);
        end else if (slot == 3'd1) begin
          request.op  = LNS_OP_MUL;
          request.a   = cfg_i.log_c;
          request.b   = second_read;
          request.tag = bank_tag(WRITE_SECOND, cluster);
        end else begin
          request.op    = LNS_OP_SCALE;
          request.a     = '{zero: 1'b0, sign: 1'b0, log_mag: LNS_LOG_W'(vcode_read)};
          request.coef  = cfg_i.leak_c_coef;
          request.shift = cfg_i.leak_c_shift;
          request.tag   = bank_tag(WRITE_CLUSTER, cluster);
        end
      end
      RND_LEAD: begin
        request.op = LNS_OP_MUL;
        if (slot == 3'd0) begin
          request.a   = first_read;
          request.b   = cluster_read;
          request.tag = bank_tag(WRITE_CLUSTER, cluster);
        end else begin
          request.a   = positive(act_head[0]);
          request.b   = second_read;
          request.tag = bank_tag(slot[0] ? WRITE_FIRST : WRITE_THIRD, cluster);
        end
      end
      RND_TRAIL: begin
        if (slot == 3'd0) begin
          request.a   = first_read;
          request.b   = third_read;
          request.tag = bank_tag(WRITE_FIRST, cluster);
        end else begin
          request.op  = LNS_OP_MUL;
          request.a   = positive(act_head[1]);
          request.b   = second_read;
          request.tag = bank_tag(slot[0] ? WRITE_THIRD : WRITE_SECOND, cluster);
        end
      end
      RND_PAIR: begin
        request.a   = third_read;
        request.b   = second_read;
        request.tag = bank_tag(WRITE_SECOND, cluster);
      end
      RND_QUAD: begin
        request.a   = first_read;
        request.b   = second_read;
        request.tag = bank_tag(WRITE_FIRST, cluster);
      end
      RND_CLUSTER: begin
        request.a   = first_read;
        request.b   = cluster_read;
        request.tag = bank_tag(WRITE_SECOND | WRITE_CLUSTER, cluster);
      end
      RND_DIE1: begin
        request.a   = cluster_read;
        request.b   = second_read;
        request.tag = bank_tag(WRITE_FIRST | WRITE_SECOND, cluster);
      end
      RND_DIE2: begin
        request.a   = first_read;
        request.b   = second_read;
        request.tag = bank_tag(WRITE_FIRST | WRITE_SECOND, 3'd4 + cluster);
      end
      RND_DIE3: begin
        request.a   = first_read;
        request.b   = second_read;
        request.tag = bank_tag(WRITE_DIE, 3'd0);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lns_req_valid_o <= 1'b0;
    end else if (advance) begin
      lns_req_valid_o <= form;
    end
  end

  logic request_clk;

  chb_clock_gate u_gate_request (
    .clk      (clk),
    .en_i     (form || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (request_clk)
  );

  always_ff @(posedge request_clk) begin
    lns_req_o <= request;
  end

  // ==========================================================================
  // Publication
  // ==========================================================================
  logic publish_clk;

  chb_clock_gate u_gate_publish (
    .clk      (clk),
    .en_i     (publish || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (publish_clk)
  );

  always_ff @(posedge publish_clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_power_o <= {NCL{LNS_ZERO}};
      die_power_o     <= LNS_ZERO;
    end else begin
      cluster_power_o <= cluster_q;
      die_power_o     <= die_q;
    end
  end

  logic [EPOCH_CYCLE_W-1:0] finish_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_cycle_q <= '0;
    end else if (die_done) begin
      finish_cycle_q <= epoch_cycle_i;
    end
  end

  assign result_valid_o         = publish;
  assign status_o.cluster_power = cluster_power_o;
  assign status_o.die_power     = die_power_o;
  assign status_o.finish_cycle  = finish_cycle_q;
  assign status_o.overrun       = overrun_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [4:0] next_core;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_core <= '0;
    end else if (act_valid_i) begin
      next_core <= act_core_i + 1'b1;
    end
  end

  initial begin
    assert (NCL == 8 && NC == 32)
    else $error("chb_power_seq: schedule is built for 8 clusters of 4 cores");
  end

  a_sums_in_core_order :
  assert property (@(posedge clk) disable iff (!rst_n) act_valid_i |-> act_core_i == next_core);

  a_log_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_rsp_valid_i |-> log_rsp_i.tag < TAG_VOLT + CONV_TAG_W'(NCL));

  a_push_not_during_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(act_push && (|act_rotate)));

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lns_req_valid_o && !lns_req_ready_i |=> lns_req_valid_o && $stable(
      lns_req_o
  ));

  a_no_result_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) result_hit |-> active);

  a_no_sum_during_volt :
  assert property (@(posedge clk) disable iff (!rst_n) !(act_valid_i && volt_issue));

  a_volt_done_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) round == RND_LEAD |-> !volt_pending);

  a_late_sum_window_exponent :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_req_valid_o && (epoch_cycle_i inside {[1 : 3]}) |-> log_req_o.exponent == window_exponent);

  a_window_exponent_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_last_i |=> window_exponent == $past(
      cfg_i.act_exponent
  ));
`endif

endmodule
