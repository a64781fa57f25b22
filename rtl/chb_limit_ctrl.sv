// ============================================================================
// chb_limit_ctrl.sv : power limit and frequency law controller
// ============================================================================

module chb_limit_ctrl
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                                                  clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                  rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  chb_limit_cfg_t                                        cfg_i,
  input  logic                                                  manual_i,
  input  logic              [EPOCH_CYCLE_W-1:0]                 epoch_cycle_i,
  input  logic                                                  epoch_last_i,

  input  logic                                                  power_valid_i,
  input  logic              [CFG.num_clusters-1:0][LNS_W-1:0]   cluster_power_i,
  input  logic              [LNS_W-1:0]                         die_power_i,
  input  logic              [CFG.num_clusters-1:0][LNS_W-1:0]   cluster_log_v_i,
  input  logic              [CFG.num_clusters-1:0]              hot_i,
  input  logic              [CFG.num_clusters-1:0]              critical_i,
  input  logic                                                  ext_active_i,
  input  logic              [CFG.num_clusters-1:0]              fault_i,

  output logic                                                  lns_req_valid_o,
  input  logic                                                  lns_req_ready_i,
  output chb_lns_req_t                                          lns_req_o,
  input  logic                                                  lns_rsp_valid_i,
  // Overflow and underflow are counted by the register block
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_lns_rsp_t                                          lns_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic                                                  alog_req_valid_o,
  input  logic                                                  alog_req_ready_i,
  output chb_alog_req_t                                         alog_req_o,
  input  logic                                                  alog_rsp_valid_i,
  // The ratio needs neither the low fraction bits nor the sign
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_alog_rsp_t                                         alog_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic                                                  target_valid_o,
  output logic              [CFG.num_clusters-1:0][RATIO_W-1:0] target_ratio_o,
  output chb_limit_status_t                                     status_o
);

  localparam int unsigned NCL = CFG.num_clusters;

  typedef logic signed [LNS_LOG_W-1:0] log_t;

  // Extended word: LNS word and six more fraction bits of its log
  typedef struct packed {
    chb_lns_t             word;
    logic [LNS_EXT_W-1:0] ext;
  } ext_word_t;

  // ==========================================================================
  // Constants
  // ==========================================================================
  // Integer part from the leading one, fraction bits by repeated squaring
  function automatic log_t log2_q10(input int unsigned value);
    int unsigned     exponent;
    longint unsigned mantissa;
    log_t            result;
    exponent = 0;
    while ((value >> (exponent + 1)) != 0) begin
      exponent++;
    end
    mantissa = (longint'(value) << 30) >> exponent;
    result   = log_t'(exponent << LNS_FRAC_W);
    for (int bit_index = LNS_FRAC_W - 1; bit_index >= 0; bit_index--) begin
      mantissa = (mantissa * mantissa) >> 30;
      if (mantissa >= (longint'(2) << 30)) begin
        mantissa = mantissa >> 1;
        result   = result | log_t'(1 << bit_index);
      end
    end
    return result;
  endfunction

  localparam log_t LOG_F_BOOT = log2_q10(CFG.boot_ratio);

  // Destinations carried in the upper four tag bits
  localparam logic [3:0] DST_DECAY   = 4'd0;
  localparam logic [3:0] DST_CAP     = 4'd1;
  localparam logic [3:0] DST_AVERAGE = 4'd2;
  localparam logic [3:0] DST_ERROR   = 4'd3;
  localparam logic [3:0] DST_BUDGET  = 4'd4;
  localparam logic [3:0] DST_SHARE   = 4'd5;
  localparam logic [3:0] DST_TERM    = 4'd6;
  localparam logic [3:0] DST_WEIGHT  = 4'd7;
  localparam logic [3:0] DST_TEMP    = 4'd8;
  localparam logic [3:0] DST_RATIO   = 4'd9;
  localparam logic [3:0] DST_GRANT   = 4'd10;
  localparam logic [3:0] DST_GAIN    = 4'd11;

  typedef enum logic [4:0] {
    PH_IDLE,
    PH_DECAY,
    PH_CAP,
    PH_AVERAGE,
    PH_ERROR,
    PH_BUDGET,
    PH_SHARE,
    PH_TERM,
    PH_WEIGHT1,
    PH_POOL1,
    PH_WEIGHT2,
    PH_POOL2,
    PH_WEIGHT3,
    PH_POOL3,
    PH_RATIO,
    PH_EXTRA,
    PH_GRANT,
    PH_STEP,
    PH_GAIN,
    PH_ANTILOG,
    PH_POST
  } phase_e;

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic logic greater(input chb_lns_t lhs, input chb_lns_t rhs);
    return !lhs.zero && !lhs.sign && (rhs.zero || rhs.sign || (lhs.log_mag > rhs.log_mag));
  endfunction

  // Half-up rounding of the extension, saturating at the largest log
  function automatic chb_lns_t round_word(input ext_word_t value);
    chb_lns_t result;
    result = value.word;
    if (value.ext[LNS_EXT_W-1] && (value.word.log_mag != LNS_LOG_MAX)) begin
      result.log_mag = value.word.log_mag + 1'b1;
    end
    return result;
  endfunction

  function automatic log_t min_log(input log_t lhs, input log_t rhs);
    return (rhs < lhs) ? rhs : lhs;
  endfunction

  // ==========================================================================
  // Run control
  // ==========================================================================
  phase_e           phase;
  logic             fresh;
  logic             active;
  logic             run_start;
  logic             post;
  logic             overrun_q;
  logic             loaded;
  logic             manual_q;
  logic             ext_q;
  logic   [NCL-1:0] hot_q;
  logic   [NCL-1:0] safe_q;

  assign run_start = (epoch_cycle_i == '0) && fresh && cfg_i.enable && !active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh     <= 1'b0;
      active    <= 1'b0;
      overrun_q <= 1'b0;
      manual_q  <= 1'b0;
      ext_q     <= 1'b0;
      hot_q     <= '0;
      safe_q    <= '0;
    end else begin
      if (epoch_last_i) begin
        fresh <= power_valid_i;
      end

      if (run_start) begin
        active   <= 1'b1;
        manual_q <= manual_i;
        ext_q    <= ext_active_i;
        hot_q    <= hot_i;
        safe_q   <= critical_i | fault_i;
      end else if (post) begin
        active <= 1'b0;
      end

      overrun_q <= epoch_last_i && active;
    end
  end

  // ==========================================================================
  // Program sequencer
  // ==========================================================================
  logic         advance;
  logic         form;
  logic         form_lns;
  logic         form_alog;
  logic   [2:0] index;
  logic   [3:0] gap;
  logic   [2:0] index_last;
  phase_e       phase_next;
  logic   [3:0] gap_next;
  logic   [3:0] alog_count;

  assign advance   = (!lns_req_valid_o || lns_req_ready_i)
                     && (!alog_req_valid_o || alog_req_ready_i);
  assign form      = advance && (gap == '0) && (phase inside {[PH_DECAY : PH_ANTILOG]});
  assign form_lns  = form && (phase != PH_ANTILOG);
  assign form_alog = form && (phase == PH_ANTILOG);

  // Items per phase and the gap in front of the next phase
  always_comb begin
    index_last = 3'(NCL - 1);
    phase_next = PH_IDLE;
    gap_next   = '0;
    unique case (phase)
      PH_DECAY: begin
        index_last = 3'd3;
        phase_next = PH_CAP;
      end
      PH_CAP: begin
        phase_next = PH_AVERAGE;
      end
      PH_AVERAGE: begin
        index_last = 3'd1;
        phase_next = PH_ERROR;
        gap_next   = 4'd8;
      end
      PH_ERROR: begin
        index_last = 3'd3;
        phase_next = PH_BUDGET;
        gap_next   = 4'd7;
      end
      PH_BUDGET: begin
        index_last = 3'd0;
        phase_next = PH_SHARE;
        gap_next   = 4'd9;
      end
      PH_SHARE: begin
        phase_next = PH_TERM;
        gap_next   = 4'd2;
      end
      PH_TERM: begin
        phase_next = PH_WEIGHT1;
      end
      PH_WEIGHT1: begin
        index_last = 3'd3;
        phase_next = PH_POOL1;
        gap_next   = 4'd4;
      end
      PH_POOL1: begin
        index_last = 3'd3;
        phase_next = PH_WEIGHT2;
      end
      PH_WEIGHT2: begin
        index_last = 3'd1;
        phase_next = PH_POOL2;
        gap_next   = 4'd7;
      end
      PH_POOL2: begin
        index_last = 3'd1;
        phase_next = PH_WEIGHT3;
      end
      PH_WEIGHT3: begin
        index_last = 3'd0;
        phase_next = PH_POOL3;
        gap_next   = 4'd8;
      end
      PH_POOL3: begin
        index_last = 3'd0;
        phase_next = PH_RATIO;
        gap_next   = 4'd9;
      end
      PH_RATIO: begin
        index_last = 3'd0;
        phase_next = PH_EXTRA;
        gap_next   = 4'd9;
      end
      PH_EXTRA: begin
        phase_next = PH_GRANT;
        gap_next   = 4'd2;
      end
      PH_GRANT: begin
        phase_next = PH_STEP;
        gap_next   = 4'd2;
      end
      PH_STEP: begin
        phase_next = PH_GAIN;
        gap_next   = 4'd2;
      end
      PH_GAIN: begin
        phase_next = PH_ANTILOG;
        gap_next   = 4'd2;
      end
      PH_ANTILOG: begin
        phase_next = PH_POST;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PH_IDLE;
      index <= '0;
      gap   <= '0;
    end else if (run_start) begin
      phase <= PH_DECAY;
      index <= '0;
      gap   <= '0;
    end else if (post) begin
      phase <= PH_IDLE;
    end else if (advance && gap != '0) begin
      gap <= gap - 1'b1;
    end else if (form) begin
      if (index != index_last) begin
        index <= index + 1'b1;
      end else begin
        index <= '0;
        phase <= phase_next;
        gap   <= gap_next;
      end
    end
  end

  // ==========================================================================
  // Working registers
  // ==========================================================================
  ext_word_t    [    1:0] average;
  ext_word_t    [    3:0] decay;
  chb_lns_t     [    1:0] error;
  chb_lns_t     [    1:0] headroom;
  chb_lns_t               budget;
  chb_lns_t               ratio;
  chb_lns_t     [NCL-1:0] cap;
  chb_lns_t     [NCL-1:0] share;
  chb_lns_t     [NCL-1:0] temp;
  chb_lns_t     [    3:0] weight_sum;
  log_t         [NCL-1:0] log_f;
  logic         [NCL-1:0] clamped;
  logic         [NCL-1:0] current_limited;
  logic         [    1:0] exceeded;

  // ==========================================================================
  // Request forming
  // ==========================================================================
  chb_lns_req_t           request;
  chb_lns_t               error_min;
  chb_lns_t               weight_even;
  chb_lns_t               weight_odd;
  logic                   window;

  assign window = index[0];

  always_comb begin
    if (error[0].zero) begin
      error_min = error[0];
    end else if (error[1].zero) begin
      error_min = error[1];
    end else if (error[1].log_mag < error[0].log_mag) begin
      error_min = error[1];
    end else begin
      error_min = error[0];
    end
  end

  assign weight_even = clamped[{index[1:0], 1'b0}] ? LNS_ZERO
                                                  : chb_lns_t'(cfg_i.weight[{index[1:0], 1'b0}]);
  assign weight_odd  = clamped[{index[1:0], 1'b1}] ? LNS_ZERO
                                                  : chb_lns_t'(cfg_i.weight[{index[1:0], 1'b1}]);

  always_comb begin
    request     = '0;
    request.src = LNS_SRC_LIMIT;
    request.op  = LNS_OP_ADD;
    request.b   = LNS_ZERO;
    unique case (phase)
      PH_DECAY: begin
        request.op  = LNS_OP_MUL;
        request.tag = {DST_DECAY, index};
        if (!index[0]) begin
          request.ext   = 1'b1;
          request.a     = average[index[1]].word;
          request.a_ext = average[index[1]].ext;
          request.b     = cfg_i.log_keep[index[1]];
        end else begin
          request.a = cfg_i.log_alpha[index[1]];
          request.b = die_power_i;
        end
      end
      PH_CAP: begin
        request.op  = LNS_OP_MUL;
        request.a   = cfg_i.current_max;
        request.b   = cluster_log_v_i[index];
        request.tag = {DST_CAP, index};
      end
      PH_AVERAGE: begin
        request.ext   = 1'b1;
        request.a     = decay[{window, 1'b0}].word;
        request.a_ext = decay[{window, 1'b0}].ext;
        request.b     = decay[{window, 1'b1}].word;
        request.tag   = {DST_AVERAGE, index};
      end
      PH_ERROR: begin
        request.op  = index[1] ? LNS_OP_SUB : LNS_OP_DIV;
        request.a   = cfg_i.limit[window];
        request.b   = round_word(average[window]);
        request.tag = {DST_ERROR, index};
      end
      PH_BUDGET: begin
        request.op  = LNS_OP_MUL;
        request.a   = die_power_i;
        request.b   = error_min;
        request.tag = {DST_BUDGET, index};
      end
      PH_SHARE: begin
        request.op  = LNS_OP_MUL;
        request.a   = cfg_i.weight[index];
        request.b   = budget;
        request.tag = {DST_SHARE, index};
      end
      PH_TERM: begin
        request.op  = LNS_OP_SUB;
        request.a   = share[index];
        request.b   = cluster_power_i[index];
        request.tag = {DST_TERM, index};
      end
      PH_WEIGHT1: begin
        request.a   = weight_even;
        request.b   = weight_odd;
        request.tag = {DST_WEIGHT, index};
      end
      PH_POOL1: begin
        request.a   = temp[{index[1:0], 1'b0}];
        request.b   = temp[{index[1:0], 1'b1}];
        request.tag = {DST_TEMP, index[1:0], 1'b0};
      end
      PH_WEIGHT2: begin
        request.a   = weight_sum[{index[0], 1'b0}];
        request.b   = weight_sum[{index[0], 1'b1}];
        request.tag = {DST_WEIGHT, 1'b0, index[0], 1'b0};
      end
      PH_POOL2: begin
        request.a   = temp[{index[0], 2'b00}];
        request.b   = temp[{index[0], 2'b10}];
        request.tag = {DST_TEMP, index[0], 2'b00};
      end
      PH_WEIGHT3: begin
        request.a   = weight_sum[0];
        request.b   = weight_sum[2];
        request.tag = {DST_WEIGHT, 3'd0};
      end
      PH_POOL3: begin
        request.a   = temp[0];
        request.b   = temp[4];
        request.tag = {DST_TEMP, 3'd0};
      end
      PH_RATIO: begin
        request.op  = LNS_OP_DIV;
        request.a   = temp[0];
        request.b   = weight_sum[0];
        request.tag = {DST_RATIO, 3'd0};
      end
      PH_EXTRA: begin
        request.op  = LNS_OP_MUL;
        request.a   = clamped[index] ? LNS_ZERO : ratio;
        request.b   = cfg_i.weight[index];
        request.tag = {DST_TEMP, index};
      end
      PH_GRANT: begin
        request.a   = share[index];
        request.b   = temp[index];
        request.tag = {DST_GRANT, index};
      end
      PH_STEP: begin
        request.op  = LNS_OP_DIV;
        request.a   = share[index];
        request.b   = cluster_power_i[index];
        request.tag = {DST_TEMP, index};
      end
      PH_GAIN: begin
        request.op    = LNS_OP_SCALE;
        request.a     = temp[index];
        request.coef  = cfg_i.gain_coef;
        request.shift = cfg_i.gain_shift;
        request.tag   = {DST_GAIN, index};
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lns_req_valid_o  <= 1'b0;
      alog_req_valid_o <= 1'b0;
    end else if (advance) begin
      lns_req_valid_o  <= form_lns;
      alog_req_valid_o <= form_alog;
    end
  end

  logic request_clk;

  chb_clock_gate u_gate_request (
      .clk      (clk),
      .en_i     (form),
      .test_en_i(1'b0),
      .clk_o    (request_clk)
  );

  // Both payloads load on every formed item; only the port whose valid rises uses its own
  always_ff @(posedge request_clk) begin
    lns_req_o        <= request;
    alog_req_o.src   <= ALOG_SRC_LIMIT;
    alog_req_o.tag   <= CONV_TAG_W'(index);
    alog_req_o.value <= '{zero: 1'b0, sign: 1'b0, log_mag: log_f[index]};
  end

  // ==========================================================================
  // Result decode
  // ==========================================================================
  logic            result_hit;
  logic      [3:0] result_dest;
  logic      [2:0] result_index;
  chb_lns_t        result;
  ext_word_t       result_ext;
  chb_lns_t        result_power;
  chb_lns_t        result_cap;

  assign result_hit   = lns_rsp_valid_i && (lns_rsp_i.src == LNS_SRC_LIMIT);
  assign result_dest  = lns_rsp_i.tag[6:3];
  assign result_index = lns_rsp_i.tag[2:0];
  assign result       = lns_rsp_i.res;
  assign result_ext   = '{word: lns_rsp_i.res, ext: lns_rsp_i.res_ext};
  assign result_power = cluster_power_i[result_index];
  assign result_cap   = cap[result_index];

  function automatic logic hit(input logic [3:0] dest);
    return result_hit && (result_dest == dest);
  endfunction

  // ==========================================================================
  // Clamps of the cluster being written back
  // ==========================================================================
  log_t lower;
  log_t upper;
  log_t log_f_now;

  assign log_f_now = log_f[result_index];
  assign lower     = log_t'(cfg_i.log_f_min);

  always_comb begin
    upper = log_t'(cfg_i.log_f_max);
    if (hot_q[result_index]) begin
      upper = min_log(upper, log_t'(cfg_i.log_f_hot));
    end
    if (ext_q) begin
      upper = min_log(upper, log_t'(cfg_i.log_f_ext));
    end
    if (safe_q[result_index]) begin
      upper = min_log(upper, log_t'(cfg_i.log_f_safe));
    end
  end

  // ==========================================================================
  // Frequency law
  // ==========================================================================
  logic signed [LNS_LOG_W:0] law_sum;
  log_t                      law_target;
  log_t                      law_clamped;
  log_t                      law_step;

  assign law_step = result.zero ? '0 : result.log_mag;
  assign law_sum  = {log_f_now[LNS_LOG_W-1], log_f_now} + {law_step[LNS_LOG_W-1], law_step};

  always_comb begin
    if (cluster_power_i[result_index][LNS_W-1]) begin
      law_target = log_f_now;
    end else if (share[result_index].zero || share[result_index].sign) begin
      law_target = lower;
    end else if (law_sum > (LNS_LOG_W + 1)'(signed'(LNS_LOG_MAX))) begin
      law_target = LNS_LOG_MAX;
    end else if (law_sum < (LNS_LOG_W + 1)'(signed'(LNS_LOG_MIN))) begin
      law_target = LNS_LOG_MIN;
    end else begin
      law_target = log_t'(law_sum);
    end

    law_clamped = (law_target < lower) ? lower : law_target;
    law_clamped = (law_clamped > upper) ? upper : law_clamped;
  end

  // ==========================================================================
  // Result registers
  // ==========================================================================
  // Flags use hold muxes and the word banks are gated. Working words are written before a
  // run reads them, so only the averages, headroom and log frequencies are reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded          <= 1'b0;
      clamped         <= '0;
      current_limited <= '0;
      exceeded        <= '0;
    end else begin
      if (!cfg_i.enable) begin
        loaded <= 1'b0;
      end else if (hit(DST_AVERAGE) && result_index[0]) begin
        loaded <= 1'b1;
      end

      if (hit(DST_CAP)) begin
        current_limited[result_index] <= greater(result_power, result);
      end

      if (hit(DST_SHARE)) begin
        clamped[result_index] <= manual_q || current_limited[result_index] || (log_f_now >= upper)
                                 || ((log_f_now <= lower) && greater(result_power, result));
      end else if (hit(DST_GRANT) && greater(result, result_cap)) begin
        clamped[result_index] <= 1'b1;
      end

      if (hit(DST_ERROR) && result_index[1]) begin
        exceeded[result_index[0]] <= result.sign && !result.zero;
      end
    end
  end

  for (genvar w = 0; w < 2; w++) begin : g_window
    logic      average_clk;
    logic      headroom_clk;
    logic      error_clk;
    ext_word_t average_entry;
    chb_lns_t  headroom_entry;
    chb_lns_t  error_entry;

    chb_clock_gate u_gate_average (
        .clk      (clk),
        .en_i     (hit(DST_AVERAGE) && result_index[0] == 1'(w)),
        .test_en_i(1'b0),
        .clk_o    (average_clk)
    );

    chb_clock_gate u_gate_headroom (
        .clk      (clk),
        .en_i     (hit(DST_ERROR) && result_index == 3'(2 + w)),
        .test_en_i(1'b0),
        .clk_o    (headroom_clk)
    );

    chb_clock_gate u_gate_error (
        .clk      (clk),
        .en_i     (hit(DST_ERROR) && result_index == 3'(w)),
        .test_en_i(1'b0),
        .clk_o    (error_clk)
    );

    always_ff @(posedge average_clk or negedge rst_n) begin
      if (!rst_n) begin
        average_entry <= '{word: LNS_ZERO, ext: '0};
      end else if (loaded) begin
        average_entry <= result_ext;
      end else begin
        average_entry <= '{word: chb_lns_t'(die_power_i), ext: '0};
      end
    end

    always_ff @(posedge headroom_clk or negedge rst_n) begin
      if (!rst_n) begin
        headroom_entry <= LNS_ZERO;
      end else begin
        headroom_entry <= result;
      end
    end

    always_ff @(posedge error_clk) begin
      error_entry <= result;
    end

    assign average[w]  = average_entry;
    assign headroom[w] = headroom_entry;
    assign error[w]    = error_entry;
  end

  for (genvar i = 0; i < 4; i++) begin : g_pair
    logic      decay_clk;
    logic      weight_clk;
    ext_word_t decay_entry;
    chb_lns_t  weight_entry;

    chb_clock_gate u_gate_decay (
        .clk      (clk),
        .en_i     (hit(DST_DECAY) && result_index == 3'(i)),
        .test_en_i(1'b0),
        .clk_o    (decay_clk)
    );

    chb_clock_gate u_gate_weight (
        .clk      (clk),
        .en_i     (hit(DST_WEIGHT) && result_index == 3'(i)),
        .test_en_i(1'b0),
        .clk_o    (weight_clk)
    );

    always_ff @(posedge decay_clk) begin
      decay_entry <= result_ext;
    end

    always_ff @(posedge weight_clk) begin
      weight_entry <= result;
    end

    assign decay[i]      = decay_entry;
    assign weight_sum[i] = weight_entry;
  end

  logic budget_clk;
  logic ratio_clk;

  chb_clock_gate u_gate_budget (
      .clk      (clk),
      .en_i     (hit(DST_BUDGET)),
      .test_en_i(1'b0),
      .clk_o    (budget_clk)
  );

  chb_clock_gate u_gate_ratio (
      .clk      (clk),
      .en_i     (hit(DST_RATIO)),
      .test_en_i(1'b0),
      .clk_o    (ratio_clk)
  );

  always_ff @(posedge budget_clk) begin
    budget <= result;
  end

  always_ff @(posedge ratio_clk) begin
    ratio <= result;
  end

  // The current cap replaces a larger budget, and unclamped clusters give nothing to the pool
  chb_lns_t share_data;
  chb_lns_t temp_data;

  assign share_data = (result_dest == DST_GRANT && greater(result, result_cap)) ? result_cap
                                                                               : result;
  assign temp_data  = (result_dest == DST_TERM && !clamped[result_index]) ? LNS_ZERO : result;

  for (genvar c = 0; c < NCL; c++) begin : g_cluster
    logic     selected;
    logic     cap_clk;
    logic     share_clk;
    logic     temp_clk;
    logic     log_f_clk;
    chb_lns_t cap_entry;
    chb_lns_t share_entry;
    chb_lns_t temp_entry;
    log_t     log_f_entry;

    assign selected = (result_index == 3'(c));

    chb_clock_gate u_gate_cap (
        .clk      (clk),
        .en_i     (hit(DST_CAP) && selected),
        .test_en_i(1'b0),
        .clk_o    (cap_clk)
    );

    chb_clock_gate u_gate_share (
        .clk      (clk),
        .en_i     ((hit(DST_SHARE) || hit(DST_GRANT)) && selected),
        .test_en_i(1'b0),
        .clk_o    (share_clk)
    );

    chb_clock_gate u_gate_temp (
        .clk      (clk),
        .en_i     ((hit(DST_TERM) || hit(DST_TEMP)) && selected),
        .test_en_i(1'b0),
        .clk_o    (temp_clk)
    );

    chb_clock_gate u_gate_log_f (
        .clk      (clk),
        .en_i     (hit(DST_GAIN) && selected && !manual_q),
        .test_en_i(1'b0),
        .clk_o    (log_f_clk)
    );

    always_ff @(posedge cap_clk) begin
      cap_entry <= result;
    end

    always_ff @(posedge share_clk) begin
      share_entry <= share_data;
    end

    always_ff @(posedge temp_clk) begin
      temp_entry <= temp_data;
    end

    always_ff @(posedge log_f_clk or negedge rst_n) begin
      if (!rst_n) begin
        log_f_entry <= LOG_F_BOOT;
      end else begin
        log_f_entry <= law_clamped;
      end
    end

    assign cap[c]   = cap_entry;
    assign share[c] = share_entry;
    assign temp[c]  = temp_entry;
    assign log_f[c] = log_f_entry;
  end

  // ==========================================================================
  // Antilog results and posting
  // ==========================================================================
  logic [        RATIO_W:0] rounded;
  logic                     ratio_high;
  logic [      RATIO_W-1:0] ratio_next;
  logic                     alog_hit;
  logic [EPOCH_CYCLE_W-1:0] finish_cycle_q;
  logic [              1:0] exceeded_last;
  logic                     exceeded_rise_q;

  assign alog_hit = alog_rsp_valid_i && (alog_rsp_i.src == ALOG_SRC_LIMIT);
  assign rounded    = {1'b0, alog_rsp_i.res[ALOG_FRAC_W+:RATIO_W]}
                      + (RATIO_W + 1)'(alog_rsp_i.res[ALOG_FRAC_W-1]);
  assign ratio_high = (alog_rsp_i.res[ALOG_OUT_W-1:ALOG_FRAC_W+RATIO_W] != '0) || rounded[RATIO_W];
  assign ratio_next = ratio_high ? '1 : rounded[RATIO_W-1:0];
  assign post       = alog_hit && (alog_count == 4'(NCL - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_ratio_o  <= {NCL{RATIO_W'(CFG.boot_ratio)}};
      target_valid_o  <= 1'b0;
      alog_count      <= '0;
      finish_cycle_q  <= '0;
      exceeded_last   <= '0;
      exceeded_rise_q <= 1'b0;
    end else begin
      if (alog_hit) begin
        target_ratio_o[alog_rsp_i.tag[2:0]] <= ratio_next;
      end

      if (run_start) begin
        alog_count <= '0;
      end else if (alog_hit) begin
        alog_count <= alog_count + 1'b1;
      end

      target_valid_o <= post;
      if (post) begin
        finish_cycle_q <= epoch_cycle_i;
      end

      exceeded_last   <= exceeded;
      exceeded_rise_q <= |(exceeded & ~exceeded_last);
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign status_o.average         = average;
  assign status_o.headroom        = headroom;
  assign status_o.exceeded        = exceeded;
  assign status_o.log_f           = log_f;
  assign status_o.clamped         = clamped;
  assign status_o.current_limited = current_limited;
  assign status_o.finish_cycle    = finish_cycle_q;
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

  a_lns_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lns_req_valid_o && !lns_req_ready_i |=> lns_req_valid_o && $stable(
      lns_req_o
  ));

  a_alog_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    alog_req_valid_o && !alog_req_ready_i |=> alog_req_valid_o && $stable(
      alog_req_o
  ));

  a_result_only_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) (result_hit || alog_hit) |-> active);

  a_known_destination :
  assert property (@(posedge clk) disable iff (!rst_n) result_hit |-> result_dest <= DST_GAIN);

  a_one_port_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(lns_req_valid_o && alog_req_valid_o));

  a_post_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) target_valid_o |=> !target_valid_o);
`endif

endmodule
