// ============================================================================
// chb_gate_tb.sv : netlist reset from unknown flop state
// ============================================================================

`timescale 1ns / 1ps

module chb_gate_tb;

  localparam int unsigned NUM_CORES    = 32;
  localparam int unsigned NUM_CLUSTERS = 8;
  localparam int unsigned NUM_SENSORS  = 8;
  localparam int unsigned NUM_EVENTS   = 8;
  localparam int unsigned MARGIN_W     = 6;
  localparam int unsigned EVENT_INC_W  = 3;
  localparam int unsigned THROTTLE_W   = 3;
  localparam int unsigned RATIO_W      = 8;
  localparam int unsigned VCODE_W      = 8;
  localparam int unsigned SLEW_W       = 3;
  localparam int unsigned THERMAL_W    = 10;
  localparam int unsigned APB_ADDR_W   = 12;
  localparam int unsigned APB_DATA_W   = 32;
  localparam int unsigned EPOCH_CYCLES = 320;

  localparam real         HALF_PERIOD  = 1.563;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 8 * EPOCH_CYCLES;
  localparam int unsigned MARGIN_IDLE  = 63;
  localparam int unsigned THERMAL_IDLE = 300;
  localparam int unsigned LAST_ADDR    = (1 << APB_ADDR_W) - 4;

  // ==========================================================================
  // Ports
  // ==========================================================================
  logic                                           clk = 1'b0;
  logic                                           rst_n;

  logic [APB_ADDR_W-1:0]                          paddr;
  logic                                           psel;
  logic                                           penable;
  logic                                           pwrite;
  logic [APB_DATA_W-1:0]                          pwdata;
  logic [APB_DATA_W/8-1:0]                        pstrb;
  logic [2:0]                                     pprot;
  wire                                            pready;
  wire  [APB_DATA_W-1:0]                          prdata;
  wire                                            pslverr;

  logic [NUM_CORES*MARGIN_W-1:0]                  margin_code;
  logic [NUM_CORES*NUM_EVENTS*EVENT_INC_W-1:0]    event_inc;
  wire  [NUM_CORES*THROTTLE_W-1:0]                issue_throttle;

  wire  [NUM_CLUSTERS-1:0]                        clock_stretch;
  wire  [NUM_CLUSTERS*RATIO_W-1:0]                freq_ratio;
  wire  [NUM_CLUSTERS-1:0]                        freq_req;
  logic [NUM_CLUSTERS-1:0]                        freq_lock;
  wire  [NUM_CLUSTERS*VCODE_W-1:0]                volt_target;
  wire  [NUM_CLUSTERS*SLEW_W-1:0]                 volt_slew;
  wire  [NUM_CLUSTERS-1:0]                        volt_req;
  logic [NUM_CLUSTERS-1:0]                        volt_done;

  logic [NUM_SENSORS*THERMAL_W-1:0]               thermal_code;
  logic [NUM_SENSORS-1:0]                         thermal_valid;

  logic                                           ext_throttle_in;
  wire                                            ext_throttle_out;
  wire                                            irq;

  chb_top u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .paddr           (paddr),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pprot           (pprot),
    .pready          (pready),
    .prdata          (prdata),
    .pslverr         (pslverr),
    .margin_code     (margin_code),
    .event_inc       (event_inc),
    .issue_throttle  (issue_throttle),
    .clock_stretch   (clock_stretch),
    .freq_ratio      (freq_ratio),
    .freq_req        (freq_req),
    .freq_lock       (freq_lock),
    .volt_target     (volt_target),
    .volt_slew       (volt_slew),
    .volt_req        (volt_req),
    .volt_done       (volt_done),
    .thermal_code    (thermal_code),
    .thermal_valid   (thermal_valid),
    .ext_throttle_in (ext_throttle_in),
    .ext_throttle_out(ext_throttle_out),
    .irq             (irq)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // ==========================================================================
  // Output check
  // ==========================================================================
  int unsigned cycle;
  int unsigned reads;
  logic        sweep_done;

  task automatic expect_known(input string name, input logic [1023:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        $display("chb_gate_tb: FAIL %s[%0d] is %b in cycle %0d after reset (paddr 0x%03x)",
                 name, bit_index, value[bit_index], cycle, paddr);
        $fatal(1);
      end
    end
  endtask

  task automatic check_outputs();
    expect_known("issue_throttle",   issue_throttle,   $bits(issue_throttle));
    expect_known("clock_stretch",    clock_stretch,    $bits(clock_stretch));
    expect_known("freq_ratio",       freq_ratio,       $bits(freq_ratio));
    expect_known("freq_req",         freq_req,         $bits(freq_req));
    expect_known("volt_target",      volt_target,      $bits(volt_target));
    expect_known("volt_slew",        volt_slew,        $bits(volt_slew));
    expect_known("volt_req",         volt_req,         $bits(volt_req));
    expect_known("ext_throttle_out", ext_throttle_out, 1);
    expect_known("irq",              irq,              1);
    expect_known("pready",           pready,           1);
    expect_known("pslverr",          pslverr,          1);
    if (psel && penable && pready) begin
      expect_known("prdata", prdata, $bits(prdata));
      reads++;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Every flop starts at X. Inputs are idle from time zero, and one read of
  // every word address runs during the check so that prdata is seen for
  // each register.
  initial begin
    rst_n           = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    margin_code     = {NUM_CORES{MARGIN_W'(MARGIN_IDLE)}};
    event_inc       = '0;
    freq_lock       = '0;
    volt_done       = '0;
    thermal_code    = {NUM_SENSORS{THERMAL_W'(THERMAL_IDLE)}};
    thermal_valid   = '1;
    ext_throttle_in = 1'b0;
    reads           = 0;
    sweep_done      = 1'b0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();

      // One read per two cycles, from address 0 up
      if (psel && !penable) begin
        penable = 1'b1;
      end else if (!sweep_done && (!psel || pready)) begin
        if (psel && paddr == LAST_ADDR) begin
          psel       = 1'b0;
          penable    = 1'b0;
          sweep_done = 1'b1;
        end else begin
          paddr   = psel ? paddr + 4 : '0;
          psel    = 1'b1;
          penable = 1'b0;
        end
      end
    end

    if (reads != LAST_ADDR / 4 + 1) begin
      $display("chb_gate_tb: FAIL %0d reads completed, expected %0d", reads, LAST_ADDR / 4 + 1);
      $fatal(1);
    end
    $display("chb_gate_tb: PASS %0d cycles after reset, 11 outputs known, prdata known in %0d reads",
             CHECK_CYCLES, reads);
    $finish;
  end

endmodule
