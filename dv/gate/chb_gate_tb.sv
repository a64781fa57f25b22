// ============================================================================
// chb_gate_tb.sv : netlist X check from unknown flop state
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
  localparam int unsigned BOOT_RATIO   = 16;

  localparam real         HALF_PERIOD  = 1.563;
  localparam real         SAMPLE_DELAY = 1.2;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 8 * EPOCH_CYCLES;
  localparam int unsigned RUN_CYCLES   = 48 * EPOCH_CYCLES;
  localparam int unsigned SWEEPS_MIN   = 3;
  localparam int unsigned MAX_WRITES   = 1024;
  localparam int unsigned MARGIN_IDLE  = 63;
  localparam int unsigned THERMAL_IDLE = 300;
  localparam int unsigned LAST_ADDR    = (1 << APB_ADDR_W) - 4;
  localparam int unsigned WORDS        = LAST_ADDR / 4 + 1;

  localparam logic [8*12-1:0] TRAFFIC_SEED = "gate_traffic";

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
  wire  [NUM_CORES*VCODE_W-1:0]                   core_vtarget;
  wire  [NUM_CORES-1:0]                           core_vreq;
  logic [NUM_CORES-1:0]                           core_vdone;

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
    .core_vtarget    (core_vtarget),
    .core_vreq       (core_vreq),
    .core_vdone      (core_vdone),
    .thermal_code    (thermal_code),
    .thermal_valid   (thermal_valid),
    .ext_throttle_in (ext_throttle_in),
    .ext_throttle_out(ext_throttle_out),
    .irq             (irq)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // ==========================================================================
  // Run state
  // ==========================================================================
  string       settings_file;
  string       run_name;
  logic        programmed;
  int unsigned cycle;
  int unsigned reads;
  int unsigned sweeps;
  logic        sweep_done;
  logic        completing;
  logic        ready_seen;
  int          seed;

  // Write schedule from the case file
  int unsigned write_due     [0:MAX_WRITES-1];
  string       write_name    [0:MAX_WRITES-1];
  logic [11:0] write_addr    [0:MAX_WRITES-1];
  logic [31:0] write_data    [0:MAX_WRITES-1];
  logic        write_error   [0:MAX_WRITES-1];
  int unsigned write_count;
  int unsigned write_next;
  int unsigned writes_done;
  int unsigned last_write_cycle;
  int          write_active;

  // Features seen on the outputs
  int unsigned stretch_cycles;
  int unsigned full_throttle_cycles;
  int unsigned partial_throttle_cycles;
  int unsigned freq_requests;
  int unsigned volt_requests;
  int unsigned core_requests;
  int unsigned irq_cycles;
  int unsigned ext_out_cycles;
  int unsigned ratio_moves;
  logic [NUM_CLUSTERS-1:0] freq_req_last;
  logic [NUM_CLUSTERS-1:0] volt_req_last;
  logic [NUM_CORES-1:0]    core_vreq_last;

  function automatic int unsigned random_below(input int unsigned limit);
    return $unsigned($random(seed)) % limit;
  endfunction

  function automatic int unsigned random_between(input int unsigned low, input int unsigned high);
    return low + random_below(high - low + 1);
  endfunction

  // ==========================================================================
  // Output check
  // ==========================================================================
  task automatic expect_known(input string name, input logic [1023:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        $display("chb_gate_tb: FAIL %s[%0d] is %b in cycle %0d after reset, %s settings",
                 name, bit_index, value[bit_index], cycle, run_name);
        $display("chb_gate_tb: bus psel %b penable %b pwrite %b paddr 0x%03x", psel, penable,
                 pwrite, paddr);
        if (programmed && writes_done > 0) begin
          $display("chb_gate_tb: %0d of %0d writes of %s done, last %s in cycle %0d", writes_done,
                   write_count, settings_file, write_name[writes_done-1], last_write_cycle);
        end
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
    expect_known("core_vtarget",     core_vtarget,     $bits(core_vtarget));
    expect_known("core_vreq",        core_vreq,        $bits(core_vreq));
    expect_known("ext_throttle_out", ext_throttle_out, 1);
    expect_known("irq",              irq,              1);
    expect_known("pready",           pready,           1);
    expect_known("pslverr",          pslverr,          1);
  endtask

  // The access phase is sampled late in its cycle, because pslverr also
  // depends on the setup flop that the completing edge clears.
  task automatic check_transfer();
    if (pready) ready_seen = 1'b1;
    completing = psel && penable && pready;
    if (!completing) return;

    if (!pwrite) begin
      expect_known("prdata", prdata, $bits(prdata));
      reads++;
    end else if (write_active >= 0) begin
      if (pslverr !== write_error[write_active]) begin
        $display("chb_gate_tb: FAIL write of %s (0x%03x = 0x%08x) in cycle %0d",
                 write_name[write_active], write_addr[write_active], write_data[write_active],
                 cycle);
        $display("chb_gate_tb: PSLVERR %b, expected %b", pslverr, write_error[write_active]);
        $fatal(1);
      end
      writes_done++;
      last_write_cycle = cycle;
    end
  endtask

  task automatic count_features();
    if (clock_stretch != '0) stretch_cycles++;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (issue_throttle[core*THROTTLE_W+:THROTTLE_W] == '1) full_throttle_cycles++;
      else if (issue_throttle[core*THROTTLE_W+:THROTTLE_W] != '0) partial_throttle_cycles++;
      if (core_vreq[core] && !core_vreq_last[core]) core_requests++;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      if (freq_req[cluster] && !freq_req_last[cluster]) freq_requests++;
      if (volt_req[cluster] && !volt_req_last[cluster]) volt_requests++;
      if (freq_ratio[cluster*RATIO_W+:RATIO_W] != RATIO_W'(BOOT_RATIO)) ratio_moves++;
    end
    freq_req_last  = freq_req;
    volt_req_last  = volt_req;
    core_vreq_last = core_vreq;
    if (irq) irq_cycles++;
    if (ext_throttle_out) ext_out_cycles++;
  endtask

  // ==========================================================================
  // Write schedule
  // ==========================================================================
  // A line that is neither blank, nor a comment, nor a whole entry stops the run
  task automatic load_settings();
    int    file;
    int    items;
    int    first;
    string line;
    string name;
    int unsigned due;
    logic [11:0] addr;
    logic [31:0] data;
    int unsigned error;

    file = $fopen(settings_file, "r");
    if (file == 0) begin
      $display("chb_gate_tb: FAIL cannot open settings file %s", settings_file);
      $fatal(1);
    end

    write_count = 0;
    while ($fgets(line, file) != 0) begin
      first = 0;
      while (first < line.len() && (line[first] == " " || line[first] == "\t")) first++;
      if (first == line.len() || line[first] == "#" || line[first] == "\n" || line[first] == "\r")
        continue;

      items = $sscanf(line, "%d %s %h %h %d", due, name, addr, data, error);
      if (items != 5 || (^{addr, data}) === 1'bx || error > 1) begin
        $display("chb_gate_tb: FAIL bad line in %s: %s", settings_file, line);
        $fatal(1);
      end
      if (write_count == MAX_WRITES) begin
        $display("chb_gate_tb: FAIL more than %0d writes in %s", MAX_WRITES, settings_file);
        $fatal(1);
      end
      if (write_count > 0 && due < write_due[write_count-1]) begin
        $display("chb_gate_tb: FAIL write of %s in %s is due before the one above it", name,
                 settings_file);
        $fatal(1);
      end

      write_due[write_count]   = due;
      write_name[write_count]  = name;
      write_addr[write_count]  = addr;
      write_data[write_count]  = data;
      write_error[write_count] = error[0];
      write_count++;
    end
    $fclose(file);

    if (write_count == 0) begin
      $display("chb_gate_tb: FAIL no writes in %s", settings_file);
      $fatal(1);
    end
  endtask

  // ==========================================================================
  // Bus master
  // ==========================================================================
  task automatic start_read(input logic [11:0] addr);
    paddr        = addr;
    pwrite       = 1'b0;
    pstrb        = '0;
    psel         = 1'b1;
    penable      = 1'b0;
    write_active = -1;
  endtask

  task automatic start_write(input int unsigned index);
    paddr        = write_addr[index];
    pwdata       = write_data[index];
    pwrite       = 1'b1;
    pstrb        = '1;
    psel         = 1'b1;
    penable      = 1'b0;
    write_active = index;
  endtask

  logic [11:0] read_addr;

  task automatic drive_bus();
    if (psel && !penable) begin
      penable = 1'b1;
      return;
    end
    if (psel && !completing) return;

    // Writes wait for pready, since a setup phase in the synchronized reset is refused
    if (programmed && ready_seen && write_next < write_count
        && cycle >= write_due[write_next]) begin
      start_write(write_next);
      write_next++;
    end else if (!sweep_done) begin
      start_read(read_addr);
      if (read_addr == LAST_ADDR) begin
        sweeps++;
        sweep_done = !programmed;
      end
      read_addr = read_addr + 4;
    end else begin
      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  // ==========================================================================
  // Margin traffic
  // ==========================================================================
  // Depths 0 to 9 are emergencies and 19 to 26 warnings under every threshold
  // set of the case file. Quiet codes of 40 and up clear all of them.
  int unsigned margin_gap   [0:NUM_CLUSTERS-1];
  int unsigned margin_left  [0:NUM_CLUSTERS-1];
  int unsigned margin_depth [0:NUM_CLUSTERS-1];
  logic [3:0]  margin_cores [0:NUM_CLUSTERS-1];

  task automatic drive_margins();
    int unsigned kind;
    int unsigned code;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      if (margin_left[cluster] > 0) begin
        margin_left[cluster]--;
      end else if (margin_gap[cluster] > 0) begin
        margin_gap[cluster]--;
      end else begin
        kind = random_below(100);
        margin_depth[cluster] = kind < 35 ? random_below(10) :
                                kind < 80 ? random_between(19, 26) : random_between(27, 39);
        margin_left[cluster]  = random_between(1, 80);
        margin_cores[cluster] = 4'(random_between(1, 15));
        margin_gap[cluster]   = random_between(100, 1500);
      end

      for (int lane = 0; lane < 4; lane++) begin
        if (margin_left[cluster] > 0 && margin_cores[cluster][lane])
          code = margin_depth[cluster] + random_below(4);
        else
          code = random_between(40, 63);
        margin_code[(4*cluster+lane)*MARGIN_W+:MARGIN_W] = MARGIN_W'(code);
      end
    end
  endtask

  // ==========================================================================
  // Thermal traffic
  // ==========================================================================
  int unsigned sensor_code    [0:NUM_SENSORS-1];
  int unsigned sensor_target  [0:NUM_SENSORS-1];
  int unsigned sensor_hold    [0:NUM_SENSORS-1];
  int unsigned sensor_gap     [0:NUM_SENSORS-1];
  int unsigned sensor_invalid [0:NUM_SENSORS-1];
  int unsigned sensor_fault   [0:NUM_SENSORS-1];

  task automatic drive_sensors();
    int unsigned step;
    for (int sensor = 0; sensor < NUM_SENSORS; sensor++) begin
      if (sensor_hold[sensor] == 0) begin
        sensor_target[sensor] = random_between(420, 720);
        sensor_hold[sensor]   = random_between(150, 900);
      end else begin
        sensor_hold[sensor]--;
      end

      step = random_between(0, 3);
      if (sensor_code[sensor] + step < sensor_target[sensor]) sensor_code[sensor] += step;
      else if (sensor_code[sensor] > sensor_target[sensor] + step) sensor_code[sensor] -= step;
      else sensor_code[sensor] = sensor_target[sensor];

      if (sensor_invalid[sensor] > 0) begin
        sensor_invalid[sensor]--;
      end else if (sensor_gap[sensor] > 0) begin
        sensor_gap[sensor]--;
      end else begin
        sensor_invalid[sensor] = random_between(20, 200);
        sensor_fault[sensor]   = random_below(3);
        sensor_gap[sensor]     = random_between(1500, 5000);
      end

      thermal_valid[sensor] = 1'b1;
      thermal_code[sensor*THERMAL_W+:THERMAL_W] = THERMAL_W'(sensor_code[sensor]);
      if (sensor_invalid[sensor] > 0) begin
        case (sensor_fault[sensor])
          0:       thermal_valid[sensor] = 1'b0;
          1:       thermal_code[sensor*THERMAL_W+:THERMAL_W] = '0;
          default: thermal_code[sensor*THERMAL_W+:THERMAL_W] = '1;
        endcase
      end
    end
  endtask

  // ==========================================================================
  // Activity traffic
  // ==========================================================================
  int unsigned activity_level [0:NUM_CLUSTERS-1];

  task automatic drive_events();
    logic [31:0] bits;
    int unsigned increment;
    int unsigned level;
    if (cycle % EPOCH_CYCLES == 0) begin
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
        activity_level[cluster] = random_below(8);
    end

    for (int field = 0; field < NUM_CORES * NUM_EVENTS; field++) begin
      if (field % 10 == 0) bits = $random(seed);
      increment = bits[2:0];
      bits      = bits >> 3;
      level     = activity_level[field / (NUM_EVENTS * 4)];
      if (increment > level) increment = level;
      event_inc[field*EVENT_INC_W+:EVENT_INC_W] = EVENT_INC_W'(increment);
    end
  endtask

  // ==========================================================================
  // Regulator and PLL responders
  // ==========================================================================
  typedef enum logic [2:0] {IDLE, BUSY, IGNORED, ACKED, FALLING} responder_phase_t;

  responder_phase_t rail_phase    [0:2*NUM_CLUSTERS-1];
  int unsigned      rail_count    [0:2*NUM_CLUSTERS-1];
  logic             rail_stuck    [0:2*NUM_CLUSTERS-1];
  logic             rail_req_last [0:2*NUM_CLUSTERS-1];
  logic             rail_ack      [0:2*NUM_CLUSTERS-1];

  task automatic step_rail(input int rail, input logic req);
    int unsigned kind;
    case (rail_phase[rail])
      IDLE: begin
        if (req && !rail_req_last[rail]) begin
          kind = random_below(100);
          rail_stuck[rail] = 1'b0;
          if (kind < 78) begin
            // In time
            rail_count[rail] = random_between(2, 40);
            rail_phase[rail] = BUSY;
          end else if (kind < 86) begin
            // After the timeout
            rail_count[rail] = random_between(600, 1400);
            rail_phase[rail] = BUSY;
          end else if (kind < 94) begin
            // Never
            rail_phase[rail] = IGNORED;
          end else begin
            // Stuck acknowledge
            rail_count[rail] = random_between(2, 40);
            rail_stuck[rail] = 1'b1;
            rail_phase[rail] = BUSY;
          end
        end else if (!req && random_below(20000) == 0) begin
          // Unasked acknowledge
          rail_ack[rail]   = 1'b1;
          rail_count[rail] = random_between(3, 10);
          rail_phase[rail] = FALLING;
        end
      end
      BUSY: begin
        if (rail_count[rail] > 0) rail_count[rail]--;
        if (rail_count[rail] == 0) begin
          rail_ack[rail]   = 1'b1;
          rail_phase[rail] = ACKED;
        end
      end
      IGNORED: begin
        if (!req) rail_phase[rail] = IDLE;
      end
      ACKED: begin
        if (!req) begin
          rail_count[rail] = rail_stuck[rail] ? random_between(400, 3000) : random_between(1, 4);
          rail_phase[rail] = FALLING;
        end
      end
      default: begin
        if (rail_count[rail] > 0) rail_count[rail]--;
        if (rail_count[rail] == 0) begin
          rail_ack[rail]   = 1'b0;
          rail_phase[rail] = IDLE;
        end
      end
    endcase
    rail_req_last[rail] = req;
  endtask

  // ==========================================================================
  // Core regulator responder
  // ==========================================================================
  // A few dones come after the core step timeout, so the netlist also runs
  // through core timeouts, retries and uncertain cores.
  responder_phase_t core_phase    [0:NUM_CORES-1];
  int unsigned      core_count    [0:NUM_CORES-1];
  logic             core_req_seen [0:NUM_CORES-1];

  task automatic step_core(input int core, input logic req);
    case (core_phase[core])
      IDLE: begin
        if (req && !core_req_seen[core]) begin
          core_count[core] = random_below(100) < 96 ? random_between(2, 12)
                                                    : random_between(600, 1400);
          core_phase[core] = BUSY;
        end
      end
      BUSY: begin
        if (core_count[core] > 0) core_count[core]--;
        if (core_count[core] == 0) begin
          core_vdone[core] = 1'b1;
          core_phase[core] = ACKED;
        end
      end
      ACKED: begin
        if (!req) begin
          core_count[core] = random_between(1, 4);
          core_phase[core] = FALLING;
        end
      end
      default: begin
        if (core_count[core] > 0) core_count[core]--;
        if (core_count[core] == 0) begin
          core_vdone[core] = 1'b0;
          core_phase[core] = IDLE;
        end
      end
    endcase
    core_req_seen[core] = req;
  endtask

  task automatic drive_responders();
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      step_rail(cluster, volt_req[cluster]);
      step_rail(NUM_CLUSTERS + cluster, freq_req[cluster]);
      volt_done[cluster] = rail_ack[cluster];
      freq_lock[cluster] = rail_ack[NUM_CLUSTERS+cluster];
    end
    for (int core = 0; core < NUM_CORES; core++) step_core(core, core_vreq[core]);
  endtask

  // ==========================================================================
  // External throttle traffic
  // ==========================================================================
  int unsigned ext_gap;

  task automatic drive_ext();
    if (ext_gap > 0) begin
      ext_gap--;
    end else begin
      ext_throttle_in = !ext_throttle_in;
      ext_gap         = ext_throttle_in ? random_between(50, 600) : random_between(300, 2500);
    end
  endtask

  task automatic drive_traffic();
    drive_margins();
    drive_sensors();
    drive_events();
    drive_responders();
    drive_ext();
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Every flop starts at X, and the inputs are idle until reset is released
  initial begin
    int unsigned run_cycles;

    programmed   = $value$plusargs("settings=%s", settings_file);
    run_name     = programmed ? "programmed" : "reset";
    run_cycles   = programmed ? RUN_CYCLES : CHECK_CYCLES;
    seed         = TRAFFIC_SEED[31:0] ^ TRAFFIC_SEED[63:32] ^ TRAFFIC_SEED[95:64];
    write_count  = 0;
    write_next   = 0;
    writes_done  = 0;
    write_active = -1;
    if (programmed) load_settings();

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
    core_vdone      = '0;
    thermal_code    = {NUM_SENSORS{THERMAL_W'(THERMAL_IDLE)}};
    thermal_valid   = '1;
    ext_throttle_in = 1'b0;
    reads           = 0;
    sweeps          = 0;
    sweep_done      = 1'b0;
    completing      = 1'b0;
    ready_seen      = 1'b0;
    read_addr       = '0;
    freq_req_last   = '0;
    volt_req_last   = '0;
    core_vreq_last  = '0;
    ext_gap         = random_between(300, 2500);
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      margin_gap[cluster]  = random_between(100, 1500);
      margin_left[cluster] = 0;
    end
    for (int sensor = 0; sensor < NUM_SENSORS; sensor++) begin
      sensor_code[sensor]    = THERMAL_IDLE;
      sensor_hold[sensor]    = 0;
      sensor_invalid[sensor] = 0;
      sensor_gap[sensor]     = random_between(1500, 5000);
    end
    for (int rail = 0; rail < 2 * NUM_CLUSTERS; rail++) begin
      rail_phase[rail]    = IDLE;
      rail_ack[rail]      = 1'b0;
      rail_req_last[rail] = 1'b0;
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      core_phase[core]    = IDLE;
      core_req_seen[core] = 1'b0;
    end

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < run_cycles; cycle++) begin
      @(negedge clk);
      if (programmed) drive_traffic();
      drive_bus();

      #(SAMPLE_DELAY);
      check_outputs();
      check_transfer();
      if (programmed) count_features();
    end

    if (!programmed && reads != WORDS) begin
      $display("chb_gate_tb: FAIL %0d reads completed, expected %0d", reads, WORDS);
      $fatal(1);
    end
    if (programmed) begin
      if (writes_done != write_count) begin
        $display("chb_gate_tb: FAIL %0d of %0d writes of %s completed", writes_done, write_count,
                 settings_file);
        $fatal(1);
      end
      if (sweeps < SWEEPS_MIN) begin
        $display("chb_gate_tb: FAIL %0d read sweeps started, expected at least %0d", sweeps,
                 SWEEPS_MIN);
        $fatal(1);
      end
      $display("chb_gate_tb: stretch cycles                    %0d", stretch_cycles);
      $display("chb_gate_tb: core cycles at full throttle      %0d", full_throttle_cycles);
      $display("chb_gate_tb: core cycles at partial throttle   %0d", partial_throttle_cycles);
      $display("chb_gate_tb: frequency requests                %0d", freq_requests);
      $display("chb_gate_tb: voltage requests                  %0d", volt_requests);
      $display("chb_gate_tb: core voltage requests             %0d", core_requests);
      $display("chb_gate_tb: irq cycles                        %0d", irq_cycles);
      $display("chb_gate_tb: ext_throttle_out cycles           %0d", ext_out_cycles);
      $display("chb_gate_tb: cluster cycles off the boot ratio %0d", ratio_moves);
      if (stretch_cycles == 0 || full_throttle_cycles == 0 || partial_throttle_cycles == 0
          || freq_requests == 0 || volt_requests == 0 || core_requests == 0 || irq_cycles == 0
          || ext_out_cycles == 0 || ratio_moves == 0) begin
        $display("chb_gate_tb: FAIL the programmed settings left a feature unused");
        $fatal(1);
      end
    end

    $display("chb_gate_tb: PASS %s settings, %0d cycles after reset, %0d writes, 13 outputs known,",
             run_name, run_cycles, writes_done);
    $display("chb_gate_tb: prdata known in %0d reads", reads);
    $finish;
  end

endmodule
