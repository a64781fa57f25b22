// ============================================================================
// chb_limit_ctrl.sv : power limit and frequency law controller
// ============================================================================

module chb_limit_ctrl
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                                                  clk,
  // rst_n also opens the clock gates and is sampled by assertions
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
  input  chb_alog_rsp_t                                         alog_rsp_i,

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
  // Destinations carried in the upper four tag bits
  localparam logic [3:0] DST_DECAY    = 4'd0;
  localparam logic [3:0] DST_CAP      = 4'd1;
  localparam logic [3:0] DST_AVERAGE  = 4'd2;
  localparam logic [3:0] DST_HEADROOM = 4'd3;
  localparam logic [3:0] DST_SHARE    = 4'd4;
  localparam logic [3:0] DST_TERM     = 4'd5;
  localparam logic [3:0] DST_WEIGHT   = 4'd6;
  localparam logic [3:0] DST_TEMP     = 4'd7;
  localparam logic [3:0] DST_GRANT    = 4'd8;
  localparam logic [3:0] DST_GAIN     = 4'd9;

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

  // ==========================================================================
  // Run control
  // ==========================================================================
  phase_e phase;
  logic   fresh;
  logic   active;
  logic   run_start;
  logic   post;
  logic   overrun_q;
  logic   loaded;

  assign run_start = (epoch_cycle_i == '0) && fresh && cfg_i.enable && !active;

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
  logic   [2:0] index;
  logic   [3:0] gap;
  logic   [2:0] index_last;
  phase_e       phase_next;
  logic   [3:0] gap_next;

  assign advance = !lns_req_valid_o || lns_req_ready_i;
  assign form    = advance && (gap == '0) && (phase inside {[PH_DECAY : PH_GAIN]});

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
        gap_next   = 4'd9;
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
  // The temp bank also holds the decay products (0 to 3), the window errors (4, 5) and the
  // die budget (6) early in the run, and weight_sum[1] holds the pool per weight.
  ext_word_t [    1:0]                average;
  chb_lns_t  [    1:0]                headroom;
  logic      [    1:0][LNS_EXT_W-1:0] decay_ext;
  chb_lns_t  [    3:0]                weight_sum;
  chb_lns_t  [NCL-1:0]                cap;
  chb_lns_t  [NCL-1:0]                share;
  chb_lns_t  [NCL-1:0]                temp;
  log_t      [NCL-1:0]                log_f;
  logic      [NCL-1:0]                clamped;
  logic      [NCL-1:0]                current_limited;
  logic      [    1:0]                exceeded;

  chb_lns_t                           ratio;
  chb_lns_t  [    1:0]                error;

  assign ratio    = weight_sum[1];
  assign error[0] = temp[4];
  assign error[1] = temp[5];

  // ==========================================================================
  // Operand reads
  // ==========================================================================
  typedef enum logic [3:0] {
    SRC_ZERO,
    SRC_AVERAGE,
    SRC_ALPHA,
    SRC_KEEP,
    SRC_CURRENT,
    SRC_LIMIT,
    SRC_ROUNDED,
    SRC_DIE,
    SRC_VOLT,
    SRC_TEMP,
    SRC_WEIGHT,
    SRC_WEIGHT_ODD,
    SRC_SHARE,
    SRC_POWER,
    SRC_SUM,
    SRC_RATIO
  } source_e;

  source_e        a_source;
  source_e        b_source;
  logic     [2:0] temp_a_index;
  logic     [2:0] temp_b_index;
  logic     [1:0] sum_a_index;
  logic     [1:0] sum_b_index;
  logic     [2:0] weight_index;
  logic     [2:0] power_index;
  logic     [2:0] result_index;
  logic           window;
  logic           error_long;
  logic           over_limit;
  chb_lns_t       weight_read;
  chb_lns_t       weight_odd;
  chb_lns_t       power_read;

  assign window = index[0];

  // Binding error: a zero error wins, then the smaller log, the short window on a tie
  assign error_long = !error[0].zero && (error[1].zero || (error[1].log_mag < error[0].log_mag));

  // A binding error of zero or below one means the die has to come down. The errors stay in
  // the temp bank until the term results, so the share results can still read them.
  assign over_limit = error_long ? (error[1].zero || error[1].log_mag[LNS_LOG_W-1])
                                 : (error[0].zero || error[0].log_mag[LNS_LOG_W-1]);

  // Operand sources and bank indexes per phase
  always_comb begin
    a_source     = SRC_ZERO;
    b_source     = SRC_ZERO;
    temp_a_index = index;
    temp_b_index = index;
    sum_a_index  = {index[0], 1'b0};
    sum_b_index  = {index[0], 1'b1};
    unique case (phase)
      PH_DECAY: begin
        a_source = index[0] ? SRC_ALPHA : SRC_AVERAGE;
        b_source = index[0] ? SRC_DIE : SRC_KEEP;
      end
      PH_CAP: begin
        a_source = SRC_CURRENT;
        b_source = SRC_VOLT;
      end
      PH_AVERAGE, PH_POOL1: begin
        a_source     = SRC_TEMP;
        b_source     = SRC_TEMP;
        temp_a_index = {index[1:0], 1'b0};
        temp_b_index = {index[1:0], 1'b1};
      end
      PH_ERROR: begin
        a_source = SRC_LIMIT;
        b_source = SRC_ROUNDED;
      end
      PH_BUDGET: begin
        a_source     = SRC_DIE;
        b_source     = SRC_TEMP;
        temp_b_index = error_long ? 3'd5 : 3'd4;
      end
      PH_SHARE: begin
        a_source     = SRC_WEIGHT;
        b_source     = SRC_TEMP;
        temp_b_index = 3'd6;
      end
      PH_TERM, PH_STEP: begin
        a_source = SRC_SHARE;
        b_source = SRC_POWER;
      end
      PH_WEIGHT1: begin
        a_source = SRC_WEIGHT;
        b_source = SRC_WEIGHT_ODD;
      end
      PH_WEIGHT2: begin
        a_source = SRC_SUM;
        b_source = SRC_SUM;
      end
      PH_POOL2: begin
        a_source     = SRC_TEMP;
        b_source     = SRC_TEMP;
        temp_a_index = {index[0], 2'b00};
        temp_b_index = {index[0], 2'b10};
      end
      PH_WEIGHT3: begin
        a_source    = SRC_SUM;
        b_source    = SRC_SUM;
        sum_b_index = 2'd2;
      end
      PH_POOL3: begin
        a_source     = SRC_TEMP;
        b_source     = SRC_TEMP;
        temp_a_index = 3'd0;
        temp_b_index = 3'd4;
      end
      PH_RATIO: begin
        a_source     = SRC_TEMP;
        b_source     = SRC_SUM;
        temp_a_index = 3'd0;
        sum_b_index  = 2'd0;
      end
      PH_EXTRA: begin
        a_source = SRC_RATIO;
        b_source = SRC_WEIGHT;
      end
      PH_GRANT: begin
        a_source = SRC_SHARE;
        b_source = SRC_TEMP;
      end
      PH_GAIN: begin
        a_source = SRC_TEMP;
      end
      default: ;
    endcase
  end

  // One read port serves the request and the result side. Results that compare against P_c
  // never arrive while a term or step item is formed, because the term phase waits 9 cycles.
  assign weight_index = (phase == PH_WEIGHT1) ? {index[1:0], 1'b0} : index;
  assign power_index = ((gap == '0) && (phase inside {PH_TERM, PH_STEP})) ? index : result_index;

  assign weight_read = clamped[weight_index] && (phase == PH_WEIGHT1) ? LNS_ZERO : word_at(
      cfg_i.weight, weight_index
  );
  assign weight_odd = clamped[{index[1:0], 1'b1}] ? LNS_ZERO : word_at(
      cfg_i.weight, {index[1:0], 1'b1}
  );
  assign power_read = word_at(cluster_power_i, power_index);

  function automatic chb_lns_t operand(input source_e source, input logic [2:0] temp_index,
                                       input logic [1:0] sum_index);
    unique case (source)
      SRC_AVERAGE:    return average[index[1]].word;
      SRC_ALPHA:      return chb_lns_t'(cfg_i.log_alpha[index[1]]);
      SRC_KEEP:       return chb_lns_t'(cfg_i.log_keep[index[1]]);
      SRC_CURRENT:    return chb_lns_t'(cfg_i.current_max);
      SRC_LIMIT:      return chb_lns_t'(cfg_i.limit[window]);
      SRC_ROUNDED:    return round_word(average[window]);
      SRC_DIE:        return chb_lns_t'(die_power_i);
      SRC_VOLT:       return word_at(cluster_log_v_i, index);
      SRC_TEMP:       return word_at(temp, temp_index);
      SRC_WEIGHT:     return weight_read;
      SRC_WEIGHT_ODD: return weight_odd;
      SRC_SHARE:      return word_at(share, index);
      SRC_POWER:      return power_read;
      SRC_SUM:        return weight_sum[sum_index];
      SRC_RATIO:      return clamped[index] ? LNS_ZERO : ratio;
      default:        return LNS_ZERO;
    endcase
  endfunction

  // ==========================================================================
  // Request forming
  // ==========================================================================
  chb_lns_req_t request;

  always_comb begin
    request       = '0;
    request.src   = LNS_SRC_LIMIT;
    request.op    = LNS_OP_ADD;
    request.a     = operand(a_source, temp_a_index, sum_a_index);
    request.b     = operand(b_source, temp_b_index, sum_b_index);
    request.tag   = {DST_TEMP, index};
    request.coef  = cfg_i.gain_coef;
    request.shift = cfg_i.gain_shift;
    unique case (phase)
      PH_DECAY: begin
        request.op  = LNS_OP_MUL;
        request.ext = !index[0];
        request.tag = {DST_DECAY, index};
      end
      PH_CAP: begin
        request.op  = LNS_OP_MUL;
        request.tag = {DST_CAP, index};
      end
      PH_AVERAGE: begin
        request.ext = 1'b1;
        request.tag = {DST_AVERAGE, index};
      end
      PH_ERROR: begin
        request.op  = index[1] ? LNS_OP_SUB : LNS_OP_DIV;
        request.tag = index[1] ? {DST_HEADROOM, index} : {DST_TEMP, 2'b10, window};
      end
      PH_BUDGET: begin
        request.op  = LNS_OP_MUL;
        request.tag = {DST_TEMP, 3'd6};
      end
      PH_SHARE: begin
        request.op  = LNS_OP_MUL;
        request.tag = {DST_SHARE, index};
      end
      PH_TERM: begin
        request.op  = LNS_OP_SUB;
        request.tag = {DST_TERM, index};
      end
      PH_WEIGHT1: request.tag = {DST_WEIGHT, index};
      PH_POOL1: request.tag = {DST_TEMP, index[1:0], 1'b0};
      PH_WEIGHT2: request.tag = {DST_WEIGHT, 1'b0, index[0], 1'b0};
      PH_POOL2: request.tag = {DST_TEMP, index[0], 2'b00};
      PH_WEIGHT3: request.tag = {DST_WEIGHT, 3'd0};
      PH_POOL3: request.tag = {DST_TEMP, 3'd0};
      PH_RATIO: begin
        request.op  = LNS_OP_DIV;
        request.tag = {DST_WEIGHT, 3'd1};
      end
      PH_EXTRA: request.op = LNS_OP_MUL;
      PH_GRANT: request.tag = {DST_GRANT, index};
      PH_STEP: request.op = LNS_OP_DIV;
      PH_GAIN: begin
        request.op  = LNS_OP_SCALE;
        request.tag = {DST_GAIN, index};
      end
      default: ;
    endcase

    // The extension and SCALE fields are zero on every other item
    if (request.ext) begin
      request.a_ext = (phase == PH_DECAY) ? average[index[1]].ext : decay_ext[window];
    end
    if (request.op != LNS_OP_SCALE) begin
      request.coef  = '0;
      request.shift = '0;
    end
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
  // Result decode
  // ==========================================================================
  logic                result_hit;
  logic      [    3:0] result_dest;
  chb_lns_t            result;
  ext_word_t           result_ext;
  chb_lns_t            result_cap;
  logic      [NCL-1:0] share_empty;
  logic                manual_q;
  logic                at_upper;
  logic                at_lower;

  assign result_hit   = lns_rsp_valid_i && (lns_rsp_i.src == LNS_SRC_LIMIT);
  assign result_dest  = lns_rsp_i.tag[6:3];
  assign result_index = lns_rsp_i.tag[2:0];
  assign result       = lns_rsp_i.res;
  assign result_ext   = '{word: lns_rsp_i.res, ext: lns_rsp_i.res_ext};
  assign result_cap   = word_at(cap, result_index);

  for (genvar c = 0; c < NCL; c++) begin : g_share_empty
    assign share_empty[c] = share[c].zero || share[c].sign;
  end

  function automatic logic hit(input logic [3:0] dest);
    return result_hit && (result_dest == dest);
  endfunction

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
        current_limited[result_index] <= greater(power_read, result);
      end

      if (hit(DST_SHARE)) begin
        clamped[result_index] <= manual_q || current_limited[result_index]
                                 || (at_upper && !over_limit)
                                 || (at_lower && greater(power_read, result));
      end else if (hit(DST_GRANT) && greater(result, result_cap)) begin
        clamped[result_index] <= 1'b1;
      end

      if (hit(DST_HEADROOM)) begin
        exceeded[result_index[0]] <= result.sign && !result.zero;
      end
    end
  end

  for (genvar w = 0; w < 2; w++) begin : g_window
    logic      average_clk;
    logic      headroom_clk;
    ext_word_t average_entry;
    chb_lns_t  headroom_entry;

    chb_clock_gate u_gate_average (
        .clk      (clk),
        .en_i     ((hit(DST_AVERAGE) && result_index[0] == 1'(w)) || !rst_n),
        .test_en_i(1'b0),
        .clk_o    (average_clk)
    );

    chb_clock_gate u_gate_headroom (
        .clk      (clk),
        .en_i     ((hit(DST_HEADROOM) && result_index[0] == 1'(w)) || !rst_n),
        .test_en_i(1'b0),
        .clk_o    (headroom_clk)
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

    // Only the decay of the average carries an extension; its word goes to the temp bank
    always_ff @(posedge clk) begin
      if (hit(DST_DECAY) && result_index == 3'(2 * w)) begin
        decay_ext[w] <= lns_rsp_i.res_ext;
      end
    end

    assign average[w]  = average_entry;
    assign headroom[w] = headroom_entry;
  end

  for (genvar i = 0; i < 4; i++) begin : g_weight
    logic     weight_clk;
    chb_lns_t weight_entry;

    chb_clock_gate u_gate_weight (
        .clk      (clk),
        .en_i     ((hit(DST_WEIGHT) && result_index == 3'(i)) || !rst_n),
        .test_en_i(1'b0),
        .clk_o    (weight_clk)
    );

    always_ff @(posedge weight_clk) begin
      weight_entry <= result;
    end

    assign weight_sum[i] = weight_entry;
  end

  // The current cap replaces a larger budget, and unclamped clusters give nothing to the pool
  chb_lns_t share_data;
  chb_lns_t temp_data;

  assign share_data = (result_dest == DST_GRANT && greater(
      result, result_cap
  )) ? result_cap : result;
  assign temp_data = (result_dest == DST_TERM && !clamped[result_index]) ? LNS_ZERO : result;

  for (genvar c = 0; c < NCL; c++) begin : g_cluster
    logic     selected;
    logic     cap_clk;
    logic     share_clk;
    logic     temp_clk;
    chb_lns_t cap_entry;
    chb_lns_t share_entry;
    chb_lns_t temp_entry;

    assign selected = (result_index == 3'(c));

    chb_clock_gate u_gate_cap (
        .clk      (clk),
        .en_i     ((hit(DST_CAP) && selected) || !rst_n),
        .test_en_i(1'b0),
        .clk_o    (cap_clk)
    );

    chb_clock_gate u_gate_share (
        .clk      (clk),
        .en_i     (((hit(DST_SHARE) || hit(DST_GRANT)) && selected) || !rst_n),
        .test_en_i(1'b0),
        .clk_o    (share_clk)
    );

    chb_clock_gate u_gate_temp (
        .clk      (clk),
        .en_i     (((hit(DST_DECAY) || hit(DST_TERM) || hit(DST_TEMP)) && selected) || !rst_n),
        .test_en_i(1'b0),
        .clk_o    (temp_clk)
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

    assign cap[c]   = cap_entry;
    assign share[c] = share_entry;
    assign temp[c]  = temp_entry;
  end

  // ==========================================================================
  // Frequency law and posting
  // ==========================================================================
  logic [EPOCH_CYCLE_W-1:0] finish_cycle;
  logic [              1:0] exceeded_last;
  logic                     exceeded_rise_q;

  chb_limit_law #(
      .CFG(CFG)
  ) u_law (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_i           (cfg_i),
      .epoch_cycle_i   (epoch_cycle_i),
      .run_start_i     (run_start),
      .manual_i        (manual_i),
      .hot_i           (hot_i),
      .critical_i      (critical_i),
      .ext_active_i    (ext_active_i),
      .fault_i         (fault_i),
      .cluster_i       (result_index),
      .step_valid_i    (hit(DST_GAIN)),
      .step_i          (result),
      .power_zero_i    (power_read.zero),
      .budget_empty_i  (share_empty[result_index]),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exceeded_last   <= '0;
      exceeded_rise_q <= 1'b0;
    end else begin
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

  a_lns_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lns_req_valid_o && !lns_req_ready_i |=> lns_req_valid_o && $stable(
      lns_req_o
  ));

  a_power_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hit && (result_dest inside {DST_CAP, DST_SHARE, DST_GAIN})
    |-> power_index == result_index);

  a_result_only_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) result_hit |-> active);

  a_known_destination :
  assert property (@(posedge clk) disable iff (!rst_n) result_hit |-> result_dest <= DST_GAIN);
`endif

endmodule
