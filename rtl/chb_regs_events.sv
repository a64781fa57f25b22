// ============================================================================
// chb_regs_events.sv : interrupt status, event counters and clear pulses
// ============================================================================

module chb_regs_events
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input logic clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input  logic                  write_i,
  input  logic [          15:0] page_i,
  input  logic [           7:0] block_i,
  input  logic [           7:0] word_i,
  // Only the low bits are defined in this group of registers
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [APB_DATA_W-1:0] wdata_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [APB_DATA_W-1:0] rdata_o,
  output logic                  hit_o,

  input logic [    NUM_CLUSTERS-1:0] droop_end_i,
  input logic [    NUM_CLUSTERS-1:0] emergency_i,
  input logic                        hot_rise_i,
  input logic                        crit_rise_i,
  input logic                        invalid_rise_i,
  input logic [ CFG.num_sensors-1:0] sensor_invalid_i,
  input logic                        power_overrun_i,
  input logic                        limit_overrun_i,
  input logic                        limit_exceeded_rise_i,
  input logic [CFG.num_clusters-1:0] dvfs_fault_i,
  input logic                        dvfs_fault_rise_i,
  input logic                        dvfs_timeout_i,
  input logic                        lns_overflow_i,
  input logic                        lns_underflow_i,
  input logic                        log_level_i,
  input logic                        log_drop_i,

  output logic [ CFG.num_sensors-1:0] sensor_clear_o,
  output logic [CFG.num_clusters-1:0] fault_clear_o,
  output logic                        irq_o
);

  localparam int unsigned NS = CFG.num_sensors;
  localparam int unsigned NCL = CFG.num_clusters;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  // ==========================================================================
  // Addresses
  // ==========================================================================
  localparam addr_t IRQ_STATUS_ADDR = 12'h010;
  localparam addr_t IRQ_ENABLE_ADDR = 12'h014;
  localparam addr_t LNS_STATUS_ADDR = 12'h018;
  localparam addr_t COUNT_BASE_ADDR = 12'h040;
  localparam addr_t SENSOR_INVALID_ADDR = 12'h6A4;
  localparam addr_t DVFS_FAULT_ADDR = 12'h914;

  localparam int unsigned NUM_IRQ = 14;
  localparam int unsigned NUM_COUNTERS = NUM_CLUSTERS + 3;
  localparam int unsigned COUNT_W = 16;

  // Interrupt status bits
  localparam int unsigned IRQ_DROOP_END = 0;
  localparam int unsigned IRQ_EMERGENCY = 1;
  localparam int unsigned IRQ_HOT = 2;
  localparam int unsigned IRQ_CRITICAL = 3;
  localparam int unsigned IRQ_SENSOR_INVALID = 4;
  localparam int unsigned IRQ_POWER_OVERRUN = 5;
  localparam int unsigned IRQ_LIMIT_OVERRUN = 6;
  localparam int unsigned IRQ_LIMIT_EXCEEDED = 7;
  localparam int unsigned IRQ_DVFS_FAULT = 8;
  localparam int unsigned IRQ_DVFS_TIMEOUT = 9;
  localparam int unsigned IRQ_LNS_OVERFLOW = 10;
  localparam int unsigned IRQ_LNS_UNDERFLOW = 11;
  localparam int unsigned IRQ_LOG_LEVEL = 12;
  localparam int unsigned IRQ_LOG_DROP = 13;

  // Decoder select order
  localparam int unsigned D_IRQ_STATUS = 0;
  localparam int unsigned D_IRQ_ENABLE = 1;
  localparam int unsigned D_LNS_STATUS = 2;
  localparam int unsigned D_SENSOR_INVALID = 3;
  localparam int unsigned D_DVFS_FAULT = 4;
  localparam int unsigned D_COUNT = 5;
  localparam int unsigned NUM_WORDS = D_COUNT + NUM_COUNTERS;

  function automatic addr_t [NUM_WORDS-1:0] word_addresses();
    addr_t [NUM_WORDS-1:0] address;
    address[D_IRQ_STATUS]     = IRQ_STATUS_ADDR;
    address[D_IRQ_ENABLE]     = IRQ_ENABLE_ADDR;
    address[D_LNS_STATUS]     = LNS_STATUS_ADDR;
    address[D_SENSOR_INVALID] = SENSOR_INVALID_ADDR;
    address[D_DVFS_FAULT]     = DVFS_FAULT_ADDR;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      address[D_COUNT+k] = COUNT_BASE_ADDR + addr_t'(4 * k);
    end
    return address;
  endfunction

  logic [   NUM_WORDS-1:0]              select;
  logic [   NUM_WORDS-1:0]              write_select;

  logic [NUM_CLUSTERS-1:0]              emergency_prev;
  logic [     NUM_IRQ-1:0]              irq_source;
  logic [     NUM_IRQ-1:0]              irq_status;
  logic [     NUM_IRQ-1:0]              irq_enable;
  logic [             1:0]              lns_status;
  logic [NUM_COUNTERS-1:0]              count_event;
  logic [NUM_COUNTERS-1:0][COUNT_W-1:0] count;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  chb_regs_decode #(
    .NUM_WORDS(NUM_WORDS),
    .ADDR     (word_addresses())
  ) u_decode (
    .page_i  (page_i),
    .block_i (block_i),
    .word_i  (word_i),
    .select_o(select)
  );

  assign write_select = {NUM_WORDS{write_i}} & select;
  assign hit_o        = |select;

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emergency_prev <= '0;
    end else begin
      emergency_prev <= emergency_i;
    end
  end

  always_comb begin
    irq_source                     = '0;
    irq_source[IRQ_DROOP_END]      = |droop_end_i;
    irq_source[IRQ_EMERGENCY]      = |(emergency_i & ~emergency_prev);
    irq_source[IRQ_HOT]            = hot_rise_i;
    irq_source[IRQ_CRITICAL]       = crit_rise_i;
    irq_source[IRQ_SENSOR_INVALID] = invalid_rise_i;
    irq_source[IRQ_POWER_OVERRUN]  = power_overrun_i;
    irq_source[IRQ_LIMIT_OVERRUN]  = limit_overrun_i;
    irq_source[IRQ_LIMIT_EXCEEDED] = limit_exceeded_rise_i;
    irq_source[IRQ_DVFS_FAULT]     = dvfs_fault_rise_i;
    irq_source[IRQ_DVFS_TIMEOUT]   = dvfs_timeout_i;
    irq_source[IRQ_LNS_OVERFLOW]   = lns_overflow_i;
    irq_source[IRQ_LNS_UNDERFLOW]  = lns_underflow_i;
    irq_source[IRQ_LOG_LEVEL]      = log_level_i;
    irq_source[IRQ_LOG_DROP]       = log_drop_i;
  end

  // ==========================================================================
  // Sticky status, interrupt and clear pulses
  // ==========================================================================
  // A set and a write-one-to-clear in the same cycle leave the bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status     <= '0;
      irq_enable     <= '0;
      lns_status     <= '0;
      irq_o          <= 1'b0;
      sensor_clear_o <= '0;
      fault_clear_o  <= '0;
    end else begin
      irq_status     <= (irq_status & ~({NUM_IRQ{write_select[D_IRQ_STATUS]}}
                                        & wdata_i[NUM_IRQ-1:0])) | irq_source;
      if (write_select[D_IRQ_ENABLE]) begin
        irq_enable <= wdata_i[NUM_IRQ-1:0];
      end
      lns_status     <= (lns_status & ~({2{write_select[D_LNS_STATUS]}} & wdata_i[1:0]))
                        | {lns_underflow_i, lns_overflow_i};
      irq_o <= |(irq_status & irq_enable);
      sensor_clear_o <= {NS{write_select[D_SENSOR_INVALID]}} & wdata_i[NS-1:0];
      fault_clear_o <= {NCL{write_select[D_DVFS_FAULT]}} & wdata_i[NCL-1:0];
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================
  assign count_event = {limit_overrun_i, power_overrun_i, dvfs_timeout_i, droop_end_i};

  // A clear in the same cycle as an event wins and the event is not counted.
  // The gate is also open while rst_n is low, so a reset without a falling
  // edge at power-up still clears the counter on the clock edges in reset.
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    logic               clear;
    logic               load;
    logic               count_clk;
    logic [  COUNT_W:0] next;
    logic [COUNT_W-1:0] value;

    // The carry out marks a saturated counter
    assign next  = {1'b0, value} + 1'b1;
    assign clear = write_select[D_COUNT+k];
    assign load  = clear || (count_event[k] && !next[COUNT_W]) || !rst_n;

    chb_clock_gate u_gate (
      .clk      (clk),
      .en_i     (load),
      .test_en_i(1'b0),
      .clk_o    (count_clk)
    );

    always_ff @(posedge count_clk or negedge rst_n) begin
      if (!rst_n) begin
        value <= '0;
      end else if (clear) begin
        value <= '0;
      end else begin
        value <= next[COUNT_W-1:0];
      end
    end

    assign count[k] = value;
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================
  always_comb begin
    rdata_o = '0;
    rdata_o |= {APB_DATA_W{select[D_IRQ_STATUS]}} & data_t'(irq_status);
    rdata_o |= {APB_DATA_W{select[D_IRQ_ENABLE]}} & data_t'(irq_enable);
    rdata_o |= {APB_DATA_W{select[D_LNS_STATUS]}} & data_t'(lns_status);
    rdata_o |= {APB_DATA_W{select[D_SENSOR_INVALID]}} & data_t'(sensor_invalid_i);
    rdata_o |= {APB_DATA_W{select[D_DVFS_FAULT]}} & data_t'(dvfs_fault_i);
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      rdata_o |= {APB_DATA_W{select[D_COUNT+k]}} & data_t'(count[k]);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) |irq_source |=> (irq_status & $past(
      irq_source
  )) == $past(
      irq_source
  ));

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_o == $past(
      |(irq_status & irq_enable)
  ));

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter_check
    a_counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
      count[k] == '1 && !write_select[D_COUNT+k] |=> count[k] == '1);

    a_counter_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
      !write_select[D_COUNT+k] |=> count[k] == $past(
        count[k]
    ) || count[k] == $past(
        count[k]
    ) + 1'b1);

    a_counter_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_select[D_COUNT+k] |=> count[k] == '0);
  end
`endif

endmodule
