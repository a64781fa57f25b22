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
  // LOG_C and LEAK_A come from the settings read port, not from cfg_i
  /* verilator lint_off UNUSEDSIGNAL */
  input chb_power_cfg_t                     cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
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

  output logic          set_read_o,
  output chb_set_addr_t set_addr_o,
  // An LNS setting sits in the low bits of its slot
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_set_data_t set_data_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic         lns_req_valid_o,
  // The high-priority port takes every request, which only an assertion checks
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic         lns_req_ready_i,
  /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned NCL = CFG.num_clusters;

  localparam logic [EPOCH_CYCLE_W-1:0] RUN_START = EPOCH_CYCLE_W'(24);
  localparam logic [EPOCH_CYCLE_W-1:0] VOLT_START = EPOCH_CYCLE_W'(16);
  localparam logic [EPOCH_CYCLE_W-1:0] WINDOW_LATE_END = EPOCH_CYCLE_W'(3);

  localparam logic [CONV_TAG_W-1:0] TAG_VOLT = CONV_TAG_W'(32);

  // Store words, per cluster or per die tree node
  localparam logic [4:0] WORD_CORE = 5'd0;
  localparam logic [4:0] WORD_SUM = 5'd8;
  localparam logic [4:0] WORD_LEAK = 5'd16;
  localparam logic [4:0] WORD_POWER = 5'd24;
  localparam logic [4:0] WORD_PAIR = 5'd28;
  localparam logic [4:0] WORD_HALF = 5'd30;

  localparam logic STORE_A = 1'b0;
  localparam logic STORE_B = 1'b1;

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

  // LNS tag: {die, store, word}
  typedef struct packed {
    logic       die;
    logic       store;
    logic [4:0] word;
  } result_tag_t;

  function automatic logic [LNS_TAG_W-1:0] store_tag(input logic store, input logic [4:0] word);
    return {1'b0, store, word};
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
  // The schedule runs one cycle ahead of the request register. A request is fetched in
  // cycle P - 2, when the stores and the settings file are read, formed in cycle P - 1 from
  // the read data and presented in cycle P.
  round_e       round;
  logic   [2:0] cluster;
  logic   [2:0] slot;
  logic   [3:0] gap;
  logic         fetch;
  logic   [2:0] slot_last;
  logic   [2:0] cluster_last;
  round_e       round_next;
  logic   [3:0] gap_next;

  assign fetch = (gap == '0) && (round inside {[RND_SOURCE : RND_DIE3]});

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
      if (epoch_cycle_i == RUN_START - 3) begin
        round <= RND_SOURCE;
      end
    end else if (round == RND_DRAIN) begin
      if (die_done) begin
        round <= RND_IDLE;
      end
    end else if (gap != '0) begin
      gap <= gap - 1'b1;
    end else if (fetch) begin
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
  logic              result_hit;
  result_tag_t       result_tag;
  logic              power_hit;
  logic        [2:0] power_cluster;

  assign result_hit    = lns_rsp_valid_i && (lns_rsp_i.src == LNS_SRC_POWER);
  assign result_tag    = result_tag_t'(lns_rsp_i.tag);
  assign die_done      = result_hit && result_tag.die;
  assign power_hit     = result_hit && !result_tag.die && (result_tag.word[4:2] == WORD_POWER[4:2]);
  assign power_cluster = {result_tag.word[1:0], result_tag.store};

  logic a_write;
  logic b_write;
  logic act_push;
  logic volt_push;

  assign a_write   = result_hit && !result_tag.die && (result_tag.store == STORE_A);
  assign b_write   = result_hit && !result_tag.die && (result_tag.store == STORE_B);

  assign act_push  = log_rsp_valid_i && (log_rsp_i.tag < TAG_VOLT);
  assign volt_push = log_rsp_valid_i && (log_rsp_i.tag >= TAG_VOLT);

  // ==========================================================================
  // Fetch
  // ==========================================================================
  // Operand A is read from store A, operand B from store B and a log activity from the
  // activity store, so a request reads each register file at most once.
  logic       a_fetch;
  logic [4:0] a_fetch_word;
  logic       b_fetch;
  logic [4:0] b_fetch_word;
  logic       act_fetch;
  logic [4:0] act_fetch_word;
  logic [1:0] pair;

  assign pair = cluster[1:0];

  always_comb begin
    a_fetch        = 1'b0;
    a_fetch_word   = WORD_CORE + 5'(cluster);
    b_fetch        = 1'b0;
    b_fetch_word   = WORD_CORE + 5'(cluster);
    act_fetch      = 1'b0;
    act_fetch_word = {cluster, round == RND_TRAIL, slot[1]};
    set_read_o     = 1'b0;
    set_addr_o     = PSET_LEAK_A;
    unique case (round)
      RND_SOURCE: begin
        a_fetch = (slot == 3'd1);
      end
      RND_FACTOR: begin
        b_fetch    = (slot != 3'd2);
        set_read_o = (slot != 3'd2);
        if (slot == 3'd1) begin
          b_fetch_word = WORD_SUM + 5'(cluster);
          set_addr_o   = PSET_LOG_C;
        end
      end
      RND_LEAD, RND_TRAIL: begin
        b_fetch   = 1'b1;
        a_fetch   = (slot == 3'd0);
        act_fetch = (slot != 3'd0);
        if (slot != 3'd0) begin
          b_fetch_word = WORD_SUM + 5'(cluster);
        end
      end
      RND_PAIR: begin
        a_fetch = 1'b1;
        b_fetch = 1'b1;
      end
      RND_QUAD: begin
        a_fetch      = 1'b1;
        a_fetch_word = WORD_SUM + 5'(cluster);
        b_fetch      = 1'b1;
        b_fetch_word = WORD_SUM + 5'(cluster);
      end
      RND_CLUSTER: begin
        a_fetch      = 1'b1;
        a_fetch_word = WORD_SUM + 5'(cluster);
        b_fetch      = 1'b1;
        b_fetch_word = WORD_LEAK + 5'(cluster);
      end
      RND_DIE1: begin
        a_fetch      = 1'b1;
        a_fetch_word = WORD_POWER + 5'(pair);
        b_fetch      = 1'b1;
        b_fetch_word = WORD_POWER + 5'(pair);
      end
      RND_DIE2: begin
        a_fetch      = 1'b1;
        a_fetch_word = WORD_PAIR + 5'(pair);
        b_fetch      = 1'b1;
        b_fetch_word = WORD_PAIR + 5'(pair);
      end
      RND_DIE3: begin
        a_fetch      = 1'b1;
        a_fetch_word = WORD_HALF;
        b_fetch      = 1'b1;
        b_fetch_word = WORD_HALF;
      end
      default: ;
    endcase
    a_fetch    = a_fetch && fetch;
    b_fetch    = b_fetch && fetch;
    act_fetch  = act_fetch && fetch;
    set_read_o = set_read_o && fetch;
  end

  // ==========================================================================
  // Stores
  // ==========================================================================
  chb_lns_t           a_operand;
  chb_lns_t           b_operand;
  chb_lns_t           act_operand;
  chb_lns_t [NCL-1:0] power_q;
  chb_lns_t           result_q;

  chb_power_store #(
    .CFG(CFG)
  ) u_store (
    .clk            (clk),
    .rst_n          (rst_n),
    .act_write_i    (act_push),
    .volt_write_i   (volt_push),
    .log_index_i    (log_rsp_i.tag[4:0]),
    .log_result_i   (log_rsp_i.res),
    .result_valid_i (result_hit),
    .result_i       (lns_rsp_i.res),
    .a_write_i      (a_write),
    .b_write_i      (b_write),
    .write_word_i   (result_tag.word),
    .power_write_i  (power_hit),
    .power_cluster_i(power_cluster),
    .a_fetch_i      (a_fetch),
    .a_word_i       (a_fetch_word),
    .b_fetch_i      (b_fetch),
    .b_word_i       (b_fetch_word),
    .act_fetch_i    (act_fetch),
    .act_core_i     (act_fetch_word),
    .a_operand_o    (a_operand),
    .b_operand_o    (b_operand),
    .act_operand_o  (act_operand),
    .power_o        (power_q),
    .result_o       (result_q),
    .log_v_o        (cluster_log_v_o)
  );

  // ==========================================================================
  // Request forming
  // ==========================================================================
  logic         form;
  round_e       form_round;
  logic   [2:0] form_cluster;
  logic   [2:0] form_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form         <= 1'b0;
      form_round   <= RND_IDLE;
      form_cluster <= '0;
      form_slot    <= '0;
    end else begin
      form         <= fetch;
      form_round   <= round;
      form_cluster <= cluster;
      form_slot    <= slot;
    end
  end

  // The conversions end before the schedule reads the codes, so both share one read port
  always_comb begin
    vcode_read       = '0;
    temperature_read = '0;
    for (int k = 0; k < NCL; k++) begin
      if ((volt_pending ? volt_cluster : form_cluster) == 3'(k)) begin
        vcode_read = vcode_q[k];
      end
      if (form_cluster == 3'(k)) begin
        temperature_read = temperature_q[k];
      end
    end
  end

  chb_lns_t           setting;
  chb_lns_req_t       request;
  logic         [1:0] form_pair;

  assign setting   = chb_lns_t'(set_data_i[LNS_W-1:0]);
  assign form_pair = form_cluster[1:0];

  always_comb begin
    request     = '0;
    request.src = LNS_SRC_POWER;
    request.op  = LNS_OP_ADD;
    request.a   = a_operand;
    request.b   = b_operand;
    unique case (form_round)
      RND_SOURCE: begin
        if (form_slot == 3'd0) begin
          request.op    = LNS_OP_SCALE;
          request.a     = '{zero: 1'b0, sign: 1'b0, log_mag: LNS_LOG_W'(temperature_read)};
          request.b     = LNS_ZERO;
          request.coef  = cfg_i.leak_b_coef;
          request.shift = cfg_i.leak_b_shift;
          request.tag   = store_tag(STORE_B, WORD_CORE + 5'(form_cluster));
        end else begin
          request.op  = LNS_OP_MUL;
          request.b   = a_operand;
          request.tag = store_tag(STORE_B, WORD_SUM + 5'(form_cluster));
        end
      end
      RND_FACTOR: begin
        request.op = LNS_OP_MUL;
        request.a  = setting;
        if (form_slot == 3'd0) begin
          request.tag = store_tag(STORE_A, WORD_CORE + 5'(form_cluster));
        end else if (form_slot == 3'd1) begin
          request.tag = store_tag(STORE_B, WORD_SUM + 5'(form_cluster));
        end else begin
          request.op    = LNS_OP_SCALE;
          request.a     = '{zero: 1'b0, sign: 1'b0, log_mag: LNS_LOG_W'(vcode_read)};
          request.b     = LNS_ZERO;
          request.coef  = cfg_i.leak_c_coef;
          request.shift = cfg_i.leak_c_shift;
          request.tag   = store_tag(STORE_B, WORD_CORE + 5'(form_cluster));
        end
      end
      RND_LEAD: begin
        request.op = LNS_OP_MUL;
        if (form_slot == 3'd0) begin
          request.tag = store_tag(STORE_B, WORD_LEAK + 5'(form_cluster));
        end else begin
          request.a   = act_operand;
          request.tag = store_tag(form_slot[1] ? STORE_B : STORE_A, WORD_CORE + 5'(form_cluster));
        end
      end
      RND_TRAIL: begin
        if (form_slot == 3'd0) begin
          request.tag = store_tag(STORE_A, WORD_SUM + 5'(form_cluster));
        end else begin
          request.op  = LNS_OP_MUL;
          request.a   = act_operand;
          request.tag = store_tag(form_slot[1] ? STORE_B : STORE_A, WORD_CORE + 5'(form_cluster));
        end
      end
      RND_PAIR: request.tag = store_tag(STORE_B, WORD_SUM + 5'(form_cluster));
      RND_QUAD: request.tag = store_tag(STORE_A, WORD_SUM + 5'(form_cluster));
      RND_CLUSTER: begin
        request.tag = store_tag(form_cluster[0], WORD_POWER + 5'(form_cluster[2:1]));
      end
      RND_DIE1: request.tag = store_tag(form_pair[0], WORD_PAIR + 5'(form_pair[1]));
      RND_DIE2: request.tag = store_tag(form_pair[0], WORD_HALF);
      RND_DIE3: request.tag = {1'b1, 6'd0};
      default:  ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lns_req_valid_o <= 1'b0;
    end else begin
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
      cluster_power_o <= power_q;
      die_power_o     <= result_q;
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
    assert (NCL == 8 && CFG.num_cores == 32)
    else $error("chb_power_seq: schedule is built for 8 clusters of 4 cores");
  end

  a_sums_in_core_order :
  assert property (@(posedge clk) disable iff (!rst_n) act_valid_i |-> act_core_i == next_core);

  a_log_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_rsp_valid_i |-> log_rsp_i.tag < TAG_VOLT + CONV_TAG_W'(NCL));

  // The schedule has no stall, so the high-priority port must take every request
  a_request_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) lns_req_valid_o |-> lns_req_ready_i);

  a_no_result_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) result_hit |-> active);

  a_no_sum_during_volt :
  assert property (@(posedge clk) disable iff (!rst_n) !(act_valid_i && volt_issue));

  a_volt_done_before_run :
  assert property (@(posedge clk) disable iff (!rst_n) round == RND_LEAD |-> !volt_pending);

  // Log activities are written between runs only
  a_act_write_outside_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_push |-> !(round inside {RND_LEAD, RND_TRAIL}));

  a_late_sum_window_exponent :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_req_valid_o && (epoch_cycle_i inside {[1 : 3]}) |-> log_req_o.exponent == window_exponent);

  a_window_exponent_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_last_i |=> window_exponent == $past(
      cfg_i.act_exponent
  ));
`endif

endmodule
