// ============================================================================
// chb_thermal.sv : sensor filter, hot and critical, external pins
// ============================================================================

module chb_thermal
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                                                      clk,
  // The clock gates also open while rst_n is low
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                      rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  chb_thermal_cfg_t                                          cfg_i,
  input  logic                [ CFG.num_sensors-1:0][THERMAL_W-1:0] code_i,
  input  logic                [ CFG.num_sensors-1:0]                valid_i,
  input  logic                                                      ext_in_i,
  input  logic                [ CFG.num_sensors-1:0]                sensor_clear_i,
  input  logic                                                      emergency_i,
  input  logic                                                      limit_exceeded_i,
  input  logic                                                      dvfs_fault_i,
  output logic                [CFG.num_clusters-1:0]                hot_o,
  output logic                [CFG.num_clusters-1:0]                critical_o,
  output logic                                                      ext_active_o,
  output logic                [ CFG.num_sensors-1:0][THERMAL_W-1:0] temperature_o,
  output logic                                                      ext_out_o,
  output chb_thermal_status_t                                       status_o
);

  localparam int unsigned NS = CFG.num_sensors;
  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned SENSOR_W = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned FRACTION_W = 7;
  localparam int unsigned FILTER_W = THERMAL_W + FRACTION_W;
  localparam int unsigned COUNT_W = $bits(cfg_i.invalid_limit);

  typedef logic [SENSOR_W-1:0] sensor_index_t;
  typedef logic [THERMAL_W-1:0] code_t;
  typedef logic [FILTER_W-1:0] filter_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Fields only the engine reads travel in a ring
  typedef struct packed {
    logic [FRACTION_W-1:0] fraction;
    count_t                invalid_count;
  } hidden_t;

  localparam sensor_index_t SENSOR_LAST = SENSOR_W'(NS - 1);
  localparam filter_t HALF = filter_t'(1) << (FRACTION_W - 1);

  // Every sensor bank has its own gated clock. Temperatures are stored inverted,
  // so the QN-only flops give the true code to the ports without inverters.
  /* verilator lint_off MULTIDRIVEN */
  code_t         [NS-1:0] temperature_n_q;
  logic          [NS-1:0] hot_q;
  logic          [NS-1:0] critical_q;
  logic          [NS-1:0] invalid_q;
  /* verilator lint_on MULTIDRIVEN */
  hidden_t       [NS-1:0] ring_q;

  // ==========================================================================
  // Sample register
  // ==========================================================================
  sensor_index_t          scan_index;
  code_t                  scan_code;
  logic                   scan_valid;
  sensor_index_t          sample_index;
  code_t                  sample_code;
  logic                   sample_ok;
  logic                   sample_live;

  // A loop of compares instead of code_i[scan_index], which would build a
  // shifter over all 80 code bits
  always_comb begin
    scan_code  = code_i[0];
    scan_valid = valid_i[0];
    for (int s = 1; s < NS; s++) begin
      if (scan_index == SENSOR_W'(s)) begin
        scan_code  = code_i[s];
        scan_valid = valid_i[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index  <= '0;
      sample_code <= '0;
      sample_ok   <= 1'b0;
      sample_live <= 1'b0;
    end else begin
      scan_index  <= (scan_index == SENSOR_LAST) ? '0 : scan_index + 1'b1;
      sample_code <= scan_code;
      sample_ok   <= scan_valid && scan_code != '0 && scan_code != '1;
      sample_live <= 1'b1;
    end
  end

  assign sample_index = (scan_index == '0) ? SENSOR_LAST : scan_index - 1'b1;

  // ==========================================================================
  // Filter engine
  // ==========================================================================
  // The filter is stored with a bias of one half so that its top bits are the
  // rounded temperature and no rounding adder is needed. A primed filter holds
  // at least one whole code, so a zero temperature marks a sensor that has not
  // had a valid sample yet.
  localparam bit RING_FLIP = ((NS - 1) % 2) == 1;

  hidden_t                      hidden_old;
  code_t                        temperature_old;
  logic                         hot_old;
  logic                         critical_old;
  logic                         invalid_old;
  logic                         clear_old;
  logic                         primed_old;
  filter_t                      filter_old;
  filter_t                      filter_sample;
  filter_t                      filter_new;
  logic signed [    FILTER_W:0] filter_delta;
  logic signed [    FILTER_W:0] filter_step;
  logic        [FRACTION_W-1:0] shifted_out;
  logic                         round_up;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sum lies between the old value and the sample, so its sign bit is
  // always 0. The low bit of the carry sum only brings in the round-up.
  logic signed [    FILTER_W:0] filter_sum;
  logic        [  FILTER_W+1:0] carry_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  code_t                        temperature;
  count_t                       count_next;
  logic                         hot_new;
  logic                         critical_new;
  logic                         invalid_new;
  count_t                       invalid_count_new;
  logic        [        NS-1:0] clear_pending_q;

  always_comb begin
    temperature_old = ~temperature_n_q[0];
    hot_old         = hot_q[0];
    critical_old    = critical_q[0];
    invalid_old     = invalid_q[0];
    clear_old       = clear_pending_q[0] || sensor_clear_i[0];
    for (int s = 1; s < NS; s++) begin
      if (sample_index == SENSOR_W'(s)) begin
        temperature_old = ~temperature_n_q[s];
        hot_old         = hot_q[s];
        critical_old    = critical_q[s];
        invalid_old     = invalid_q[s];
        clear_old       = clear_pending_q[s] || sensor_clear_i[s];
      end
    end
  end

  // Ring head, complemented once per hop
  assign hidden_old    = RING_FLIP ? ~ring_q[0] : ring_q[0];
  assign primed_old    = (temperature_old != '0);
  assign filter_old    = {temperature_old, hidden_old.fraction};

  assign filter_sample = {sample_code, FRACTION_W'(0)} | HALF;
  assign filter_delta  = $signed({1'b0, filter_sample}) - $signed({1'b0, filter_old});

  // Three fixed stages, which map to fewer cells than a variable shift
  always_comb begin
    filter_step = filter_delta;
    for (int b = 0; b < 3; b++) begin
      if (cfg_i.filter_shift[b]) filter_step = filter_step >>> (1 << b);
    end
  end

  // A positive step is rounded up and a negative one is floored by the shift,
  // so y moves at least one fraction step and settles exactly on the sample.
  // A truncated rising step would stall up to one code short.
  assign shifted_out = filter_delta[FRACTION_W-1:0] & ~({FRACTION_W{1'b1}} << cfg_i.filter_shift);
  assign round_up    = !filter_delta[FILTER_W] && (shifted_out != '0);

  // The round-up enters as a carry through an extra low bit, which keeps one adder
  assign carry_sum   = {1'b0, filter_old, round_up} + {filter_step, round_up};
  assign filter_sum  = carry_sum[FILTER_W+1:1];

  always_comb begin
    filter_new = filter_old;
    if (sample_ok) filter_new = primed_old ? filter_sum[FILTER_W-1:0] : filter_sample;
  end

  assign temperature = filter_new[FILTER_W-1:FRACTION_W];

  // Set wins over clear when the thresholds overlap, and a sensor that is
  // still unprimed keeps both flags low
  assign hot_new = (temperature != '0)
                && ((temperature >= cfg_i.hot_set)
                 || (hot_old && !(temperature <= cfg_i.hot_clear)));
  assign critical_new = (temperature != '0)
                     && ((temperature >= cfg_i.crit_set)
                      || (critical_old && !(temperature <= cfg_i.crit_clear)));

  // The count stops below INVALID_LIMIT, so one more still fits and a limit
  // of 0 acts as 1 without a special case
  assign count_next = hidden_old.invalid_count + 1'b1;

  always_comb begin
    invalid_count_new = hidden_old.invalid_count;
    invalid_new       = invalid_old;
    if (clear_old) begin
      invalid_count_new = '0;
      invalid_new       = 1'b0;
    end else if (sample_ok) begin
      invalid_count_new = '0;
    end else if (!invalid_old) begin
      invalid_count_new = count_next;
      invalid_new       = (count_next >= cfg_i.invalid_limit);
    end
  end

  // ==========================================================================
  // Sensor state
  // ==========================================================================
  logic    [NS-1:0] state_write;
  logic    [NS-1:0] state_clk;
  logic             ring_clk;
  hidden_t          hidden_new;

  assign hidden_new = '{fraction: filter_new[FRACTION_W-1:0], invalid_count: invalid_count_new};

  for (genvar s = 0; s < NS; s++) begin : g_sensor_bank

    assign state_write[s] = sample_live && sample_index == SENSOR_W'(s);

    chb_clock_gate u_state_gate (
      .clk      (clk),
      .en_i     (state_write[s] || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (state_clk[s])
    );

    always_ff @(posedge state_clk[s] or negedge rst_n) begin
      if (!rst_n) begin
        temperature_n_q[s] <= '1;
        hot_q[s]           <= 1'b0;
        critical_q[s]      <= 1'b0;
        invalid_q[s]       <= 1'b0;
      end else begin
        temperature_n_q[s] <= ~temperature;
        hot_q[s]           <= hot_new;
        critical_q[s]      <= critical_new;
        invalid_q[s]       <= invalid_new;
      end
    end

  end

  // The ring turns in every update, so the head is always the sensor being
  // updated. Every hop stores the complement, because the library flops have
  // only a QN output and a plain shift would need an inverter per bit.
  chb_clock_gate u_ring_gate (
    .clk      (clk),
    .en_i     (sample_live || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (ring_clk)
  );

  always_ff @(posedge ring_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NS; p++) begin
        ring_q[p] <= ((NS - 1 - p) % 2 == 1) ? '1 : '0;
      end
    end else begin
      ring_q <= {hidden_new, ~ring_q[NS-1:1]};
    end
  end

  // A clear waits for the next update of its sensor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= '0;
    end else begin
      clear_pending_q <= (clear_pending_q | sensor_clear_i) & ~state_write;
    end
  end

  // ==========================================================================
  // Outputs and rise pulses
  // ==========================================================================
  logic [NS-1:0] critical_now;
  logic          hot_rise_q;
  logic          critical_rise_q;
  logic          invalid_rise_q;
  logic          ext_active_q;
  logic          ext_out_q;
  logic          ext_out_next;

  assign critical_now = critical_q | invalid_q;

  assign ext_out_next = (cfg_i.ext_out_select[EXT_OUT_CRIT] && (|critical_now))
                     || (cfg_i.ext_out_select[EXT_OUT_EMERG] && emergency_i)
                     || (cfg_i.ext_out_select[EXT_OUT_LIMIT] && limit_exceeded_i)
                     || (cfg_i.ext_out_select[EXT_OUT_FAULT] && dvfs_fault_i);

  // Only the sensor being updated can change, so its old and new flags give the rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_rise_q      <= 1'b0;
      critical_rise_q <= 1'b0;
      invalid_rise_q  <= 1'b0;
      ext_active_q    <= 1'b0;
      ext_out_q       <= 1'b0;
    end else begin
      hot_rise_q <= sample_live && hot_new && !hot_old;
      critical_rise_q <= sample_live && (critical_new || invalid_new)
                      && !(critical_old || invalid_old);
      invalid_rise_q <= sample_live && invalid_new && !invalid_old;
      ext_active_q <= ext_in_i && cfg_i.ext_in_enable;
      ext_out_q <= ext_out_next;
    end
  end

  assign temperature_o = ~temperature_n_q;
  assign hot_o         = hot_q[NCL-1:0];
  assign critical_o    = critical_now[NCL-1:0];
  assign ext_active_o  = ext_active_q;
  assign ext_out_o     = ext_out_q;

  always_comb begin
    status_o = '0;
    for (int s = 0; s < NS; s++) begin
      status_o.temperature[s] = ~temperature_n_q[s];
      status_o.hot[s]         = hot_q[s];
      status_o.critical[s]    = critical_now[s];
      status_o.invalid[s]     = invalid_q[s];
    end
    status_o.ext_active   = ext_active_q;
    status_o.hot_rise     = hot_rise_q;
    status_o.crit_rise    = critical_rise_q;
    status_o.invalid_rise = invalid_rise_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (NS == NCL && NS <= NUM_SENSORS)
    else $error("chb_thermal: one sensor per cluster");
    assert (FRACTION_W >= 2 ** $bits(cfg_i.filter_shift) - 1)
    else $error("chb_thermal: the largest shift must drop fraction bits only");
  end

  a_invalid_is_critical :
  assert property (@(posedge clk) disable iff (!rst_n) (invalid_q & ~critical_now) == '0);

  a_filter_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_live && primed_old |-> temperature != '0 && temperature != '1);

  a_unprimed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_live && !primed_old |-> !hot_old && !critical_old);

  a_count_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_live && !invalid_old |-> hidden_old.invalid_count != '1);

  c_invalid_at_critical :
  cover property (@(posedge clk) disable iff (!rst_n)
    sample_live && !sample_ok && critical_old && temperature_old == cfg_i.crit_set);
`endif

endmodule
