// ============================================================================
// chb_activity_acc.sv : event counters and per-core weighted activity
// ============================================================================

module chb_activity_acc
  import chb_pkg::*;
#(
    parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    input  chb_act_cfg_t                                                      cfg_i,
    input  logic         [EPOCH_CYCLE_W-1:0]                                  epoch_cycle_i,
    input  logic         [CFG.num_cores-1:0][NUM_EVENTS-1:0][EVENT_INC_W-1:0] event_inc_i,
    output logic                                                              sum_valid_o,
    output logic         [              4:0]                                  sum_core_o,
    output logic         [   ACTIVITY_W-1:0]                                  sum_o
);

  // verilog_format: off
  localparam int unsigned NC          = CFG.num_cores;
  localparam int unsigned CORE_W      = 5;
  localparam int unsigned ROUND       = 1 << CORE_W;
  localparam int unsigned CLOSE_CYCLE = CFG.epoch_cycles - ROUND;

  localparam int unsigned COUNT_W     = 8;
  localparam int unsigned MANTISSA_W  = 4;
  localparam int unsigned SHIFT_MAX   = 7;
  localparam int unsigned PRODUCT_W   = COUNT_W + MANTISSA_W;
  localparam int unsigned TERM_W      = PRODUCT_W + SHIFT_MAX;
  localparam int unsigned PAIRS       = NUM_EVENTS / 2;
  localparam int unsigned PAIR_W      = TERM_W + 1;
  localparam int unsigned WEIGHTED_W  = TERM_W + $clog2(NUM_EVENTS);
  localparam int unsigned TOTAL_W     = ACTIVITY_W + 1;

  localparam logic [ACTIVITY_W-1:0] SUM_MAX = '1;
  // verilog_format: on

  typedef logic [NUM_EVENTS-1:0][COUNT_W-1:0] core_counts_t;

  // count x mantissa x 2^shift by shift and add
  function automatic logic [TERM_W-1:0] weigh(logic [COUNT_W-1:0] count,
                                              logic [MANTISSA_W-1:0] mantissa, logic [2:0] shift);
    logic [PRODUCT_W-1:0] product;
    product = '0;
    for (int bit_index = 0; bit_index < MANTISSA_W; bit_index++) begin
      if (mantissa[bit_index]) product = product + (PRODUCT_W'(count) << bit_index);
    end
    return TERM_W'(product) << shift;
  endfunction

  // ==========================================================================
  // Event counters
  // ==========================================================================
  core_counts_t [    NC-1:0] count_q;
  logic         [CORE_W-1:0] visit_core;
  logic         [    NC-1:0] visit_hot;
  logic                      visit_valid;
  logic                      starting;

  assign visit_core  = epoch_cycle_i[CORE_W-1:0];
  assign visit_hot   = NC'(1) << visit_core;
  assign visit_valid = (32'(visit_core) < NC);

  // Counters carry no reset. The first cycle after reset clears them all instead,
  // which costs no gate beyond the clear the visit already needs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) starting <= 1'b1;
    else starting <= 1'b0;
  end

  always_ff @(posedge clk) begin
    for (int core = 0; core < NC; core++) begin
      for (int event_index = 0; event_index < NUM_EVENTS; event_index++) begin
        count_q[core][event_index] <=
            ((starting || visit_hot[core]) ? '0 : count_q[core][event_index])
            + COUNT_W'(event_inc_i[core][event_index]);
      end
    end
  end

  // ==========================================================================
  // Visit: read counts, weigh, add in pairs
  // ==========================================================================
  core_counts_t                              visit_counts;
  logic         [NUM_EVENTS-1:0][TERM_W-1:0] term;
  logic         [     PAIRS-1:0][PAIR_W-1:0] pair;

  logic                                      s1_valid;
  logic                                      s1_first;
  logic                                      s1_close;
  logic         [    CORE_W-1:0]             s1_core;
  logic         [     PAIRS-1:0][PAIR_W-1:0] s1_pair;

  // AND-OR select on the one-hot visit maps to half the cells of an indexed mux
  always_comb begin
    visit_counts = '0;
    for (int core = 0; core < NC; core++) begin
      visit_counts = visit_counts | (count_q[core] & {$bits(core_counts_t) {visit_hot[core]}});
    end
  end

  // A garbage read in the first cycle is weighed with mantissa 0
  always_comb begin
    for (int event_index = 0; event_index < NUM_EVENTS; event_index++) begin
      term[event_index] = weigh(
        visit_counts[event_index],
        starting ? '0 : cfg_i.mantissa[event_index],
        cfg_i.shift[event_index]
      );
    end
    for (int pair_index = 0; pair_index < PAIRS; pair_index++) begin
      pair[pair_index] = PAIR_W'(term[2*pair_index]) + PAIR_W'(term[2*pair_index+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_close <= 1'b0;
    end else begin
      s1_valid <= visit_valid;
      s1_close <= visit_valid && (32'(epoch_cycle_i) >= CLOSE_CYCLE);
    end
  end

  always_ff @(posedge clk) begin
    s1_first <= (32'(epoch_cycle_i) < ROUND);
    s1_core  <= visit_core;
    s1_pair  <= pair;
  end

  // ==========================================================================
  // Sum of pairs
  // ==========================================================================
  logic                  s2_valid;
  logic                  s2_first;
  logic                  s2_close;
  logic [    CORE_W-1:0] s2_core;
  logic [WEIGHTED_W-1:0] s2_weighted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_close <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_close <= s1_close;
    end
  end

  always_ff @(posedge clk) begin
    s2_first <= s1_first;
    s2_core <= s1_core;
    s2_weighted <= WEIGHTED_W'(s1_pair[0]) + WEIGHTED_W'(s1_pair[1])
                 + WEIGHTED_W'(s1_pair[2]) + WEIGHTED_W'(s1_pair[3]);
  end

  // ==========================================================================
  // Partial sums
  // ==========================================================================
  logic [        NC-1:0][ACTIVITY_W-1:0] partial;
  logic [        NC-1:0]                 update_hot;
  logic [ACTIVITY_W-1:0]                 partial_read;
  logic [   TOTAL_W-1:0]                 total;
  logic [ACTIVITY_W-1:0]                 saturated;
  logic                                  partial_write;

  assign update_hot = NC'(1) << s2_core;

  always_comb begin
    partial_read = '0;
    for (int core = 0; core < NC; core++) begin
      partial_read = partial_read | (partial[core] & {ACTIVITY_W{update_hot[core] && !s2_first}});
    end
  end

  assign total         = TOTAL_W'(partial_read) + TOTAL_W'(s2_weighted);
  assign saturated     = total[ACTIVITY_W] ? SUM_MAX : total[ACTIVITY_W-1:0];
  assign partial_write = s2_valid && !s2_close;

  for (genvar core = 0; core < NC; core++) begin : g_partial
    logic                  gated_clk;
    logic [ACTIVITY_W-1:0] value_q;

    chb_clock_gate u_gate (
        .clk      (clk),
        .en_i     (partial_write && update_hot[core]),
        .test_en_i(1'b0),
        .clk_o    (gated_clk)
    );

    always_ff @(posedge gated_clk) begin
      value_q <= saturated;
    end

    assign partial[core] = value_q;
  end

  // ==========================================================================
  // Closed window output
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_valid_o <= 1'b0;
    else sum_valid_o <= s2_valid && s2_close;
  end

  // Loaded every cycle, so they hold only in the valid cycle
  always_ff @(posedge clk) begin
    sum_core_o <= s2_core;
    sum_o      <= saturated;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  localparam int unsigned LATENCY      = 3;
  localparam int unsigned FIRST_OUTPUT = CLOSE_CYCLE + LATENCY;
  localparam int unsigned COUNT_MAX    = ROUND * ((1 << EVENT_INC_W) - 1);
  // verilog_format: on

  logic                   closing_started;
  logic [EPOCH_CYCLE_W:0] output_slot;
  logic                   counts_in_range;

  initial begin
    assert (CFG.epoch_cycles % ROUND == 0 && CFG.epoch_cycles >= 2 * ROUND)
    else $error("chb_activity_acc: the epoch must be a whole number of 32-cycle rounds");
    assert (NC <= ROUND)
    else $error("chb_activity_acc: at most 32 cores");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) closing_started <= 1'b0;
    else if (32'(epoch_cycle_i) == FIRST_OUTPUT - 1) closing_started <= 1'b1;
  end

  always_comb begin
    counts_in_range = 1'b1;
    for (int event_index = 0; event_index < NUM_EVENTS; event_index++) begin
      if (visit_counts[event_index] > COUNT_W'(COUNT_MAX)) counts_in_range = 1'b0;
    end
  end

  // Cycles after the first sum of an epoch, so core c is due in slot c
  always_comb begin
    if (32'(epoch_cycle_i) >= FIRST_OUTPUT) begin
      output_slot = (EPOCH_CYCLE_W + 1)'(epoch_cycle_i) - (EPOCH_CYCLE_W + 1)'(FIRST_OUTPUT);
    end else begin
      output_slot = (EPOCH_CYCLE_W + 1)'(epoch_cycle_i)
                  + (EPOCH_CYCLE_W + 1)'(CFG.epoch_cycles - FIRST_OUTPUT);
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    visit_valid && !starting |-> counts_in_range);

  a_close_in_its_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    sum_valid_o |-> output_slot == (EPOCH_CYCLE_W + 1)'(sum_core_o));

  a_close_every_core :
  assert property (@(posedge clk) disable iff (!rst_n)
    closing_started && 32'(output_slot) < NC |-> sum_valid_o);

  a_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && total > TOTAL_W'(SUM_MAX) |-> saturated == SUM_MAX);
`endif

endmodule
