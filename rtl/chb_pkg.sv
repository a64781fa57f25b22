// ============================================================================
// chb_pkg.sv : Chambal-PCU shared types and configuration
// ============================================================================

package chb_pkg;

  // ==========================================================================
  // Product sizes
  // ==========================================================================
  localparam int unsigned NUM_CORES = 32;
  localparam int unsigned NUM_CLUSTERS = 8;
  localparam int unsigned CORES_PER_CLUSTER = 4;
  localparam int unsigned NUM_SENSORS = 8;
  localparam int unsigned NUM_EVENTS = 8;
  localparam int unsigned NUM_OP_POINTS = 16;
  localparam int unsigned EPOCH_CYCLES = 320;

  localparam int unsigned MARGIN_W = 6;
  localparam int unsigned EVENT_INC_W = 3;
  localparam int unsigned THROTTLE_W = 3;
  localparam int unsigned RATIO_W = 8;
  localparam int unsigned VCODE_W = 8;
  localparam int unsigned SLEW_W = 3;
  localparam int unsigned TRIM_W = 4;
  localparam int unsigned DROPOUT_W = 6;
  localparam int unsigned THERMAL_W = 10;
  localparam int unsigned EPOCH_CYCLE_W = 9;
  localparam int unsigned TIMESTAMP_W = 32;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned ACTIVITY_W = 24;
  localparam int unsigned ENERGY_W = 64;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned TEL_WORD_W = 6;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Counts and DVFS timer sizes may be reduced for proofs; the product is 32
  // cores in 8 clusters with a 12-bit DVFS timer counting ticks of 32 visits
  typedef struct packed {
    int unsigned num_cores;
    int unsigned num_clusters;
    int unsigned num_sensors;
    int unsigned epoch_cycles;
    int unsigned boot_ratio;
    int unsigned boot_vcode;
    int unsigned boot_core_vcode;
    int unsigned dvfs_tick_shift;
    int unsigned dvfs_timer_w;
  } chb_cfg_t;

  localparam chb_cfg_t CHB_CFG_DEFAULT = '{
      num_cores: NUM_CORES,
      num_clusters: NUM_CLUSTERS,
      num_sensors: NUM_SENSORS,
      epoch_cycles: EPOCH_CYCLES,
      boot_ratio: 16,
      boot_vcode: 64,
      boot_core_vcode: 64,
      dvfs_tick_shift: 5,
      dvfs_timer_w: 12
  };

  // ==========================================================================
  // LNS word
  // ==========================================================================
  localparam int unsigned LNS_INT_W = 5;
  localparam int unsigned LNS_FRAC_W = 10;
  localparam int unsigned LNS_LOG_W = LNS_INT_W + LNS_FRAC_W;
  localparam int unsigned LNS_W = LNS_LOG_W + 2;
  localparam int unsigned LNS_EXT_W = 6;
  localparam int unsigned LNS_TAG_W = 7;
  localparam int unsigned LNS_LATENCY_MAX = 8;

  localparam logic signed [LNS_LOG_W-1:0] LNS_LOG_MAX = {1'b0, {(LNS_LOG_W - 1) {1'b1}}};
  localparam logic signed [LNS_LOG_W-1:0] LNS_LOG_MIN = {1'b1, {(LNS_LOG_W - 1) {1'b0}}};

  // Log field is two's complement Q5.10
  typedef struct packed {
    logic                        zero;
    logic                        sign;
    logic signed [LNS_LOG_W-1:0] log_mag;
  } chb_lns_t;

  localparam chb_lns_t LNS_ZERO = '{zero: 1'b1, sign: 1'b0, log_mag: '0};
  localparam chb_lns_t LNS_ONE = '{zero: 1'b0, sign: 1'b0, log_mag: '0};

  typedef enum logic [2:0] {
    LNS_OP_MUL   = 3'd0,
    LNS_OP_DIV   = 3'd1,
    LNS_OP_ADD   = 3'd2,
    LNS_OP_SUB   = 3'd3,
    LNS_OP_SCALE = 3'd4
  } chb_lns_op_e;

  // Arbiter port numbers, carried back in the response
  localparam logic LNS_SRC_POWER = 1'b0;
  localparam logic LNS_SRC_LIMIT = 1'b1;

  typedef struct packed {
    logic                 src;
    logic [LNS_TAG_W-1:0] tag;
    chb_lns_op_e          op;
    logic                 ext;
    chb_lns_t             a;
    logic [LNS_EXT_W-1:0] a_ext;
    chb_lns_t             b;
    logic signed [7:0]    coef;
    logic [3:0]           shift;
  } chb_lns_req_t;

  typedef struct packed {
    logic                 src;
    logic [LNS_TAG_W-1:0] tag;
    chb_lns_t             res;
    logic [LNS_EXT_W-1:0] res_ext;
    logic                 overflow;
    logic                 underflow;
  } chb_lns_rsp_t;

  // ==========================================================================
  // Converters
  // ==========================================================================
  localparam int unsigned LOG_IN_W = 24;
  localparam int unsigned LOG_EXP_W = 6;
  localparam int unsigned CONV_TAG_W = 6;
  localparam int unsigned ALOG_OUT_W = 48;
  localparam int unsigned ALOG_FRAC_W = 16;
  localparam int unsigned ALOG_SIG_W = 13;

  typedef struct packed {
    logic [CONV_TAG_W-1:0]       tag;
    logic [LOG_IN_W-1:0]         value;
    logic signed [LOG_EXP_W-1:0] exponent;
  } chb_log_req_t;

  typedef struct packed {
    logic [CONV_TAG_W-1:0] tag;
    chb_lns_t              res;
    logic                  overflow;
    logic                  underflow;
  } chb_log_rsp_t;

  localparam logic ALOG_SRC_LIMIT = 1'b0;
  localparam logic ALOG_SRC_TELEMETRY = 1'b1;

  typedef struct packed {
    logic                  src;
    logic [CONV_TAG_W-1:0] tag;
    chb_lns_t              value;
  } chb_alog_req_t;

  typedef struct packed {
    logic                  src;
    logic [CONV_TAG_W-1:0] tag;
    logic [ALOG_OUT_W-1:0] res;
    logic                  sign;
  } chb_alog_rsp_t;

  // ==========================================================================
  // Fast-path settings (take effect at once)
  // ==========================================================================
  typedef struct packed {
    logic [NUM_CLUSTERS-1:0][MARGIN_W-1:0] warn_threshold;
    logic [NUM_CLUSTERS-1:0][MARGIN_W-1:0] emerg_threshold;
    logic [7:0]                            debounce;
  } chb_margin_cfg_t;

  typedef struct packed {
    logic [THROTTLE_W-1:0] warn_level;
    logic [THROTTLE_W-1:0] crit_level;
    logic [THROTTLE_W-1:0] ext_level;
    logic [15:0]           hold;
    logic [15:0]           dwell;
    logic [7:0]            slot_len;
  } chb_droop_cfg_t;

  typedef struct packed {
    logic [2:0]           filter_shift;
    logic [THERMAL_W-1:0] hot_set;
    logic [THERMAL_W-1:0] hot_clear;
    logic [THERMAL_W-1:0] crit_set;
    logic [THERMAL_W-1:0] crit_clear;
    logic [7:0]           invalid_limit;
    logic                 ext_in_enable;
    logic [3:0]           ext_out_select;
  } chb_thermal_cfg_t;

  // External throttle output source select bits
  localparam int unsigned EXT_OUT_CRIT = 0;
  localparam int unsigned EXT_OUT_EMERG = 1;
  localparam int unsigned EXT_OUT_LIMIT = 2;
  localparam int unsigned EXT_OUT_FAULT = 3;

  // ==========================================================================
  // Computation settings (active copies, swapped at a committed boundary)
  // ==========================================================================
  typedef struct packed {
    logic [NUM_EVENTS-1:0][3:0] mantissa;
    logic [NUM_EVENTS-1:0][2:0] shift;
  } chb_act_cfg_t;

  typedef struct packed {
    logic signed [LOG_EXP_W-1:0] act_exponent;
    logic [VCODE_W-1:0]          volt_offset;
    logic signed [LOG_EXP_W-1:0] volt_exponent;
    logic signed [7:0]           leak_b_coef;
    logic [3:0]                  leak_b_shift;
    logic signed [7:0]           leak_c_coef;
    logic [3:0]                  leak_c_shift;
  } chb_power_cfg_t;

  typedef struct packed {
    logic                 enable;
    logic [LNS_LOG_W-1:0] log_f_min;
    logic [LNS_LOG_W-1:0] log_f_max;
    logic [LNS_LOG_W-1:0] log_f_hot;
    logic [LNS_LOG_W-1:0] log_f_ext;
    logic [LNS_LOG_W-1:0] log_f_safe;
  } chb_limit_cfg_t;

  // ==========================================================================
  // Settings register files
  // ==========================================================================
  // Settings that one unit reads one word at a time sit in a two-slot register
  // file of the register block. A reader names a word with its read enable and
  // gets the active slot on the next cycle.
  localparam int unsigned SET_SLOT_W = 23;
  localparam int unsigned SET_ADDR_W = 5;

  typedef logic [SET_ADDR_W-1:0] chb_set_addr_t;
  typedef logic [SET_SLOT_W-1:0] chb_set_data_t;

  // Power model file
  localparam chb_set_addr_t PSET_LOG_C = 5'd0;
  localparam chb_set_addr_t PSET_LEAK_A = 5'd1;
  localparam int unsigned NUM_POWER_SET = 2;

  // Limit controller file, windows in WIN_SHORT, WIN_LONG order
  localparam chb_set_addr_t LSET_LIMIT = 5'd0;
  localparam chb_set_addr_t LSET_ALPHA = 5'd2;
  localparam chb_set_addr_t LSET_KEEP = 5'd4;
  localparam chb_set_addr_t LSET_CURRENT_MAX = 5'd6;
  localparam chb_set_addr_t LSET_GAIN = 5'd7;
  localparam chb_set_addr_t LSET_WEIGHT = 5'd8;
  localparam int unsigned NUM_LIMIT_SET = 16;

  // Window index into limit, log_alpha and log_keep
  localparam int unsigned WIN_SHORT = 0;
  localparam int unsigned WIN_LONG = 1;

  // Limit controller result destinations, carried in the upper four tag bits
  typedef enum logic [3:0] {
    LIMIT_DST_DECAY    = 4'd0,
    LIMIT_DST_CAP      = 4'd1,
    LIMIT_DST_AVERAGE  = 4'd2,
    LIMIT_DST_HEADROOM = 4'd3,
    LIMIT_DST_BUDGET   = 4'd4,
    LIMIT_DST_SHARE    = 4'd5,
    LIMIT_DST_TERM     = 4'd6,
    LIMIT_DST_TEMP     = 4'd7,
    LIMIT_DST_GRANT    = 4'd8,
    LIMIT_DST_GAIN     = 4'd9
  } chb_limit_dst_e;

  typedef struct packed {
    logic [NUM_OP_POINTS-1:0][RATIO_W-1:0] op_ratio;
    logic [NUM_OP_POINTS-1:0][VCODE_W-1:0] op_vcode;
    logic [DROPOUT_W-1:0]                  dropout;
    logic [SLEW_W-1:0]                     volt_slew;
    logic [15:0]                           volt_timeout;
    logic [15:0]                           pll_timeout;
    logic [15:0]                           drain_time;
    logic [SLEW_W-1:0]                     core_slew;
    logic [15:0]                           core_timeout;
    logic [RATIO_W-1:0]                    safe_ratio;
    logic [RATIO_W-1:0]                    hot_ratio;
    logic [RATIO_W-1:0]                    ext_ratio;
    logic                                  manual_enable;
    logic [NUM_CLUSTERS-1:0][RATIO_W-1:0]  manual_ratio;
  } chb_dvfs_cfg_t;

  // ==========================================================================
  // Unit status and event pulses towards the register block
  // ==========================================================================
  localparam int unsigned DROOP_TIME_W = 23;
  localparam int unsigned DROOP_LOST_W = $clog2(NUM_CLUSTERS + 1);

  typedef struct packed {
    logic [2:0]              cluster;
    logic [DROOP_TIME_W-1:0] timestamp;
    logic [MARGIN_W-1:0]     min_code;
  } chb_droop_rec_t;

  typedef struct packed {
    logic [NUM_CLUSTERS-1:0]                            warning;
    logic [NUM_CLUSTERS-1:0]                            emergency;
    logic [NUM_CLUSTERS-1:0]                            event_end;
    logic [NUM_CLUSTERS-1:0][DROOP_TIME_W+MARGIN_W-1:0] last_event;
  } chb_margin_status_t;

  typedef struct packed {
    logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0] level;
    logic [NUM_CLUSTERS-1:0]                 stretch;
  } chb_droop_status_t;

  typedef struct packed {
    logic [NUM_SENSORS-1:0][THERMAL_W-1:0] temperature;
    logic [NUM_SENSORS-1:0]                hot;
    logic [NUM_SENSORS-1:0]                critical;
    logic [NUM_SENSORS-1:0]                invalid;
    logic                                  ext_active;
    logic                                  hot_rise;
    logic                                  crit_rise;
    logic                                  invalid_rise;
  } chb_thermal_status_t;

  typedef struct packed {
    logic [NUM_CLUSTERS-1:0][LNS_W-1:0] cluster_power;
    logic [LNS_W-1:0]                   die_power;
    logic [EPOCH_CYCLE_W-1:0]           finish_cycle;
    logic                               overrun;
  } chb_power_status_t;

  typedef struct packed {
    logic [1:0][LNS_W+LNS_EXT_W-1:0]        average;
    logic [1:0][LNS_W-1:0]                  headroom;
    logic [1:0]                             exceeded;
    logic [NUM_CLUSTERS-1:0][LNS_LOG_W-1:0] log_f;
    logic [NUM_CLUSTERS-1:0]                clamped;
    logic [NUM_CLUSTERS-1:0]                current_limited;
    logic [EPOCH_CYCLE_W-1:0]               finish_cycle;
    logic                                   overrun;
    logic                                   exceeded_rise;
  } chb_limit_status_t;

  typedef struct packed {
    logic [NUM_CLUSTERS-1:0][RATIO_W-1:0] ratio;
    logic [NUM_CLUSTERS-1:0][VCODE_W-1:0] vcode;
    logic [NUM_CLUSTERS-1:0]              busy;
    logic [NUM_CLUSTERS-1:0]              fault;
    logic [NUM_CLUSTERS-1:0]              stuck;
    logic [NUM_CORES-1:0][VCODE_W-1:0]    core_vcode;
    logic [NUM_CORES-1:0]                 core_req;
    logic [NUM_CORES-1:0]                 core_uncertain;
    logic [NUM_CORES-1:0]                 core_cause;
    logic                                 timeout_pulse;
    logic                                 fault_rise;
  } chb_dvfs_status_t;

  typedef struct packed {
    logic overflow;
    logic underflow;
  } chb_lns_status_t;

endpackage
