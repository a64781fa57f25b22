// ============================================================================
// chb_limit_seq.sv : limit controller item list and LNS requests
// ============================================================================

module chb_limit_seq
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic           clk,
  // rst_n also opens the clock gate and is sampled by assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic           rst_n,
  /* verilator lint_on SYNCASYNCNET */
  // The enable and the frequency clamps are used elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  input chb_limit_cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic           run_start_i,
  input logic           post_i,
  input logic           abort_i,

  input  logic     [           LNS_W-1:0]            die_power_i,
  input  logic     [CFG.num_clusters-1:0][LNS_W-1:0] cluster_log_v_i,
  input  chb_lns_t                                   power_read_i,
  output logic                                       power_request_o,
  output logic     [                 2:0]            index_o,

  input logic     [                 1:0][LNS_W+LNS_EXT_W-1:0] average_i,
  input logic     [                 1:0][      LNS_EXT_W-1:0] decay_ext_i,
  input chb_lns_t [CFG.num_clusters-1:0]                      temp_i,
  input chb_lns_t                                             budget_i,
  input logic     [CFG.num_clusters-1:0]                      clamped_i,
  input logic                                                 error_long_i,

  output logic         lns_req_valid_o,
  input  logic         lns_req_ready_i,
  output chb_lns_req_t lns_req_o
);

  localparam int unsigned NCL = CFG.num_clusters;

  // The grant phase waits one cycle more than its operand needs, which keeps the posting
  // cycle at 260 + L + A while the power stage runs
  localparam logic [3:0] GRANT_GAP = 4'd10;

  typedef enum logic [4:0] {
    PH_IDLE,
    PH_DECAY,
    PH_CAP,
    PH_AVERAGE,
    PH_ERROR,
    PH_BUDGET,
    PH_SHARE,
    PH_TERM,
    PH_TREE1,
    PH_TREE2,
    PH_TREE3,
    PH_RATIO,
    PH_SHIFT,
    PH_GRANT,
    PH_STEP,
    PH_GAIN,
    PH_POST
  } phase_e;

  typedef enum logic [2:0] {
    A_AVERAGE,
    A_ALPHA,
    A_CURRENT,
    A_LIMIT,
    A_DIE,
    A_WEIGHT,
    A_TEMP,
    A_BUDGET
  } a_source_e;

  typedef enum logic [3:0] {
    B_ZERO,
    B_KEEP,
    B_DIE,
    B_VOLT,
    B_ROUNDED,
    B_TEMP,
    B_BUDGET,
    B_POWER,
    B_WEIGHT
  } b_source_e;

  // ==========================================================================
  // Functions
  // ==========================================================================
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

  // Half-up rounding of the extension, saturating at the largest log
  function automatic chb_lns_t round_average(input logic [LNS_W+LNS_EXT_W-1:0] value);
    chb_lns_t result;
    result = chb_lns_t'(value[LNS_EXT_W+:LNS_W]);
    if (value[LNS_EXT_W-1] && (result.log_mag != LNS_LOG_MAX)) begin
      result.log_mag = result.log_mag + 1'b1;
    end
    return result;
  endfunction

  // ==========================================================================
  // Item list
  // ==========================================================================
  phase_e       phase;
  logic   [2:0] index;
  logic   [3:0] gap;
  logic         advance;
  logic         form;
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
      PH_CAP:  phase_next = PH_AVERAGE;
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
        phase_next = PH_TREE1;
        gap_next   = 4'd3;
      end
      PH_TREE1: begin
        phase_next = PH_TREE2;
        gap_next   = 4'd6;
      end
      PH_TREE2: begin
        index_last = 3'd3;
        phase_next = PH_TREE3;
        gap_next   = 4'd8;
      end
      PH_TREE3: begin
        index_last = 3'd1;
        phase_next = PH_RATIO;
        gap_next   = 4'd9;
      end
      PH_RATIO: begin
        index_last = 3'd0;
        phase_next = PH_SHIFT;
        gap_next   = 4'd9;
      end
      PH_SHIFT: begin
        index_last = 3'd0;
        phase_next = PH_GRANT;
        gap_next   = GRANT_GAP;
      end
      PH_GRANT: begin
        phase_next = PH_STEP;
        gap_next   = 4'd2;
      end
      PH_STEP: begin
        phase_next = PH_GAIN;
        gap_next   = 4'd2;
      end
      PH_GAIN: phase_next = PH_POST;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PH_IDLE;
      index <= '0;
      gap   <= '0;
    end else if (run_start_i) begin
      phase <= PH_DECAY;
      index <= '0;
      gap   <= '0;
    end else if (post_i || abort_i) begin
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

  assign index_o         = index;

  // The power port serves the request side only while a term or step item is formed
  assign power_request_o = (gap == '0) && (phase inside {PH_TERM, PH_STEP});

  // ==========================================================================
  // Operand sources
  // ==========================================================================
  a_source_e       a_source;
  b_source_e       b_source;
  logic      [2:0] a_temp_index;
  logic      [2:0] b_temp_index;
  logic      [2:0] a_weight_index;
  logic            window;

  always_comb begin
    a_source       = A_TEMP;
    b_source       = B_ZERO;
    a_temp_index   = index;
    b_temp_index   = index;
    a_weight_index = index;
    window         = index[0];
    unique case (phase)
      PH_DECAY: begin
        a_source = index[0] ? A_ALPHA : A_AVERAGE;
        b_source = index[0] ? B_DIE : B_KEEP;
        window   = index[1];
      end
      PH_CAP: begin
        a_source = A_CURRENT;
        b_source = B_VOLT;
      end
      PH_AVERAGE: begin
        b_source     = B_TEMP;
        a_temp_index = {1'b0, index[0], 1'b0};
        b_temp_index = {1'b0, index[0], 1'b1};
      end
      PH_ERROR: begin
        a_source = A_LIMIT;
        b_source = B_ROUNDED;
      end
      PH_BUDGET: begin
        a_source     = A_DIE;
        b_source     = B_TEMP;
        b_temp_index = error_long_i ? 3'd5 : 3'd4;
      end
      PH_SHARE: begin
        a_source = A_WEIGHT;
        b_source = B_BUDGET;
      end
      PH_TERM, PH_STEP: b_source = B_POWER;
      PH_TREE1: begin
        a_source       = index[0] ? A_WEIGHT : A_TEMP;
        b_source       = index[0] ? B_WEIGHT : B_TEMP;
        a_temp_index   = {index[2:1], 1'b0};
        b_temp_index   = {index[2:1], 1'b1};
        a_weight_index = {index[2:1], 1'b0};
      end
      PH_TREE2: begin
        b_source     = B_TEMP;
        a_temp_index = {index[1], 1'b0, index[0]};
        b_temp_index = {index[1], 1'b1, index[0]};
      end
      PH_TREE3: begin
        b_source     = B_TEMP;
        a_temp_index = {2'b00, index[0]};
        b_temp_index = {2'b10, index[0]};
      end
      PH_RATIO: begin
        b_source     = B_TEMP;
        a_temp_index = 3'd0;
        b_temp_index = 3'd1;
      end
      PH_SHIFT: begin
        a_source     = A_BUDGET;
        b_source     = B_TEMP;
        b_temp_index = 3'd2;
      end
      PH_GRANT: begin
        a_source     = A_WEIGHT;
        b_source     = clamped_i[index] ? B_BUDGET : B_TEMP;
        b_temp_index = 3'd7;
      end
      default:          ;
    endcase
  end

  // ==========================================================================
  // Operand reads
  // ==========================================================================
  chb_lns_t a_weight;
  chb_lns_t b_weight;
  chb_lns_t a_operand;
  chb_lns_t b_operand;
  logic     dividend_zero;

  // Only the pairing of the weight sums sees a clamped cluster's weight as zero
  always_comb begin
    a_weight = word_at(cfg_i.weight, a_weight_index);
    b_weight = LNS_ZERO;
    for (int j = 0; j < NCL / 2; j++) begin
      if (index[2:1] == 2'(j)) begin
        b_weight = chb_lns_t'(cfg_i.weight[2*j+1]);
      end
    end
    if (phase == PH_TREE1 && clamped_i[a_weight_index]) begin
      a_weight = LNS_ZERO;
    end
    if (clamped_i[{index[2:1], 1'b1}]) begin
      b_weight = LNS_ZERO;
    end
  end

  always_comb begin
    unique case (a_source)
      A_AVERAGE: a_operand = chb_lns_t'(average_i[window][LNS_EXT_W+:LNS_W]);
      A_ALPHA:   a_operand = chb_lns_t'(cfg_i.log_alpha[window]);
      A_CURRENT: a_operand = chb_lns_t'(cfg_i.current_max);
      A_LIMIT:   a_operand = chb_lns_t'(cfg_i.limit[window]);
      A_DIE:     a_operand = chb_lns_t'(die_power_i);
      A_WEIGHT:  a_operand = a_weight;
      A_BUDGET:  a_operand = budget_i;
      default:   a_operand = word_at(temp_i, a_temp_index);
    endcase
    if (dividend_zero) begin
      a_operand = LNS_ZERO;
    end
  end

  always_comb begin
    unique case (b_source)
      B_KEEP:    b_operand = chb_lns_t'(cfg_i.log_keep[window]);
      B_DIE:     b_operand = chb_lns_t'(die_power_i);
      B_VOLT:    b_operand = word_at(cluster_log_v_i, index);
      B_ROUNDED: b_operand = round_average(average_i[window]);
      B_TEMP:    b_operand = word_at(temp_i, b_temp_index);
      B_BUDGET:  b_operand = budget_i;
      B_POWER:   b_operand = power_read_i;
      B_WEIGHT:  b_operand = b_weight;
      default:   b_operand = LNS_ZERO;
    endcase
  end

  // Items 50 and 60 to 67 divide zero by a zero divisor, which sets no overflow flag, because
  // an empty unclamped weight sum and an idle cluster occur in normal runs. Items 15 and 16 keep
  // the flag, since a zero average shows an unprogrammed power model.
  assign dividend_zero = (phase inside {PH_RATIO, PH_STEP}) && b_operand.zero;

  // ==========================================================================
  // Request register
  // ==========================================================================
  chb_lns_req_t request;

  always_comb begin
    request     = '0;
    request.src = LNS_SRC_LIMIT;
    request.op  = LNS_OP_ADD;
    request.a   = a_operand;
    request.b   = b_operand;
    request.tag = {LIMIT_DST_TEMP, index};
    unique case (phase)
      PH_DECAY: begin
        request.op    = LNS_OP_MUL;
        request.ext   = !index[0];
        request.a_ext = index[0] ? '0 : average_i[window][LNS_EXT_W-1:0];
        request.tag   = {LIMIT_DST_DECAY, index};
      end
      PH_CAP: begin
        request.op  = LNS_OP_MUL;
        request.tag = {LIMIT_DST_CAP, index};
      end
      PH_AVERAGE: begin
        request.ext   = 1'b1;
        request.a_ext = decay_ext_i[index[0]];
        request.tag   = {LIMIT_DST_AVERAGE, index};
      end
      PH_ERROR: begin
        request.op  = index[1] ? LNS_OP_SUB : LNS_OP_DIV;
        request.tag = index[1] ? {LIMIT_DST_HEADROOM, index} : {LIMIT_DST_TEMP, 2'b10, index[0]};
      end
      PH_BUDGET: begin
        request.op  = LNS_OP_MUL;
        request.tag = {LIMIT_DST_BUDGET, 3'd0};
      end
      PH_SHARE: begin
        request.op  = LNS_OP_MUL;
        request.tag = {LIMIT_DST_SHARE, index};
      end
      PH_TERM: begin
        request.op  = LNS_OP_SUB;
        request.tag = {LIMIT_DST_TERM, index};
      end
      PH_TREE1: request.tag = {LIMIT_DST_TEMP, index[2:1], index[0]};
      PH_TREE2: request.tag = {LIMIT_DST_TEMP, index[1], 1'b0, index[0]};
      PH_TREE3: request.tag = {LIMIT_DST_TEMP, 2'b00, index[0]};
      PH_RATIO: begin
        request.op  = LNS_OP_DIV;
        request.tag = {LIMIT_DST_TEMP, 3'd2};
      end
      PH_SHIFT: request.tag = {LIMIT_DST_TEMP, 3'd7};
      PH_GRANT: begin
        request.op  = LNS_OP_MUL;
        request.tag = {LIMIT_DST_GRANT, index};
      end
      PH_STEP:  request.op = LNS_OP_DIV;
      PH_GAIN: begin
        request.op    = LNS_OP_SCALE;
        request.coef  = cfg_i.gain_coef;
        request.shift = cfg_i.gain_shift;
        request.tag   = {LIMIT_DST_GAIN, index};
      end
      default:  ;
    endcase
  end

  // An aborted run drops its request even when the arbiter has not taken it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lns_req_valid_o <= 1'b0;
    end else if (abort_i) begin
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
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_lns_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lns_req_valid_o && !lns_req_ready_i && !abort_i |=> lns_req_valid_o && $stable(
      lns_req_o
  ));

  a_abort_withdraws :
  assert property (@(posedge clk) disable iff (!rst_n) abort_i |=> !lns_req_valid_o);

  a_no_request_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) phase inside {PH_IDLE, PH_POST} |-> !form);

  a_pool_and_step_divide_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    form && (phase inside {PH_RATIO, PH_STEP}) |-> request.a.zero || !request.b.zero);
`endif

endmodule
