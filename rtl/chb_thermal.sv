// ============================================================================
// chb_thermal.sv : sensor filter, hot and critical, external pins
// ============================================================================

module chb_thermal
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                                                      clk,
  input  logic                                                      rst_n,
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

  localparam int unsigned NS         = CFG.num_sensors;
  localparam int unsigned NCL        = CFG.num_clusters;
  localparam int unsigned SENSOR_W   = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned FRACTION_W = 7;
  localparam int unsigned FILTER_W   = THERMAL_W + FRACTION_W;
  localparam int unsigned COUNT_W    = $bits(cfg_i.invalid_limit);

  typedef logic [SENSOR_W-1:0] sensor_index_t;
  typedef logic [THERMAL_W-1:0] code_t;
  typedef logic [FILTER_W-1:0] filter_t;
  typedef logic [COUNT_W-1:0] count_t;

  // The filter is stored with a bias of one half so that its top bits are the
  // rounded temperature and no rounding adder is needed
  typedef struct packed {
    filter_t filter;
    logic    primed;
    logic    hot;
    logic    critical;
    count_t  invalid_count;
    logic    invalid;
  } sensor_state_t;

  // Fields seen at the ports stay in place, one bank per sensor
  typedef struct packed {
    code_t temperature;
    logic  hot;
    logic  critical;
    logic  invalid;
  } shown_t;

  // Fields only the engine reads travel in a ring
  typedef struct packed {
    logic [FRACTION_W-1:0] fraction;
    logic                  primed;
    count_t                invalid_count;
  } hidden_t;

  localparam sensor_index_t SENSOR_LAST = SENSOR_W'(NS - 1);
  localparam filter_t       HALF        = filter_t'(1) << (FRACTION_W - 1);

  shown_t  [NS-1:0] shown_q;
  hidden_t [NS-1:0] ring_q;
  logic    [NS-1:0] invalid_q;

  // ==========================================================================
  // Sample register
  // ==========================================================================
  sensor_index_t          scan_index;
  sensor_index_t          sample_index;
  code_t                  sample_code;
  logic                   sample_ok;
  logic                   sample_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_index   <= '0;
      sample_index <= '0;
      sample_code  <= '0;
      sample_ok    <= 1'b0;
      sample_live  <= 1'b0;
    end else begin
      scan_index   <= (scan_index == SENSOR_LAST) ? '0 : scan_index + 1'b1;
      sample_index <= scan_index;
      sample_code  <= code_i[scan_index];
      sample_ok    <= valid_i[scan_index] && code_i[scan_index] != '0 && code_i[scan_index] != '1;
      sample_live  <= 1'b1;
    end
  end

  // ==========================================================================
  // Filter engine
  // ==========================================================================
  sensor_state_t              entry_old;
  sensor_state_t              entry_new;
  shown_t                     shown_old;
  logic                       clear_old;
  filter_t                    filter_sample;
  logic signed   [FILTER_W:0] filter_delta;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sum lies between the old value and the sample, so its sign bit is always 0
  logic signed   [FILTER_W:0] filter_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  code_t                      temperature;
  count_t                     invalid_last;
  logic          [    NS-1:0] clear_pending_q;

  always_comb begin
    shown_old = shown_q[0];
    clear_old = clear_pending_q[0] || sensor_clear_i[0];
    for (int s = 1; s < NS; s++) begin
      if (sample_index == SENSOR_W'(s)) begin
        shown_old = shown_q[s];
        clear_old = clear_pending_q[s] || sensor_clear_i[s];
      end
    end

    entry_old = '{
      filter:        {shown_old.temperature, ring_q[0].fraction},
      primed:        ring_q[0].primed,
      hot:           shown_old.hot,
      critical:      shown_old.critical,
      invalid_count: ring_q[0].invalid_count,
      invalid:       shown_old.invalid
    };
  end

  // The step is an arithmetic shift, so a rising input settles up to 2^shift - 1
  // fraction steps short of the code
  assign filter_sample = {sample_code, FRACTION_W'(0)} | HALF;
  assign filter_delta  = $signed({1'b0, filter_sample}) - $signed({1'b0, entry_old.filter});
  assign filter_sum    = $signed({1'b0, entry_old.filter}) + (filter_delta >>> cfg_i.filter_shift);

  assign invalid_last  = (cfg_i.invalid_limit == '0) ? '0 : cfg_i.invalid_limit - 1'b1;

  always_comb begin
    entry_new = entry_old;

    if (sample_ok) begin
      entry_new.filter = entry_old.primed ? filter_sum[FILTER_W-1:0] : filter_sample;
      entry_new.primed = 1'b1;
    end

    temperature = entry_new.filter[FILTER_W-1:FRACTION_W];

    // Set wins over clear when the thresholds overlap
    entry_new.hot = (temperature >= cfg_i.hot_set)
                 || (entry_old.hot && !(temperature <= cfg_i.hot_clear));
    entry_new.critical = (temperature >= cfg_i.crit_set)
                      || (entry_old.critical && !(temperature <= cfg_i.crit_clear));

    // Unprimed sensors keep their flags low
    if (!entry_new.primed) begin
      entry_new.hot      = 1'b0;
      entry_new.critical = 1'b0;
    end

    // A clear meeting an update drops that sample from the count
    if (clear_old) begin
      entry_new.invalid_count = '0;
      entry_new.invalid       = 1'b0;
    end else if (sample_ok) begin
      entry_new.invalid_count = '0;
    end else if (!entry_old.invalid) begin
      entry_new.invalid_count = entry_old.invalid_count + 1'b1;
      entry_new.invalid       = (entry_old.invalid_count >= invalid_last);
    end
  end

  // ==========================================================================
  // Sensor state
  // ==========================================================================
  logic [NS-1:0] state_write;
  logic [NS-1:0] state_clk;
  logic [NS-1:0] invalid_next;
  logic          ring_clk;
  shown_t        shown_new;
  hidden_t       hidden_new;

  assign shown_new = '{
    temperature: entry_new.filter[FILTER_W-1:FRACTION_W],
    hot:         entry_new.hot,
    critical:    entry_new.critical,
    invalid:     entry_new.invalid
  };

  assign hidden_new = '{
    fraction:      entry_new.filter[FRACTION_W-1:0],
    primed:        entry_new.primed,
    invalid_count: entry_new.invalid_count
  };

  for (genvar s = 0; s < NS; s++) begin : g_sensor_bank

    shown_t bank_q;

    assign state_write[s] = sample_live && sample_index == SENSOR_W'(s);

    chb_clock_gate u_state_gate (
      .clk      (clk),
      .en_i     (state_write[s]),
      .test_en_i(1'b0),
      .clk_o    (state_clk[s])
    );

    always_ff @(posedge state_clk[s] or negedge rst_n) begin
      if (!rst_n) begin
        bank_q <= '0;
      end else begin
        bank_q <= shown_new;
      end
    end

    assign shown_q[s]      = bank_q;
    assign invalid_q[s]    = bank_q.invalid;
    assign invalid_next[s] = state_write[s] ? entry_new.invalid : bank_q.invalid;

  end

  // The ring turns in every update, so the head is always the sensor being
  // updated and the engine needs no read multiplexer for these fields
  chb_clock_gate u_ring_gate (
    .clk      (clk),
    .en_i     (sample_live),
    .test_en_i(1'b0),
    .clk_o    (ring_clk)
  );

  always_ff @(posedge ring_clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
    end else begin
      ring_q <= {hidden_new, ring_q[NS-1:1]};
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
  logic [NS-1:0] hot_now;
  logic [NS-1:0] critical_now;
  logic [NS-1:0] hot_next;
  logic [NS-1:0] critical_next;
  logic          hot_rise_q;
  logic          critical_rise_q;
  logic          invalid_rise_q;
  logic          ext_active_q;
  logic          ext_out_q;
  logic          ext_out_next;

  always_comb begin
    for (int s = 0; s < NS; s++) begin
      hot_now[s]       = shown_q[s].hot;
      critical_now[s]  = shown_q[s].critical || invalid_q[s];
      hot_next[s]      = state_write[s] ? entry_new.hot : hot_now[s];
      critical_next[s] = state_write[s] ? entry_new.critical || entry_new.invalid
                                        : critical_now[s];
      temperature_o[s] = shown_q[s].temperature;
    end
  end

  assign ext_out_next = (cfg_i.ext_out_select[EXT_OUT_CRIT] && (|critical_now))
                     || (cfg_i.ext_out_select[EXT_OUT_EMERG] && emergency_i)
                     || (cfg_i.ext_out_select[EXT_OUT_LIMIT] && limit_exceeded_i)
                     || (cfg_i.ext_out_select[EXT_OUT_FAULT] && dvfs_fault_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_rise_q      <= 1'b0;
      critical_rise_q <= 1'b0;
      invalid_rise_q  <= 1'b0;
      ext_active_q    <= 1'b0;
      ext_out_q       <= 1'b0;
    end else begin
      hot_rise_q      <= |(hot_next & ~hot_now);
      critical_rise_q <= |(critical_next & ~critical_now);
      invalid_rise_q  <= |(invalid_next & ~invalid_q);
      ext_active_q    <= ext_in_i && cfg_i.ext_in_enable;
      ext_out_q       <= ext_out_next;
    end
  end

  assign hot_o        = hot_now[NCL-1:0];
  assign critical_o   = critical_now[NCL-1:0];
  assign ext_active_o = ext_active_q;
  assign ext_out_o    = ext_out_q;

  always_comb begin
    status_o = '0;
    for (int s = 0; s < NS; s++) begin
      status_o.temperature[s] = temperature_o[s];
      status_o.hot[s]         = hot_now[s];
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
  end

  a_invalid_is_critical :
  assert property (@(posedge clk) disable iff (!rst_n) (invalid_q & ~critical_now) == '0);

  a_filter_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_live && entry_new.primed |-> temperature != '0 && temperature != '1);

  a_unprimed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_live && !entry_old.primed |-> entry_old.filter == '0 && !entry_old.hot
                                         && !entry_old.critical);
`endif

endmodule
