// ============================================================================
// chb_lns_unit.sv : pipelined LNS multiply, divide, add and scale
// ============================================================================

module chb_lns_unit
  import chb_pkg::*;
#(
  parameter type req_t = chb_lns_req_t,
  parameter type rsp_t = chb_lns_rsp_t
) (
  input  logic clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input  logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic req_valid_i,
  input  req_t req_i,
  output logic rsp_valid_o,
  output rsp_t rsp_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned FINE_W       = LNS_LOG_W + LNS_EXT_W;
  localparam int unsigned VALUE_W      = FINE_W + 2;
  localparam int unsigned MAG_W        = FINE_W;
  localparam int unsigned ARG_W        = 20;
  localparam int unsigned PRODUCT_W    = LNS_LOG_W + 8;
  localparam int unsigned BOOTH_DIGITS = 4;
  localparam int unsigned TERM_W       = LNS_LOG_W + 2;
  localparam int unsigned NODE_W       = 14;
  localparam int unsigned NODE_FRAC    = 13;
  localparam int unsigned SEGMENT_W    = 6;
  localparam int unsigned OFFSET_W     = 10;
  localparam int unsigned HIGH_W       = 16;
  localparam int unsigned LOW_W        = 17;
  localparam int unsigned SLOPE_W      = 9;
  localparam int unsigned STEP_W       = SLOPE_W + OFFSET_W;

  // Table values in 2^-13, datapath in 2^-16, slope times offset in 2^-23
  localparam int unsigned NODE_SHIFT   = LNS_FRAC_W + LNS_EXT_W - NODE_FRAC;
  localparam int unsigned STEP_SHIFT   = OFFSET_W - NODE_SHIFT;
  localparam int unsigned FINAL_W      = VALUE_W + 1 + STEP_SHIFT;

  // Magnitudes in units of 2^-16
  localparam logic [MAG_W-1:0] HALF           = MAG_W'(1 << 15);
  localparam logic [MAG_W-1:0] ESSENTIAL_ZERO = MAG_W'(11806 << LNS_EXT_W);

  // Zero divisor result, beyond the range
  localparam logic signed [VALUE_W-1:0] SATURATE = VALUE_W'(1 << (FINE_W - 1));

  // SCALE values in 2^-16 before the limit to the value width
  localparam int unsigned SCALE_W      = PRODUCT_W + LNS_EXT_W;
  // verilog_format: on

  // ==========================================================================
  // Stage 1: operand compare, special cases and SCALE terms
  // ==========================================================================
  logic                        is_mul;
  logic                        is_div;
  logic                        is_add;
  logic                        is_sub;
  logic                        is_scale;
  logic                        extended;
  logic signed [   FINE_W-1:0] a_fine;
  logic signed [   FINE_W-1:0] b_fine;
  logic signed [  LNS_LOG_W:0] negated_log;
  logic signed [   TERM_W-1:0] booth_term       [BOOTH_DIGITS];
  logic signed [PRODUCT_W-1:0] first_x;
  logic signed [PRODUCT_W-1:0] first_y;
  logic signed [PRODUCT_W-1:0] a_plus_b;
  logic        [    MAG_W-1:0] second_x;
  logic        [    MAG_W-1:0] second_y;
  logic        [    MAG_W-1:0] b_minus_a;
  logic                        a_larger;
  logic                        b_sign;
  logic                        subtract;
  logic        [    MAG_W-1:0] magnitude;

  logic                        s1_valid;
  logic                        s1_src;
  logic        [LNS_TAG_W-1:0] s1_tag;
  logic                        s1_ext;
  logic                        s1_zero;
  logic                        s1_sign;
  logic                        s1_scale;
  logic        [          3:0] s1_shift;
  logic                        s1_interpolate;
  logic                        s1_subtract;
  logic        [    MAG_W-1:0] s1_magnitude;
  logic signed [  VALUE_W-1:0] s1_value;

  logic                        s1_zero_d;
  logic                        s1_sign_d;
  logic                        s1_interpolate_d;
  logic signed [  VALUE_W-1:0] s1_value_d;

  // Operation decode
  assign is_mul   = req_i.op == LNS_OP_MUL;
  assign is_div   = req_i.op == LNS_OP_DIV;
  assign is_add   = req_i.op == LNS_OP_ADD;
  assign is_sub   = req_i.op == LNS_OP_SUB;
  assign is_scale = req_i.op == LNS_OP_SCALE;
  assign extended = req_i.ext && (is_mul || is_add || is_sub);

  // Operand logs in Q5.16
  assign a_fine   = {req_i.a.log_mag, extended ? req_i.a_ext : LNS_EXT_W'(0)};
  assign b_fine   = {req_i.b.log_mag, LNS_EXT_W'(0)};

  // The first adder gives a + b for MUL and a - b otherwise, the second b - a. SCALE borrows
  // both for its two pairs of Booth terms, and the second pair is summed from bit 4 up because
  // its low bits are zero.
  always_comb begin
    if (is_scale) begin
      first_x  = PRODUCT_W'(booth_term[0]);
      first_y  = PRODUCT_W'(booth_term[1]) <<< 2;
      second_x = MAG_W'(booth_term[2]);
      second_y = MAG_W'(booth_term[3]) << 2;
    end else begin
      first_x  = PRODUCT_W'(a_fine);
      first_y  = PRODUCT_W'(b_fine) ^ {PRODUCT_W{!is_mul}};
      second_x = MAG_W'(b_fine);
      second_y = ~MAG_W'(a_fine);
    end
  end

  assign a_plus_b    = first_x + first_y + PRODUCT_W'(!is_scale && !is_mul);
  assign b_minus_a   = second_x + second_y + MAG_W'(!is_scale);
  assign a_larger    = !a_plus_b[PRODUCT_W-1];
  assign magnitude   = a_larger ? MAG_W'(a_plus_b) : b_minus_a;

  // Effective operation
  assign b_sign      = req_i.b.sign ^ is_sub;
  assign subtract    = req_i.a.sign != b_sign;

  // SCALE terms from radix-4 Booth digits of the coefficient
  assign negated_log = -(LNS_LOG_W + 1)'(req_i.a.log_mag);

  always_comb begin
    logic [2:0] window;
    logic       negative;
    logic       double;
    logic       single;

    for (int digit = 0; digit < BOOTH_DIGITS; digit++) begin
      window[2:1]       = req_i.coef[2*digit+:2];
      window[0]         = digit == 0 ? 1'b0 : req_i.coef[2*digit-1];
      negative          = window[2] && window != 3'b111;
      double            = window == 3'b011 || window == 3'b100;
      single            = window[1] != window[0];

      booth_term[digit] = '0;
      if (single) booth_term[digit] = negative ? TERM_W'(negated_log) : TERM_W'(req_i.a.log_mag);
      else if (double)
        booth_term[digit] = negative ? TERM_W'(negated_log) <<< 1 : TERM_W'(req_i.a.log_mag) <<< 1;
    end
  end

  // Special cases and the larger operand
  always_comb begin
    s1_zero_d        = 1'b0;
    s1_sign_d        = req_i.a.sign ^ req_i.b.sign;
    s1_interpolate_d = 1'b0;
    s1_value_d       = VALUE_W'(a_plus_b);

    unique case (1'b1)
      is_mul: s1_zero_d = req_i.a.zero || req_i.b.zero;

      is_div: begin
        s1_zero_d = req_i.a.zero;
        if (req_i.b.zero) begin
          s1_sign_d  = req_i.a.sign;
          s1_value_d = SATURATE;
        end
      end

      is_add, is_sub: begin
        if (req_i.a.zero && req_i.b.zero) begin
          s1_zero_d = 1'b1;
        end else if (req_i.a.zero) begin
          s1_sign_d  = b_sign;
          s1_value_d = VALUE_W'(b_fine);
        end else if (req_i.b.zero) begin
          s1_sign_d  = req_i.a.sign;
          s1_value_d = VALUE_W'(a_fine);
        end else if (subtract && a_fine == b_fine) begin
          // Equal logs cancel exactly, tested on the operands instead of the difference
          s1_zero_d = 1'b1;
        end else begin
          s1_sign_d        = a_larger ? req_i.a.sign : b_sign;
          s1_value_d       = a_larger ? VALUE_W'(a_fine) : VALUE_W'(b_fine);
          s1_interpolate_d = 1'b1;
        end
      end

      is_scale: begin
        s1_zero_d  = req_i.a.zero;
        s1_sign_d  = 1'b0;
        s1_value_d = VALUE_W'(a_plus_b);
      end

      default: s1_zero_d = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= req_valid_i;
  end

  always_ff @(posedge clk) begin
    s1_src         <= req_i.src;
    s1_tag         <= req_i.tag;
    s1_ext         <= extended;
    s1_zero        <= s1_zero_d;
    s1_sign        <= s1_sign_d;
    s1_scale       <= is_scale;
    s1_shift       <= req_i.shift;
    s1_interpolate <= s1_interpolate_d;
    s1_subtract    <= subtract;
    s1_magnitude   <= is_scale ? b_minus_a : magnitude;
    s1_value       <= s1_value_d;
  end

  // ==========================================================================
  // Stage 2: co-transformation and SCALE sum
  // ==========================================================================
  logic                        cotransform;
  logic        [          8:0] coarse;
  logic        [          3:0] high_index;
  logic        [          4:0] low_index;
  logic        [   HIGH_W-1:0] db_high;
  logic        [    LOW_W-1:0] db_low;
  logic        [    ARG_W-1:0] cotransform_arg;
  logic        [    ARG_W-1:0] base;
  logic                        direct;
  logic signed [  VALUE_W-1:0] addend;

  logic                        s2_valid;
  logic                        s2_src;
  logic        [LNS_TAG_W-1:0] s2_tag;
  logic                        s2_ext;
  logic                        s2_zero;
  logic                        s2_sign;
  logic                        s2_use_db;
  logic                        s2_active;
  logic        [    ARG_W-1:0] s2_arg;
  logic signed [  VALUE_W-1:0] s2_value;
  logic                        s2_scale;
  logic        [          3:0] s2_shift;

  // Co-transformation range
  assign cotransform = s1_interpolate && s1_subtract && s1_magnitude < HALF;

  // An extended r is cut toward zero to a 2^-10 step but never to zero, because the low
  // table steps by 2^-10.
  always_comb begin
    coarse = s1_magnitude[14:6];
    if (coarse == '0) coarse = 9'd1;
  end

  assign high_index = coarse[8:5];
  assign low_index = coarse[4:0];
  assign direct = high_index == '0 || low_index == '0;

  // z = r1 + db(r2) - db(r1), held as the magnitude -z
  assign cotransform_arg = ARG_W'({high_index, 11'd0}) + (ARG_W'(db_low) << NODE_SHIFT)
                         - (ARG_W'(db_high) << NODE_SHIFT);

  // Direct table value taken off the larger operand
  assign base = high_index == '0 ? ARG_W'(db_low) << NODE_SHIFT : ARG_W'(db_high) << NODE_SHIFT;

  // The larger operand loses its direct table value, or SCALE adds its two term pairs
  always_comb begin
    if (cotransform) addend = ~VALUE_W'(base);
    else if (s1_scale) addend = VALUE_W'($signed(s1_magnitude)) <<< 4;
    else addend = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_src    <= s1_src;
    s2_tag    <= s1_tag;
    s2_ext    <= s1_ext;
    s2_zero   <= s1_zero;
    s2_sign   <= s1_sign;
    s2_use_db <= s1_subtract && !cotransform;
    s2_active <= s1_interpolate && s1_magnitude < ESSENTIAL_ZERO && !(cotransform && direct);
    s2_arg    <= cotransform ? cotransform_arg : ARG_W'(s1_magnitude);

    s2_value  <= s1_value + addend + VALUE_W'(cotransform);
    s2_scale  <= s1_scale;
    s2_shift  <= s1_shift;
  end

  // ==========================================================================
  // Stage 3: node read, slope and near node
  // ==========================================================================
  logic        [          3:0] s2_region;
  logic        [SEGMENT_W-1:0] s2_segment;
  logic        [ OFFSET_W-1:0] s2_offset;
  logic        [   NODE_W-1:0] lower;
  logic        [   NODE_W-1:0] upper;
  logic        [   NODE_W-1:0] lower_active;
  logic        [   NODE_W-1:0] upper_active;
  logic signed [    VALUE_W:0] near_term;
  logic signed [  SCALE_W-1:0] scale_shifted;
  logic                        scale_fits;
  logic signed [  VALUE_W-1:0] scale_value;

  logic                        s3_valid;
  logic                        s3_src;
  logic        [LNS_TAG_W-1:0] s3_tag;
  logic                        s3_ext;
  logic                        s3_zero;
  logic                        s3_sign;
  logic                        s3_use_db;
  logic        [  SLOPE_W-1:0] s3_slope;
  logic        [ OFFSET_W-1:0] s3_offset;
  logic signed [    VALUE_W:0] s3_value;

  chb_lns_tables u_tables (
    .region_i    (s2_region),
    .segment_i   (s2_segment),
    .lower_o     (lower),
    .upper_o     (upper),
    .high_index_i(high_index),
    .low_index_i (low_index),
    .db_high_o   (db_high),
    .db_low_o    (db_low)
  );

  // Region decode, as laid out by the table generator
  always_comb begin
    if (!s2_use_db) begin
      if (s2_arg[19:17] == '0) begin
        s2_region  = 4'd0;
        s2_segment = SEGMENT_W'(s2_arg[16:12]);
        s2_offset  = s2_arg[11:2];
      end else if (s2_arg[19:18] == '0) begin
        s2_region  = 4'd1;
        s2_segment = SEGMENT_W'(s2_arg[16:13]);
        s2_offset  = s2_arg[12:3];
      end else if (!s2_arg[19]) begin
        s2_region  = 4'd2;
        s2_segment = SEGMENT_W'(s2_arg[17:14]);
        s2_offset  = s2_arg[13:4];
      end else begin
        s2_region  = 4'd3;
        s2_segment = SEGMENT_W'(s2_arg[18:15]);
        s2_offset  = s2_arg[14:5];
      end
    end else begin
      if (s2_arg[19:16] == '0) begin
        s2_region  = 4'd4;
        s2_segment = s2_arg[14:9];
        s2_offset  = {s2_arg[8:0], 1'b0};
      end else if (s2_arg[19:17] == '0) begin
        s2_region  = 4'd5;
        s2_segment = SEGMENT_W'(s2_arg[15:11]);
        s2_offset  = s2_arg[10:1];
      end else if (s2_arg[19:18] == '0) begin
        s2_region  = 4'd6;
        s2_segment = SEGMENT_W'(s2_arg[16:12]);
        s2_offset  = s2_arg[11:2];
      end else if (!s2_arg[19]) begin
        s2_region  = 4'd7;
        s2_segment = SEGMENT_W'(s2_arg[17:14]);
        s2_offset  = s2_arg[13:4];
      end else begin
        s2_region  = 4'd8;
        s2_segment = SEGMENT_W'(s2_arg[18:15]);
        s2_offset  = s2_arg[14:5];
      end
    end
  end

  assign lower_active = s2_active ? lower : '0;
  assign upper_active = s2_active ? upper : '0;

  // The tables hold -db, so db subtracts the near node here and adds the slope term later.
  assign near_term = (VALUE_W + 1)'({lower_active, NODE_SHIFT'(0)}) ^ {(VALUE_W + 1) {s2_use_db}};

  // SCALE keeps the fraction bits of its shift, so the last stage rounds it like any sum. A
  // value past the value width is limited to its end, where it still saturates.
  assign scale_shifted = (SCALE_W'(s2_value) <<< LNS_EXT_W) >>> s2_shift;
  assign scale_fits    = scale_shifted[SCALE_W-1:VALUE_W-2] == '0
                      || scale_shifted[SCALE_W-1:VALUE_W-2] == '1;

  always_comb begin
    if (scale_fits) scale_value = VALUE_W'(scale_shifted);
    else if (scale_shifted[SCALE_W-1]) scale_value = {2'b11, (VALUE_W - 2)'(0)};
    else scale_value = {2'b00, {(VALUE_W - 2) {1'b1}}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    s3_src <= s2_src;
    s3_tag <= s2_tag;
    s3_ext <= s2_ext;
    s3_zero <= s2_zero;
    s3_sign <= s2_sign;
    s3_use_db <= s2_use_db;
    s3_slope <= SLOPE_W'(lower_active - upper_active);
    s3_offset <= s2_offset;
    s3_value  <= s2_scale ? (VALUE_W + 1)'(scale_value)
                          : (VALUE_W + 1)'(s2_value) + near_term + (VALUE_W + 1)'(s2_use_db);
  end

  // ==========================================================================
  // Stage 4: slope times offset
  // ==========================================================================
  logic                        s4_valid;
  logic                        s4_src;
  logic        [LNS_TAG_W-1:0] s4_tag;
  logic                        s4_ext;
  logic                        s4_zero;
  logic                        s4_sign;
  logic                        s4_use_db;
  logic        [   STEP_W-1:0] s4_product;
  logic signed [    VALUE_W:0] s4_value;

  // Carry-save array on full adder cells, one row per offset bit. The cell inverts both outputs,
  // so row j holds its sums and carries inverted when j is odd, and the next row takes its
  // partial products and constants in that polarity. No inverter sits between the rows.
  logic        [  SLOPE_W-1:0] row_sum       [OFFSET_W];
  logic        [  SLOPE_W-1:0] row_carry     [OFFSET_W];
  // The product fits its 19 bits, so the last column never carries out
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    SLOPE_W:0] final_carry_n;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   STEP_W-1:0] product;

  assign row_sum[0]   = s3_slope & {SLOPE_W{s3_offset[0]}};
  assign row_carry[0] = '0;
  assign product[0]   = row_sum[0][0];

  for (genvar row = 1; row < OFFSET_W; row++) begin : g_row
    localparam bit INVERTED = row % 2 == 0;

    for (genvar column = 0; column < SLOPE_W; column++) begin : g_column
      logic partial;
      logic sum_in;

      assign partial = (s3_slope[column] && s3_offset[row]) ^ INVERTED;
      if (column + 1 < SLOPE_W) begin : g_inner
        assign sum_in = row_sum[row-1][column+1];
      end else begin : g_edge
        assign sum_in = INVERTED;
      end

      chb_full_adder u_cell (
        .a_i      (partial),
        .b_i      (sum_in),
        .carry_i  (row_carry[row-1][column]),
        .carry_n_o(row_carry[row][column]),
        .sum_n_o  (row_sum[row][column])
      );
    end

    assign product[row] = row_sum[row][0] ^ !INVERTED;
  end

  // The last row is inverted, so the final ripple takes an inverted carry into every column
  assign final_carry_n[0] = 1'b1;

  for (genvar column = 0; column < SLOPE_W; column++) begin : g_final
    logic sum_in;
    logic carry;

    if (column + 1 < SLOPE_W) begin : g_inner
      assign sum_in = row_sum[OFFSET_W-1][column+1];
    end else begin : g_edge
      assign sum_in = 1'b1;
    end

    chb_full_adder u_cell (
      .a_i      (sum_in),
      .b_i      (row_carry[OFFSET_W-1][column]),
      .carry_i  (final_carry_n[column]),
      .carry_n_o(carry),
      .sum_n_o  (product[OFFSET_W+column])
    );

    assign final_carry_n[column+1] = !carry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) begin
    s4_src     <= s3_src;
    s4_tag     <= s3_tag;
    s4_ext     <= s3_ext;
    s4_zero    <= s3_zero;
    s4_sign    <= s3_sign;
    s4_use_db  <= s3_use_db;
    s4_product <= product;
    s4_value   <= s3_value;
  end

  // ==========================================================================
  // Stage 5: final sum, rounding and saturation
  // ==========================================================================
  logic signed [        FINAL_W-1:0] final_sum;
  logic signed [        FINAL_W-1:0] step_term;
  logic signed [          VALUE_W:0] total;
  logic signed [VALUE_W-LNS_EXT_W:0] total_log;
  logic                              overflow;
  logic                              underflow;
  rsp_t                              rsp_d;

  // One rounding, at 2^-16 when extended and at 2^-10 otherwise
  assign step_term = FINAL_W'(s4_product) ^ {FINAL_W{!s4_use_db}};
  assign final_sum = (FINAL_W'(s4_value) <<< STEP_SHIFT) + step_term + FINAL_W'(!s4_use_db)
                   + (s4_ext ? FINAL_W'(1 << (STEP_SHIFT - 1))
                             : FINAL_W'(1 << (STEP_SHIFT + LNS_EXT_W - 1)));
  assign total = (VALUE_W + 1)'(final_sum >>> STEP_SHIFT);
  assign total_log = total[VALUE_W:LNS_EXT_W];
  assign overflow = !s4_zero && total_log > (VALUE_W - LNS_EXT_W + 1)'(LNS_LOG_MAX);
  assign underflow = !s4_zero && total_log < (VALUE_W - LNS_EXT_W + 1)'(LNS_LOG_MIN);

  always_comb begin
    rsp_d           = '0;
    rsp_d.src       = s4_src;
    rsp_d.tag       = s4_tag;
    rsp_d.overflow  = overflow;
    rsp_d.underflow = underflow;
    if (s4_zero || underflow) begin
      rsp_d.res = LNS_ZERO;
    end else if (overflow) begin
      rsp_d.res.sign    = s4_sign;
      rsp_d.res.log_mag = LNS_LOG_MAX;
      rsp_d.res_ext     = s4_ext ? '1 : '0;
    end else begin
      rsp_d.res.sign    = s4_sign;
      rsp_d.res.log_mag = LNS_LOG_W'(total_log);
      rsp_d.res_ext     = s4_ext ? total[LNS_EXT_W-1:0] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_o <= 1'b0;
    else rsp_valid_o <= s4_valid;
  end

  always_ff @(posedge clk) begin
    rsp_o <= rsp_d;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // verilog_format: off
  localparam int unsigned LATENCY = 5;

  initial assert (LATENCY <= LNS_LATENCY_MAX);

  a_valid_known : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(req_valid_i) && !$isunknown(rsp_valid_o));

  a_response_known : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid_o |-> !$isunknown(rsp_o));

  a_latency : assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i |-> ##LATENCY rsp_valid_o);

  a_no_extra : assert property (@(posedge clk) disable iff (!rst_n)
    !req_valid_i |-> ##LATENCY !rsp_valid_o);

  a_tag_carried : assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i |-> ##LATENCY rsp_o.tag == $past(req_i.tag, LATENCY)
                               && rsp_o.src == $past(req_i.src, LATENCY));

  a_zero_clean : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid_o && rsp_o.res.zero |-> !rsp_o.res.sign && rsp_o.res.log_mag == '0
                                      && rsp_o.res_ext == '0 && !rsp_o.overflow);

  a_underflow_zero : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid_o && rsp_o.underflow |-> rsp_o.res.zero);

  a_one_flag : assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid_o |-> !(rsp_o.overflow && rsp_o.underflow));

  a_cotransform_in_range : assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && cotransform && !direct |-> cotransform_arg < ARG_W'(ESSENTIAL_ZERO));

  a_segment_in_range : assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && s2_active && (s2_region == 4'd3 || s2_region == 4'd8) |-> s2_segment < 6'd8);

  // Corner cases
  c_db_at_half : cover property (@(posedge clk) disable iff (!rst_n)
    s1_valid && s1_interpolate && s1_subtract && s1_magnitude == HALF);

  c_sb_at_essential_zero : cover property (@(posedge clk) disable iff (!rst_n)
    s1_valid && s1_interpolate && !s1_subtract && s1_magnitude == ESSENTIAL_ZERO);

  c_db_at_essential_zero : cover property (@(posedge clk) disable iff (!rst_n)
    s1_valid && s1_interpolate && s1_subtract && s1_magnitude == ESSENTIAL_ZERO);

  c_db_equal_operands : cover property (@(posedge clk) disable iff (!rst_n)
    req_valid_i && (is_add || is_sub) && !req_i.a.zero && !req_i.b.zero && subtract
    && magnitude == '0);
  // verilog_format: on
`endif

endmodule
