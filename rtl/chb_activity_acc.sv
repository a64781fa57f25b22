// ============================================================================
// chb_activity_acc.sv : event counters and per-core weighted activity
// ============================================================================

module chb_activity_acc
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                                                              clk,
  // The partial-sum read enable takes rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                              rst_n,
  /* verilator lint_on SYNCASYNCNET */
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
  localparam int unsigned LATENCY     = 3;

  localparam int unsigned COUNT_W     = 8;
  localparam int unsigned LOW_W       = 3;
  localparam int unsigned MANTISSA_W  = 4;
  localparam int unsigned SHIFT_MAX   = 7;
  localparam int unsigned PRODUCT_W   = COUNT_W + MANTISSA_W;
  localparam int unsigned TERM_W      = PRODUCT_W + SHIFT_MAX;
  localparam int unsigned PAIRS       = NUM_EVENTS / 2;
  localparam int unsigned PAIR_W      = TERM_W + 1;
  localparam int unsigned WEIGHTED_W  = TERM_W + $clog2(NUM_EVENTS);
  localparam int unsigned TOTAL_W     = ACTIVITY_W + 1;

  localparam logic [ACTIVITY_W-1:0] SUM_MAX         = '1;
  localparam logic [   COUNT_W-1:0] STORED_INVERTED = 8'b0101_0010;
  // verilog_format: on

  typedef logic [NUM_EVENTS-1:0][COUNT_W-1:0] core_counts_t;

  // ==========================================================================
  // Event counters
  // ==========================================================================
  logic [    NC-1:0][NUM_EVENTS-1:0][COUNT_W-1:0] stored;
  logic [CORE_W-1:0]                              visit_core;
  logic [    NC-1:0]                              visit_hot;
  logic [    NC-1:0]                              clear;
  logic                                           visit_valid;
  logic                                           starting;

  assign visit_core  = epoch_cycle_i[CORE_W-1:0];
  assign visit_hot   = NC'(1) << visit_core;
  assign visit_valid = (32'(visit_core) < NC);
  assign clear       = visit_hot | {NC{starting}};

  // Counters carry no reset. The first cycle after reset clears them all instead,
  // which costs no gate beyond the clear the visit already needs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) starting <= 1'b1;
    else starting <= 1'b0;
  end

  // Bits 1 and 2 are full adders and bits 3 to 7 an increment by the carry,
  // also on full adder cells. Bits 1, 4 and 6 are stored inverted so that no
  // adder needs an inverter on its operand, and the read corrects them with
  // STORED_INVERTED.
  for (genvar core = 0; core < NC; core++) begin : g_core
    logic keep;

    assign keep = !clear[core];

    for (genvar event_index = 0; event_index < NUM_EVENTS; event_index++) begin : g_event
      logic [  EVENT_INC_W-1:0] increment;
      logic [      COUNT_W-1:0] stored_q;
      logic [COUNT_W-LOW_W-1:0] high;
      logic                     sum_0;
      logic                     carry_1;
      logic                     sum_1_n;
      logic                     carry_2_n;
      logic                     sum_2;
      logic                     carry_3;

      assign increment = event_inc_i[core][event_index];

      assign sum_0     = (stored_q[0] && keep) ^ increment[0];
      assign carry_1   = stored_q[0] && keep && increment[0];

      chb_full_adder u_bit_1 (
        .a_i      (!(stored_q[1] || clear[core])),
        .b_i      (increment[1]),
        .carry_i  (carry_1),
        .carry_n_o(carry_2_n),
        .sum_n_o  (sum_1_n)
      );

      chb_full_adder u_bit_2 (
        .a_i      (!(stored_q[2] && keep)),
        .b_i      (!increment[2]),
        .carry_i  (carry_2_n),
        .carry_n_o(carry_3),
        .sum_n_o  (sum_2)
      );

      // A cleared visit leaves carry_3 low, so the carry chain needs no gating
      // and only each sum bit takes the clear. Carries alternate in polarity
      // like the stored bits, and the carry out of the top bit is not needed.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [COUNT_W-LOW_W:0] carry;
      /* verilator lint_on UNUSEDSIGNAL */

      assign carry[0] = carry_3;

      for (genvar k = 0; k < COUNT_W - LOW_W; k++) begin : g_high
        logic carry_n;
        logic sum_n;

        if (k % 2 == 0) begin : g_true
          chb_full_adder u_cell (
            .a_i      (stored_q[LOW_W+k]),
            .b_i      (1'b0),
            .carry_i  (carry[k]),
            .carry_n_o(carry_n),
            .sum_n_o  (sum_n)
          );

          assign carry[k+1] = !carry_n;
          assign high[k]    = !(sum_n || clear[core]);
        end else begin : g_inverted
          chb_full_adder u_cell (
            .a_i      (stored_q[LOW_W+k]),
            .b_i      (1'b1),
            .carry_i  (!carry[k]),
            .carry_n_o(carry_n),
            .sum_n_o  (sum_n)
          );

          assign carry[k+1] = carry_n;
          assign high[k]    = !(sum_n && keep);
        end
      end

      always_ff @(posedge clk) begin
        stored_q <= {high, sum_2, sum_1_n, sum_0};
      end

      assign stored[core][event_index] = stored_q;
    end
  end

  // ==========================================================================
  // Visit: read counts and form count x mantissa
  // ==========================================================================
  core_counts_t                                 visit_stored;
  core_counts_t                                 visit_counts;
  logic         [NUM_EVENTS-1:0][PRODUCT_W-1:0] product;

  logic                                         s1_first;
  logic                                         s1_close;
  logic         [NUM_EVENTS-1:0][PRODUCT_W-1:0] s1_product;
  logic         [NUM_EVENTS-1:0][          2:0] s1_shift;

  // AND-OR select on the one-hot visit maps to half the cells of an indexed mux
  always_comb begin
    visit_stored = '0;
    for (int core = 0; core < NC; core++) begin
      visit_stored = visit_stored | (stored[core] & {$bits(core_counts_t) {visit_hot[core]}});
    end
  end

  assign visit_counts = visit_stored ^ {NUM_EVENTS{STORED_INVERTED}};

  // Product as (row 0 + 2 row 1) + 4 (row 2 + 2 row 3). A garbage read in the
  // first cycle after reset is weighed with mantissa 0.
  for (genvar event_index = 0; event_index < NUM_EVENTS; event_index++) begin : g_product
    logic [MANTISSA_W-1:0][COUNT_W-1:0] row;
    logic [   COUNT_W+1:0]              low_pair;
    logic [   COUNT_W+1:0]              high_pair;
    /* verilator lint_off UNUSEDSIGNAL */
    // The top bit stays clear because 255 x 15 fits in PRODUCT_W bits
    logic [   COUNT_W+2:0]              sum;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar bit_index = 0; bit_index < MANTISSA_W; bit_index++) begin : g_row
      assign row[bit_index] = visit_counts[event_index]
                            & {COUNT_W{cfg_i.mantissa[event_index][bit_index] && !starting}};
    end

    chb_ripple_adder #(
      .A_W(COUNT_W),
      .B_W(COUNT_W - 1)
    ) u_low_pair (
      .a_i  (row[1]),
      .b_i  (row[0][COUNT_W-1:1]),
      .sum_o(low_pair[COUNT_W+1:1])
    );

    chb_ripple_adder #(
      .A_W(COUNT_W),
      .B_W(COUNT_W - 1)
    ) u_high_pair (
      .a_i  (row[3]),
      .b_i  (row[2][COUNT_W-1:1]),
      .sum_o(high_pair[COUNT_W+1:1])
    );

    chb_ripple_adder #(
      .A_W(COUNT_W + 2),
      .B_W(COUNT_W)
    ) u_sum (
      .a_i  (high_pair),
      .b_i  (low_pair[COUNT_W+1:2]),
      .sum_o(sum)
    );

    assign low_pair[0]          = row[0][0];
    assign high_pair[0]         = row[2][0];
    assign product[event_index] = {sum[PRODUCT_W-3:0], low_pair[1:0]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_close <= 1'b0;
      s1_first <= 1'b1;
    end else begin
      s1_close <= visit_valid && (32'(epoch_cycle_i) >= CLOSE_CYCLE);
      s1_first <= (32'(epoch_cycle_i) < ROUND);
    end
  end

  // The shift travels with the product because the closing visit of core 31
  // falls in cycle 319 and must not see the next epoch's weights
  always_ff @(posedge clk) begin
    s1_product <= product;
    s1_shift   <= cfg_i.shift;
  end

  // ==========================================================================
  // Shift and sum of terms
  // ==========================================================================
  logic [NUM_EVENTS-1:0][TERM_W-1:0] term;
  logic [     PAIRS-1:0][PAIR_W-1:0] pair;
  logic [           1:0][  PAIR_W:0] quad;
  logic [WEIGHTED_W-1:0]             weighted;

  logic                              s2_first;
  logic                              s2_close;
  logic [WEIGHTED_W-1:0]             s2_weighted;

  for (genvar event_index = 0; event_index < NUM_EVENTS; event_index++) begin : g_term
    assign term[event_index] = TERM_W'(s1_product[event_index]) << s1_shift[event_index];
  end

  for (genvar pair_index = 0; pair_index < PAIRS; pair_index++) begin : g_pair
    chb_ripple_adder #(
      .A_W(TERM_W),
      .B_W(TERM_W)
    ) u_adder (
      .a_i  (term[2*pair_index]),
      .b_i  (term[2*pair_index+1]),
      .sum_o(pair[pair_index])
    );
  end

  for (genvar quad_index = 0; quad_index < 2; quad_index++) begin : g_quad
    chb_ripple_adder #(
      .A_W  (PAIR_W),
      .B_W  (PAIR_W),
      .PHASE(1'b1)
    ) u_adder (
      .a_i  (pair[2*quad_index]),
      .b_i  (pair[2*quad_index+1]),
      .sum_o(quad[quad_index])
    );
  end

  chb_ripple_adder #(
    .A_W(PAIR_W + 1),
    .B_W(PAIR_W + 1)
  ) u_weighted (
    .a_i  (quad[0]),
    .b_i  (quad[1]),
    .sum_o(weighted)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_close <= 1'b0;
      s2_first <= 1'b1;
    end else begin
      s2_close <= s1_close;
      s2_first <= s1_first;
    end
  end

  always_ff @(posedge clk) begin
    s2_weighted <= weighted;
  end

  // ==========================================================================
  // Partial sums
  // ==========================================================================
  logic [    CORE_W-1:0] read_core;
  logic                  read_en;
  logic [ACTIVITY_W-1:0] stored_partial;
  logic [ACTIVITY_W-1:0] partial;
  logic [   TOTAL_W-1:0] total;
  logic [ACTIVITY_W-1:0] saturated;

  // Read for the visit in stage 1, so the word is there when it reaches the update
  assign read_core = visit_core - CORE_W'(1);

  // A reset held low from power-up reaches s1_first only at the first edge, and
  // that edge must not read the file, so the read is also held off by rst_n
  assign read_en   = !s1_first && rst_n;

  // The output register doubles as the write-back register, so the word of
  // the core in stage 2 is written one cycle after its update
  chb_ram_1r1w #(
    .WIDTH(ACTIVITY_W),
    .DEPTH(ROUND)
  ) u_partial_sums (
    .clk         (clk),
    .write_en_i  (1'b1),
    .write_addr_i(sum_core_o),
    .write_mask_i('1),
    .write_data_i(sum_o),
    .read_en_i   (read_en),
    .read_addr_i (read_core),
    .read_data_o (stored_partial)
  );

  // The first visit of a window reads nothing and starts from zero
  assign partial = stored_partial & {ACTIVITY_W{!s2_first}};

  chb_ripple_adder #(
    .A_W(ACTIVITY_W),
    .B_W(WEIGHTED_W)
  ) u_total (
    .a_i  (partial),
    .b_i  (s2_weighted),
    .sum_o(total)
  );

  assign saturated = total[ACTIVITY_W] ? SUM_MAX : total[ACTIVITY_W-1:0];

  // ==========================================================================
  // Closed window output and write-back
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_valid_o <= 1'b0;
    else sum_valid_o <= s2_close;
  end

  // The stages carry no core number. The core in stage 2 is the epoch cycle
  // less 2 modulo 32, because an epoch is a whole number of rounds.
  always_ff @(posedge clk) begin
    sum_core_o <= visit_core - CORE_W'(LATENCY - 1);
    sum_o      <= saturated;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  localparam int unsigned FIRST_OUTPUT = CLOSE_CYCLE + LATENCY;
  localparam int unsigned COUNT_MAX    = ROUND * ((1 << EVENT_INC_W) - 1);
  // verilog_format: on

  logic                   closing_started;
  logic [EPOCH_CYCLE_W:0] output_slot;
  logic [EPOCH_CYCLE_W:0] next_slot;
  logic                   counts_in_range;
  logic [         NC-1:0] saturated_cores;
  logic [            2:0] visit_after_reset;
  logic [      ROUND-1:0] open_words;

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

  // Last closed window of each core at the ceiling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) saturated_cores <= '0;
    else if (s2_close) begin
      saturated_cores[visit_core-CORE_W'(LATENCY-1)] <= total > TOTAL_W'(SUM_MAX);
    end
  end

  // Words that hold the partial sum of an open window, written by a visit made
  // after reset. Writes in the first three cycles come from stages filled
  // during reset and do not count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_after_reset <= '0;
      open_words        <= '0;
    end else begin
      visit_after_reset <= {visit_after_reset[1:0], 1'b1};
      if (visit_after_reset[2]) open_words[sum_core_o] <= !sum_valid_o;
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

  assign next_slot = (32'(output_slot) == CFG.epoch_cycles - 1) ? '0 : output_slot + 1'b1;

  // Random power-up state can pass for a clock edge at time 0, so every check
  // is started one edge before it looks at registered state. The reset that
  // follows power-up then cancels the attempt.
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !starting |=> !visit_valid || counts_in_range);

  a_close_in_its_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_close |=> sum_valid_o && output_slot == (EPOCH_CYCLE_W + 1)'(sum_core_o));

  a_close_only_at_close :
  assert property (@(posedge clk) disable iff (!rst_n) !s2_close |=> !sum_valid_o);

  a_close_every_core :
  assert property (@(posedge clk) disable iff (!rst_n)
    closing_started && 32'(next_slot) < NC |=> sum_valid_o);

  a_read_open_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    !starting |=> !read_en || open_words[read_core]);

  a_first_visit_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !starting |=> !s2_first || partial == '0);

  a_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
    total > TOTAL_W'(SUM_MAX) |-> saturated == SUM_MAX);

  c_all_cores_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) &saturated_cores);
`endif

endmodule
