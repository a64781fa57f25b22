// ============================================================================
// chb_limit_seq.sv : limit controller item list and LNS requests
// ============================================================================

module chb_limit_seq
  import chb_pkg::*;
#(
  parameter chb_cfg_t    CFG         = CHB_CFG_DEFAULT,
  parameter int unsigned BANK_ADDR_W = 5
) (
  input logic clk,
  // rst_n also opens the clock gates and is sampled by assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic run_start_i,
  input logic post_i,
  input logic abort_i,

  input  logic     [           LNS_W-1:0]            die_power_i,
  input  logic     [CFG.num_clusters-1:0][LNS_W-1:0] cluster_log_v_i,
  input  chb_lns_t                                   power_read_i,
  output logic                                       power_request_o,
  output logic     [                 2:0]            index_o,

  output logic          set_read_o,
  output chb_set_addr_t set_addr_o,
  // Only the LNS word and the gain fields of a slot are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_set_data_t set_data_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output logic                       bank_x_read_o,
  output logic     [BANK_ADDR_W-1:0] bank_x_addr_o,
  input  chb_lns_t                   bank_x_data_i,
  output logic                       bank_y_read_o,
  output logic     [BANK_ADDR_W-1:0] bank_y_addr_o,
  input  chb_lns_t                   bank_y_data_i,
  output logic                       grant_open_o,

  input logic     [                 1:0][LNS_W+LNS_EXT_W-1:0] average_i,
  input logic     [                 1:0][      LNS_EXT_W-1:0] decay_ext_i,
  input chb_lns_t                                             budget_i,
  input logic     [CFG.num_clusters-1:0]                      clamped_i,

  output logic         lns_req_valid_o,
  input  logic         lns_req_ready_i,
  output chb_lns_req_t lns_req_o
);

  localparam int unsigned NCL = CFG.num_clusters;

  // ==========================================================================
  // Bank map, shared with chb_limit_store
  // ==========================================================================
  // Cluster words 0-7 hold the shares, terms and budgets, and words 8-9 the decay
  // products. The temporaries from word 16 hold the sum trees, r, B' and the
  // ratios. Bank X takes the even temporaries and bank Y the odd ones, so the two
  // operands of every sum item sit in different banks.
  localparam logic [BANK_ADDR_W-1:0] WINDOW_BASE = BANK_ADDR_W'(8);
  localparam logic [BANK_ADDR_W-1:0] TEMP_BASE = BANK_ADDR_W'(16);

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
    A_SETTING,
    A_HELD,
    A_DIE,
    A_BANK_X,
    A_BANK_Y,
    A_BUDGET
  } a_source_e;

  typedef enum logic [3:0] {
    B_ZERO,
    B_SETTING,
    B_DIE,
    B_VOLT,
    B_ROUNDED,
    B_BANK_X,
    B_BANK_Y,
    B_BUDGET,
    B_POWER
  } b_source_e;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // Half-up rounding of the extension, saturating at the largest log
  function automatic chb_lns_t round_average(input logic [LNS_W+LNS_EXT_W-1:0] value);
    chb_lns_t result;
    result = chb_lns_t'(value[LNS_EXT_W+:LNS_W]);
    if (value[LNS_EXT_W-1] && (result.log_mag != LNS_LOG_MAX)) begin
      result.log_mag = result.log_mag + 1'b1;
    end
    return result;
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] temp_word(input logic [2:0] slot);
    return TEMP_BASE | BANK_ADDR_W'(slot);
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
  phase_e       phase_d;
  logic   [2:0] index_d;
  logic   [3:0] gap_d;

  assign advance = !lns_req_valid_o || lns_req_ready_i;
  assign form    = advance && (gap == '0) && (phase inside {[PH_DECAY : PH_GAIN]});

  // Items per phase and the gap in front of the next phase. An operand read from
  // a bank must be written two cycles before the item is formed, one more than a
  // flop needs, so every phase that reads a bank result waits 11 cycles after the
  // request that produced it.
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
        gap_next   = 4'd1;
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
        phase_next = PH_TREE1;
        gap_next   = 4'd4;
      end
      PH_TREE1: begin
        phase_next = PH_TREE2;
        gap_next   = 4'd7;
      end
      PH_TREE2: begin
        index_last = 3'd3;
        phase_next = PH_TREE3;
        gap_next   = 4'd9;
      end
      PH_TREE3: begin
        index_last = 3'd1;
        phase_next = PH_RATIO;
        gap_next   = 4'd10;
      end
      PH_RATIO: begin
        index_last = 3'd0;
        phase_next = PH_SHIFT;
        gap_next   = 4'd10;
      end
      PH_SHIFT: begin
        index_last = 3'd0;
        phase_next = PH_GRANT;
        gap_next   = 4'd10;
      end
      PH_GRANT: begin
        phase_next = PH_STEP;
        gap_next   = 4'd3;
      end
      PH_STEP: begin
        phase_next = PH_GAIN;
        gap_next   = 4'd3;
      end
      PH_GAIN: phase_next = PH_POST;
      default: ;
    endcase
  end

  always_comb begin
    phase_d = phase;
    index_d = index;
    gap_d   = gap;
    if (run_start_i) begin
      phase_d = PH_DECAY;
      index_d = '0;
      gap_d   = '0;
    end else if (post_i || abort_i) begin
      phase_d = PH_IDLE;
    end else if (advance && gap != '0) begin
      gap_d = gap - 1'b1;
    end else if (form) begin
      if (index != index_last) begin
        index_d = index + 1'b1;
      end else begin
        index_d = '0;
        phase_d = phase_next;
        gap_d   = gap_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PH_IDLE;
      index <= '0;
      gap   <= '0;
    end else begin
      phase <= phase_d;
      index <= index_d;
      gap   <= gap_d;
    end
  end

  assign index_o         = index;

  // The power port serves the request side only while a term or step item is formed
  assign power_request_o = (gap == '0) && (phase inside {PH_TERM, PH_STEP});

  // The caps are read for the budget results from the first budget item on
  assign grant_open_o    = (phase inside {PH_GRANT, PH_STEP});

  // ==========================================================================
  // Operand reads
  // ==========================================================================
  // The bank and settings words of an item are read in the cycle before it can be
  // formed, from the next state, and read again in every cycle that it waits.
  logic fetch;

  assign fetch = (gap_d == '0) && (phase_d inside {[PH_DECAY : PH_GAIN]});

  always_comb begin
    set_read_o    = 1'b0;
    set_addr_o    = LSET_WEIGHT + chb_set_addr_t'(index_d);
    bank_x_read_o = 1'b0;
    bank_x_addr_o = BANK_ADDR_W'(index_d);
    bank_y_read_o = 1'b0;
    bank_y_addr_o = BANK_ADDR_W'(index_d);
    unique case (phase_d)
      PH_DECAY: begin
        set_read_o = 1'b1;
        set_addr_o = (index_d[0] ? LSET_ALPHA : LSET_KEEP) + chb_set_addr_t'(index_d[1]);
      end
      PH_CAP: begin
        set_read_o = 1'b1;
        set_addr_o = LSET_CURRENT_MAX;
      end
      PH_AVERAGE: begin
        bank_x_read_o = 1'b1;
        bank_y_read_o = 1'b1;
        bank_x_addr_o = WINDOW_BASE | BANK_ADDR_W'(index_d[0]);
        bank_y_addr_o = WINDOW_BASE | BANK_ADDR_W'(index_d[0]);
      end
      PH_ERROR: begin
        set_read_o = 1'b1;
        set_addr_o = LSET_LIMIT + chb_set_addr_t'(index_d[0]);
      end
      PH_SHARE: set_read_o = 1'b1;
      PH_TERM:  bank_x_read_o = 1'b1;
      PH_TREE1: begin
        // A term pair, or the next weight of the pair whose first weight is held
        set_read_o    = 1'b1;
        bank_x_read_o = !index_d[0];
        bank_y_read_o = !index_d[0];
        bank_x_addr_o = BANK_ADDR_W'({index_d[2:1], 1'b0});
        bank_y_addr_o = BANK_ADDR_W'({index_d[2:1], 1'b1});
      end
      PH_TREE2: begin
        bank_x_read_o = 1'b1;
        bank_y_read_o = 1'b1;
        bank_x_addr_o = temp_word({index_d[1], index_d[0], 1'b0});
        bank_y_addr_o = temp_word({index_d[1], index_d[0], 1'b1});
      end
      PH_TREE3: begin
        bank_x_read_o = 1'b1;
        bank_y_read_o = 1'b1;
        bank_x_addr_o = temp_word({1'b0, index_d[0], 1'b0});
        bank_y_addr_o = temp_word({1'b1, index_d[0], 1'b1});
      end
      PH_RATIO: begin
        bank_x_read_o = 1'b1;
        bank_y_read_o = 1'b1;
        bank_x_addr_o = temp_word(3'd0);
        bank_y_addr_o = temp_word(3'd7);
      end
      PH_SHIFT: begin
        bank_y_read_o = 1'b1;
        bank_y_addr_o = temp_word(3'd1);
      end
      PH_GRANT: begin
        set_read_o    = 1'b1;
        bank_x_read_o = 1'b1;
        bank_x_addr_o = temp_word(3'd4);
      end
      PH_STEP:  bank_x_read_o = 1'b1;
      PH_GAIN: begin
        set_read_o    = 1'b1;
        set_addr_o    = LSET_GAIN;
        bank_x_read_o = !index_d[0];
        bank_y_read_o = index_d[0];
        bank_x_addr_o = temp_word(index_d);
        bank_y_addr_o = temp_word(index_d);
      end
      default:  ;
    endcase
    set_read_o    = set_read_o && fetch;
    bank_x_read_o = bank_x_read_o && fetch;
    bank_y_read_o = bank_y_read_o && fetch;
  end

  // ==========================================================================
  // Held weight
  // ==========================================================================
  // The first weight of a pair is read with the term pair ahead of it and held,
  // so the weight item reads only the second one through the settings port
  chb_lns_t weight_held;
  logic     weight_clk;

  chb_clock_gate u_gate_weight (
    .clk      (clk),
    .en_i     ((form && phase == PH_TREE1 && !index[0]) || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (weight_clk)
  );

  always_ff @(posedge weight_clk) begin
    weight_held <= chb_lns_t'(set_data_i[LNS_W-1:0]);
  end

  // ==========================================================================
  // Operand sources
  // ==========================================================================
  a_source_e a_source;
  b_source_e b_source;
  logic      window;

  always_comb begin
    a_source = A_BANK_X;
    b_source = B_BANK_Y;
    window   = index[0];
    unique case (phase)
      PH_DECAY: begin
        a_source = index[0] ? A_SETTING : A_AVERAGE;
        b_source = index[0] ? B_DIE : B_SETTING;
        window   = index[1];
      end
      PH_CAP: begin
        a_source = A_SETTING;
        b_source = B_VOLT;
      end
      PH_ERROR: begin
        a_source = A_SETTING;
        b_source = B_ROUNDED;
      end
      PH_BUDGET: begin
        a_source = A_DIE;
        b_source = B_BUDGET;
      end
      PH_SHARE: begin
        a_source = A_SETTING;
        b_source = B_BUDGET;
      end
      PH_TERM, PH_STEP: b_source = B_POWER;
      PH_TREE1: begin
        a_source = index[0] ? A_HELD : A_BANK_X;
        b_source = index[0] ? B_SETTING : B_BANK_Y;
      end
      PH_SHIFT:         a_source = A_BUDGET;
      PH_GRANT: begin
        a_source = A_SETTING;
        b_source = clamped_i[index] ? B_BUDGET : B_BANK_X;
      end
      PH_GAIN: begin
        a_source = index[0] ? A_BANK_Y : A_BANK_X;
        b_source = B_ZERO;
      end
      default:          ;
    endcase
  end

  // ==========================================================================
  // Operand multiplexers
  // ==========================================================================
  chb_lns_t setting;
  chb_lns_t a_operand;
  chb_lns_t b_operand;
  logic     dividend_zero;
  logic     a_masked;
  logic     b_masked;

  assign setting  = chb_lns_t'(set_data_i[LNS_W-1:0]);

  // Only the pairing of the weight sums sees a clamped cluster's weight as zero
  assign a_masked = (phase == PH_TREE1) && index[0] && clamped_i[{index[2:1], 1'b0}];
  assign b_masked = (phase == PH_TREE1) && index[0] && clamped_i[{index[2:1], 1'b1}];

  always_comb begin
    unique case (a_source)
      A_AVERAGE: a_operand = chb_lns_t'(average_i[window][LNS_EXT_W+:LNS_W]);
      A_SETTING: a_operand = setting;
      A_HELD:    a_operand = weight_held;
      A_DIE:     a_operand = chb_lns_t'(die_power_i);
      A_BANK_Y:  a_operand = bank_y_data_i;
      A_BUDGET:  a_operand = budget_i;
      default:   a_operand = bank_x_data_i;
    endcase
    if (dividend_zero || a_masked) begin
      a_operand = LNS_ZERO;
    end
  end

  always_comb begin
    unique case (b_source)
      B_SETTING: b_operand = setting;
      B_DIE:     b_operand = chb_lns_t'(die_power_i);
      B_VOLT:    b_operand = chb_lns_t'(cluster_log_v_i[index]);
      B_ROUNDED: b_operand = round_average(average_i[window]);
      B_BANK_X:  b_operand = bank_x_data_i;
      B_BANK_Y:  b_operand = bank_y_data_i;
      B_BUDGET:  b_operand = budget_i;
      B_POWER:   b_operand = power_read_i;
      default:   b_operand = LNS_ZERO;
    endcase
    if (b_masked) begin
      b_operand = LNS_ZERO;
    end
  end

  // Items 50 and 60 to 67 divide zero by a zero divisor, which sets no overflow flag, because
  // an empty unclamped weight sum and an idle cluster occur in normal runs. Items 15 and 16 keep
  // the flag, since a zero average shows an unprogrammed power model.
  assign dividend_zero = (phase inside {PH_RATIO, PH_STEP}) && b_operand.zero;

  // ==========================================================================
  // Request register
  // ==========================================================================
  // Result tags name the bank word written, as decoded by chb_limit_store. The
  // window items share one destination, and index bit 1 marks the headroom.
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
        request.tag = {LIMIT_DST_HEADROOM, index};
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
      PH_TREE1: request.tag = {LIMIT_DST_TEMP, index[2], index[0], index[1]};
      PH_TREE2: request.tag = {LIMIT_DST_TEMP, index[1], index[0], index[1]};
      PH_TREE3: request.tag = {LIMIT_DST_TEMP, index[0], index[0], index[0]};
      PH_RATIO: begin
        request.op  = LNS_OP_DIV;
        request.tag = {LIMIT_DST_TEMP, 3'd1};
      end
      PH_SHIFT: request.tag = {LIMIT_DST_TEMP, 3'd4};
      PH_GRANT: begin
        request.op  = LNS_OP_MUL;
        request.tag = {LIMIT_DST_GRANT, index};
      end
      PH_STEP:  request.op = LNS_OP_DIV;
      PH_GAIN: begin
        request.op    = LNS_OP_SCALE;
        request.coef  = set_data_i[7:0];
        request.shift = set_data_i[11:8];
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
  logic settings_read_last;
  logic bank_x_read_last;
  logic bank_y_read_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_read_last <= 1'b0;
      bank_x_read_last   <= 1'b0;
      bank_y_read_last   <= 1'b0;
    end else begin
      settings_read_last <= set_read_o;
      bank_x_read_last   <= bank_x_read_o;
      bank_y_read_last   <= bank_y_read_o;
    end
  end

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

  // Every word an item uses was read in the cycle before
  a_setting_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    form && (a_source == A_SETTING || b_source == B_SETTING || phase inside {PH_TREE1, PH_GAIN})
    |-> settings_read_last);

  a_bank_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    form |-> (bank_x_read_last || !(a_source == A_BANK_X || b_source == B_BANK_X))
    && (bank_y_read_last || !(a_source == A_BANK_Y || b_source == B_BANK_Y)));
`endif

endmodule
