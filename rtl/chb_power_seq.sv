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
  input logic [   CFG.num_cores-1:0][  VCODE_W-1:0] core_vcode_i,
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

  localparam logic [EPOCH_CYCLE_W-1:0] FIRST_FETCH = EPOCH_CYCLE_W'(12);
  localparam logic [EPOCH_CYCLE_W-1:0] WINDOW_LATE_END = EPOCH_CYCLE_W'(3);

  // Store words, per cluster or per die tree node
  localparam logic [4:0] WORD_CLUSTER = 5'd0;
  localparam logic [4:0] WORD_LEAK = 5'd8;
  localparam logic [4:0] WORD_EVEN = 5'd8;
  localparam logic [4:0] WORD_ODD = 5'd16;
  localparam logic [4:0] WORD_SOURCE = 5'd24;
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
    RND_LEAK,
    RND_CORE,
    RND_PAIR,
    RND_DIVIDE,
    RND_QUAD,
    RND_CURRENT,
    RND_RAIL,
    RND_DIE1,
    RND_DIE2,
    RND_DIE3,
    RND_DRAIN
  } round_e;

  // LNS tag: {power, store, word}. A cluster power also goes to a store, the die power does not.
  typedef struct packed {
    logic       power;
    logic       store;
    logic [4:0] word;
  } result_tag_t;

  function automatic logic [LNS_TAG_W-1:0] store_tag(input logic store, input logic [4:0] word);
    return {1'b0, store, word};
  endfunction

  function automatic chb_lns_t raw_code(input logic [THERMAL_W-1:0] code);
    return '{zero: 1'b0, sign: 1'b0, log_mag: LNS_LOG_W'(code)};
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
  // Conversions
  // ==========================================================================
  logic               act_push;
  logic               core_push;
  logic               rail_push;
  logic [        1:0] high_core;
  logic [VCODE_W-1:0] high_code;
  logic               high_core_pop;
  logic               volt_busy;

  chb_power_conv #(
    .CFG(CFG)
  ) u_conv (
    .clk            (clk),
    .rst_n          (rst_n),
    .act_exponent_i (cfg_i.act_exponent),
    .volt_offset_i  (cfg_i.volt_offset),
    .volt_exponent_i(cfg_i.volt_exponent),
    .window_late_i  (epoch_cycle_i < WINDOW_LATE_END),
    .epoch_last_i   (epoch_last_i),
    .run_start_i    (run_start),
    .act_valid_i    (act_valid_i),
    .act_core_i     (act_core_i),
    .act_sum_i      (act_sum_i),
    .vcode_i        (vcode_i),
    .core_vcode_i   (core_vcode_i),
    .log_req_valid_o(log_req_valid_o),
    .log_req_o      (log_req_o),
    .log_rsp_valid_i(log_rsp_valid_i),
    .log_rsp_tag_i  (log_rsp_i.tag),
    .act_push_o     (act_push),
    .core_push_o    (core_push),
    .rail_push_o    (rail_push),
    .high_core_pop_i(high_core_pop),
    .high_core_o    (high_core),
    .high_code_o    (high_code),
    .volt_busy_o    (volt_busy)
  );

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

  assign fetch         = (gap == '0) && (round inside {[RND_SOURCE : RND_DIE3]});

  assign high_core_pop = fetch && (round == RND_DIVIDE);

  // Shape of each round and the idle gap in front of the next one
  always_comb begin
    slot_last    = '0;
    cluster_last = 3'(NCL - 1);
    round_next   = RND_IDLE;
    gap_next     = '0;
    unique case (round)
      RND_SOURCE: round_next = RND_FACTOR;
      RND_FACTOR: begin
        slot_last  = 3'd4;
        round_next = RND_LEAK;
      end
      RND_LEAK: begin
        round_next = RND_CORE;
        gap_next   = 4'd2;
      end
      RND_CORE: begin
        slot_last  = 3'd4;
        round_next = RND_PAIR;
      end
      RND_PAIR: begin
        slot_last  = 3'd1;
        round_next = RND_DIVIDE;
      end
      RND_DIVIDE: round_next = RND_QUAD;
      RND_QUAD: begin
        round_next = RND_CURRENT;
        gap_next   = 4'd2;
      end
      RND_CURRENT: begin
        round_next = RND_RAIL;
        gap_next   = 4'd2;
      end
      RND_RAIL: begin
        round_next = RND_DIE1;
        gap_next   = 4'd6;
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
      default:    ;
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
      if (epoch_cycle_i == FIRST_FETCH - 1'b1) begin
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
  logic        result_hit;
  result_tag_t result_tag;
  logic        stored;
  logic        power_hit;
  logic        a_write;
  logic        b_write;

  assign result_hit = lns_rsp_valid_i && (lns_rsp_i.src == LNS_SRC_POWER);
  assign result_tag = result_tag_t'(lns_rsp_i.tag);
  assign die_done   = result_hit && result_tag.power && !result_tag.word[4];
  assign power_hit  = result_hit && result_tag.power && result_tag.word[4];
  assign stored     = result_hit && !die_done;
  assign a_write    = stored && (result_tag.store == STORE_A);
  assign b_write    = stored && (result_tag.store == STORE_B);

  // ==========================================================================
  // Fetch
  // ==========================================================================
  // Operand A is read from store A, operand B from store B and a core word from the activity
  // store, so a request reads each register file at most once. Lane is the core of the
  // cluster in the core slots 1 to 4.
  logic       a_fetch;
  logic [4:0] a_fetch_word;
  logic       b_fetch;
  logic [4:0] b_fetch_word;
  logic       act_fetch;
  logic [4:0] act_fetch_word;
  logic [1:0] lane;
  logic [4:0] even_word;
  logic [4:0] odd_word;
  logic [1:0] pair;

  assign lane      = 2'(slot - 3'd1);
  assign even_word = WORD_EVEN + 5'({cluster, lane[1]});
  assign odd_word  = WORD_ODD + 5'({cluster, lane[1]});
  assign pair      = cluster[1:0];

  always_comb begin
    a_fetch        = 1'b0;
    a_fetch_word   = WORD_EVEN + 5'({cluster, 1'b0});
    b_fetch        = 1'b0;
    b_fetch_word   = WORD_ODD + 5'({cluster, 1'b1});
    act_fetch      = 1'b0;
    act_fetch_word = {cluster, lane};
    set_read_o     = 1'b0;
    set_addr_o     = PSET_LOG_C;
    unique case (round)
      RND_FACTOR: begin
        act_fetch  = 1'b1;
        set_read_o = (slot != 3'd0);
        if (slot == 3'd0) begin
          act_fetch_word = {cluster, 2'd3};
        end
      end
      RND_LEAK: begin
        a_fetch      = 1'b1;
        a_fetch_word = WORD_CLUSTER + 5'(cluster);
        set_read_o   = 1'b1;
        set_addr_o   = PSET_LEAK_A;
      end
      RND_CORE: begin
        if (slot == 3'd0) begin
          a_fetch      = 1'b1;
          a_fetch_word = WORD_SOURCE + 5'(cluster);
          b_fetch      = 1'b1;
          b_fetch_word = WORD_LEAK + 5'(cluster);
        end else begin
          act_fetch    = 1'b1;
          a_fetch      = !lane[0];
          a_fetch_word = even_word;
          b_fetch      = lane[0];
          b_fetch_word = odd_word;
        end
      end
      RND_PAIR: begin
        a_fetch      = 1'b1;
        a_fetch_word = WORD_EVEN + 5'({cluster, slot[0]});
        b_fetch      = 1'b1;
        b_fetch_word = WORD_ODD + 5'({cluster, slot[0]});
      end
      RND_DIVIDE: begin
        a_fetch        = 1'b1;
        a_fetch_word   = WORD_CLUSTER + 5'(cluster);
        act_fetch      = 1'b1;
        act_fetch_word = {cluster, high_core};
      end
      RND_QUAD: begin
        a_fetch = 1'b1;
        b_fetch = 1'b1;
      end
      RND_CURRENT: begin
        a_fetch      = 1'b1;
        b_fetch      = 1'b1;
        b_fetch_word = WORD_LEAK + 5'(cluster);
      end
      RND_RAIL: begin
        a_fetch      = 1'b1;
        b_fetch      = 1'b1;
        b_fetch_word = WORD_CLUSTER + 5'(cluster);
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
  logic                   form;
  round_e                 form_round;
  logic     [        2:0] form_cluster;
  logic     [        2:0] form_slot;
  chb_lns_t               a_operand;
  chb_lns_t               b_operand;
  chb_lns_t               act_operand;
  chb_lns_t               core_operand;
  logic     [VCODE_W-1:0] stored_high_code;
  chb_lns_t [    NCL-1:0] power_q;
  chb_lns_t               result_q;

  chb_power_store #(
    .CFG(CFG)
  ) u_store (
    .clk           (clk),
    .rst_n         (rst_n),
    .act_write_i   (act_push),
    .core_write_i  (core_push),
    .rail_write_i  (rail_push),
    .log_index_i   (log_rsp_i.tag[4:0]),
    .high_code_i   (high_code),
    .log_result_i  (log_rsp_i.res),
    .result_valid_i(result_hit),
    .result_i      (lns_rsp_i.res),
    .a_write_i     (a_write),
    .b_write_i     (b_write),
    .write_word_i  (result_tag.word),
    .power_write_i (power_hit),
    .a_fetch_i     (a_fetch),
    .a_word_i      (a_fetch_word),
    .b_fetch_i     (b_fetch),
    .b_word_i      (b_fetch_word),
    .act_fetch_i   (act_fetch),
    .act_core_i    (act_fetch_word),
    .log_v_write_i (form && form_round == RND_RAIL),
    .a_operand_o   (a_operand),
    .b_operand_o   (b_operand),
    .act_operand_o (act_operand),
    .core_operand_o(core_operand),
    .high_code_o   (stored_high_code),
    .power_o       (power_q),
    .result_o      (result_q),
    .log_v_o       (cluster_log_v_o)
  );

  // ==========================================================================
  // Request forming
  // ==========================================================================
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

  chb_lns_t                     setting;
  chb_lns_req_t                 request;
  logic         [          1:0] form_lane;
  logic         [          4:0] form_even_word;
  logic         [          4:0] form_odd_word;
  logic         [          1:0] form_pair;
  logic         [THERMAL_W-1:0] temperature_read;

  assign setting          = chb_lns_t'(set_data_i[LNS_W-1:0]);
  assign form_lane        = 2'(form_slot - 3'd1);
  assign form_even_word   = WORD_EVEN + 5'({form_cluster, form_lane[1]});
  assign form_odd_word    = WORD_ODD + 5'({form_cluster, form_lane[1]});
  assign form_pair        = form_cluster[1:0];
  assign temperature_read = temperature_i[form_cluster];

  always_comb begin
    request     = '0;
    request.src = LNS_SRC_POWER;
    request.op  = LNS_OP_ADD;
    request.a   = a_operand;
    request.b   = b_operand;
    unique case (form_round)
      RND_SOURCE: begin
        request.op    = LNS_OP_SCALE;
        request.a     = raw_code(temperature_read);
        request.b     = LNS_ZERO;
        request.coef  = cfg_i.leak_b_coef;
        request.shift = cfg_i.leak_b_shift;
        request.tag   = store_tag(STORE_A, WORD_CLUSTER + 5'(form_cluster));
      end
      RND_FACTOR: begin
        if (form_slot == 3'd0) begin
          request.op    = LNS_OP_SCALE;
          request.a     = raw_code(THERMAL_W'(stored_high_code));
          request.b     = LNS_ZERO;
          request.coef  = cfg_i.leak_c_coef;
          request.shift = cfg_i.leak_c_shift;
          request.tag   = store_tag(STORE_A, WORD_SOURCE + 5'(form_cluster));
        end else begin
          request.op = LNS_OP_MUL;
          request.a = setting;
          request.b = core_operand;
          request.tag = form_lane[0] ? store_tag(STORE_B, form_odd_word) :
              store_tag(STORE_A, form_even_word);
        end
      end
      RND_LEAK: begin
        request.op  = LNS_OP_MUL;
        request.b   = setting;
        request.tag = store_tag(STORE_B, WORD_LEAK + 5'(form_cluster));
      end
      RND_CORE: begin
        request.op = LNS_OP_MUL;
        if (form_slot == 3'd0) begin
          request.tag = store_tag(STORE_A, WORD_CLUSTER + 5'(form_cluster));
        end else if (form_lane[0]) begin
          request.a   = act_operand;
          request.tag = store_tag(STORE_B, form_odd_word);
        end else begin
          request.b   = act_operand;
          request.tag = store_tag(STORE_A, form_even_word);
        end
      end
      RND_PAIR: begin
        request.tag = form_slot[0] ? store_tag(STORE_B, WORD_ODD + 5'({form_cluster, 1'b1})) :
            store_tag(STORE_A, WORD_EVEN + 5'({form_cluster, 1'b0}));
      end
      RND_DIVIDE: begin
        request.op  = LNS_OP_DIV;
        request.b   = core_operand;
        request.tag = store_tag(STORE_B, WORD_LEAK + 5'(form_cluster));
        // An unpowered cluster divides zero by zero, which gives zero instead of an overflow
        if (core_operand.zero) begin
          request.a = LNS_ZERO;
        end
      end
      RND_QUAD, RND_CURRENT: begin
        request.tag = store_tag(STORE_A, WORD_EVEN + 5'({form_cluster, 1'b0}));
      end
      RND_RAIL: begin
        request.op  = LNS_OP_MUL;
        request.tag = {1'b1, form_cluster[0], WORD_POWER + 5'(form_cluster[2:1])};
      end
      RND_DIE1: request.tag = store_tag(form_pair[0], WORD_PAIR + 5'(form_pair[1]));
      RND_DIE2: request.tag = store_tag(form_pair[0], WORD_HALF);
      RND_DIE3: request.tag = {1'b1, STORE_A, 5'd0};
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
  localparam int unsigned NC = CFG.num_cores;
  localparam int unsigned REQUESTS_PER_RUN = 151;
  localparam int unsigned VOLT_REQUESTS = NCL + NC;
  localparam logic [EPOCH_CYCLE_W-1:0] VOLT_FIRST = EPOCH_CYCLE_W'(4);

  logic        [   4:0] next_core;
  logic        [NC-1:0] core_written;
  int unsigned          requests;
  logic        [   2:0] powers_seen;
  int unsigned          volt_requests;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_core     <= '0;
      core_written  <= '0;
      requests      <= 0;
      powers_seen   <= '0;
      volt_requests <= 0;
    end else begin
      if (act_valid_i) begin
        next_core <= act_core_i + 1'b1;
      end
      if (run_start) begin
        core_written  <= '0;
        requests      <= 0;
        powers_seen   <= '0;
        volt_requests <= 0;
      end else begin
        if (log_req_valid_o && log_req_o.tag[5]) begin
          volt_requests <= volt_requests + 1;
        end
        if (power_hit) begin
          powers_seen <= powers_seen + 1'b1;
        end
        if (core_push) begin
          core_written[log_rsp_i.tag[4:0]] <= 1'b1;
        end
        if (lns_req_valid_o) begin
          requests <= requests + 1;
        end
      end
    end
  end

  initial begin
    assert (NCL == 8 && NC == 32)
    else $error("chb_power_seq: schedule is built for 8 clusters of 4 cores");
  end

  a_sums_in_core_order :
  assert property (@(posedge clk) disable iff (!rst_n) act_valid_i |-> act_core_i == next_core);

  // The schedule has no stall, so the high-priority port must take every request
  a_request_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) lns_req_valid_o |-> lns_req_ready_i);

  // Limit items 1 to 12 take cycles 2 to 13, ahead of the run
  a_first_request_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    lns_req_valid_o && requests == 0 |-> epoch_cycle_i == FIRST_FETCH + EPOCH_CYCLE_W'(2));

  a_no_result_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) result_hit |-> active);

  // The publication queue relies on the cluster powers arriving in cluster order
  a_powers_in_cluster_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    power_hit |-> {result_tag.word[1:0], result_tag.store} == powers_seen);

  a_requests_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) die_done |-> requests == REQUESTS_PER_RUN);

  // A core log or highest code is fetched only after the run has converted it
  a_core_log_converted :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_fetch && (round inside {RND_FACTOR, RND_DIVIDE}) |-> core_written[act_fetch_word]);

  a_volt_done_before_core_round :
  assert property (@(posedge clk) disable iff (!rst_n) round == RND_CORE |-> !volt_busy);

  // Log activities are written between runs only
  a_act_write_outside_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_push |-> !(round inside {[RND_SOURCE : RND_DIVIDE]}));

  // Each code is read in the cycle before its conversion request and each temperature in the
  // cycle that forms its SCALE request
  a_code_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_req_valid_o && log_req_o.tag[5] |-> volt_requests < VOLT_REQUESTS
      && epoch_cycle_i == VOLT_FIRST + EPOCH_CYCLE_W'(volt_requests)
      && int'(log_req_o.tag[4:0]) == (volt_requests < NCL ? volt_requests : volt_requests - NCL));

  a_temperature_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    form && form_round == RND_SOURCE |-> epoch_cycle_i == FIRST_FETCH + 1'b1 + EPOCH_CYCLE_W'(form_cluster));

  // Rail logs reach store B before any result does
  a_rail_before_results :
  assert property (@(posedge clk) disable iff (!rst_n) rail_push |-> !active || !b_write);
`endif

endmodule
