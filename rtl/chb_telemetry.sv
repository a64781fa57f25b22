// ============================================================================
// chb_telemetry.sv : energy counters, droop log and log interrupts
// ============================================================================

module chb_telemetry
  import chb_pkg::*;
#(
  parameter chb_cfg_t    CFG    = CHB_CFG_DEFAULT,
  parameter int unsigned LOST_W = 4
) (
  input logic clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic epoch_last_i,

  input  logic          [CFG.num_clusters-1:0][LNS_W-1:0] cluster_power_i,
  output logic                                            alog_req_valid_o,
  input  logic                                            alog_req_ready_i,
  output chb_alog_req_t                                   alog_req_o,
  input  logic                                            alog_rsp_valid_i,
  // Results stay below 2^32 and the sign of a power is not used
  /* verilator lint_off UNUSEDSIGNAL */
  input  chb_alog_rsp_t                                   alog_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input logic                        rec_valid_i,
  input chb_droop_rec_t              rec_i,
  input logic           [LOST_W-1:0] rec_lost_i,

  input  logic                  bus_setup_i,
  input  logic                  bus_read_i,
  input  logic                  bus_write_i,
  input  logic [TEL_WORD_W-1:0] bus_word_i,
  // Only the low bits of the level register are defined
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [APB_DATA_W-1:0] bus_wdata_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [APB_DATA_W-1:0] bus_rdata_o,
  output logic                  bus_late_o,
  output logic [APB_DATA_W-1:0] bus_late_rdata_o,
  output logic                  bus_error_o,

  output logic log_level_o,
  output logic log_drop_o
);

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned CLUSTER_W = $bits(rec_i.cluster);
  localparam int unsigned HALF_W = ENERGY_W / 2;
  localparam int unsigned ENERGY_ADDR_W = CLUSTER_W + 1;
  localparam int unsigned ENERGY_WORDS = 2 * NCL;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned LEVEL_W = 6;
  localparam int unsigned DROPS_W = 16;
  localparam int unsigned RECORD_W = $bits(chb_droop_rec_t);

  localparam logic [CLUSTER_W-1:0] CLUSTER_LAST = CLUSTER_W'(NCL - 1);
  localparam logic [LEVEL_W-1:0] LEVEL_RESET = LEVEL_W'(16);
  localparam logic HALF_LOW = 1'b0;
  localparam logic HALF_HIGH = 1'b1;

  // Word offsets in the telemetry page
  localparam logic [TEL_WORD_W-1:0] W_POP = TEL_WORD_W'(16);
  localparam logic [TEL_WORD_W-1:0] W_COUNT = TEL_WORD_W'(17);
  localparam logic [TEL_WORD_W-1:0] W_DROPS = TEL_WORD_W'(18);
  localparam logic [TEL_WORD_W-1:0] W_LEVEL = TEL_WORD_W'(19);

  typedef logic [APB_DATA_W-1:0] data_t;

  // ==========================================================================
  // Register decode
  // ==========================================================================
  logic energy_hit;
  logic energy_low_hit;
  logic energy_high_hit;
  logic pop_hit;
  logic count_hit;
  logic drops_hit;
  logic level_hit;

  assign energy_hit = (bus_word_i[TEL_WORD_W-1:4] == '0);
  assign energy_low_hit = energy_hit && !bus_word_i[0];
  assign energy_high_hit = energy_hit && bus_word_i[0];
  assign pop_hit = (bus_word_i == W_POP);
  assign count_hit = (bus_word_i == W_COUNT);
  assign drops_hit = (bus_word_i == W_DROPS);
  assign level_hit = (bus_word_i == W_LEVEL);

  assign bus_error_o = (bus_read_i && !(energy_hit || pop_hit || count_hit || drops_hit || level_hit))
                    || (bus_write_i && !(drops_hit || level_hit));

  // ==========================================================================
  // Antilog requests
  // ==========================================================================
  // One request is outstanding at a time, and the next one is offered only
  // once the adder has taken the low half of the last response. A response
  // then always finds the adder free, because it comes two cycles after its
  // request and the low-half write is at most one cycle late.
  typedef enum logic [1:0] {
    STEP_IDLE,
    STEP_LOW,
    STEP_SUM,
    STEP_HIGH
  } step_t;

  step_t                 step;
  logic                  request_active;
  logic  [CLUSTER_W-1:0] request_cluster;
  logic                  request_open;
  logic                  request_taken;
  logic                  outstanding;
  logic                  response_hit;

  assign request_open  = request_active && !outstanding && (step != STEP_LOW);
  assign request_taken = request_open && alog_req_ready_i;
  assign response_hit  = alog_rsp_valid_i && (alog_rsp_i.src == ALOG_SRC_TELEMETRY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_active  <= 1'b0;
      request_cluster <= '0;
    end else if (epoch_last_i) begin
      request_active  <= 1'b1;
      request_cluster <= '0;
    end else if (request_taken) begin
      request_active  <= (request_cluster != CLUSTER_LAST);
      request_cluster <= request_cluster + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (request_taken) begin
      outstanding <= 1'b1;
    end else if (response_hit) begin
      outstanding <= 1'b0;
    end
  end

  assign alog_req_valid_o = request_open;
  assign alog_req_o.src   = ALOG_SRC_TELEMETRY;
  assign alog_req_o.tag   = CONV_TAG_W'(request_cluster);
  // Compares instead of an indexed multiplexer, which maps to about twice the cells
  always_comb begin
    alog_req_o.value = '0;
    for (int c = 0; c < NCL; c++) begin
      if (request_cluster == CLUSTER_W'(c)) alog_req_o.value |= chb_lns_t'(cluster_power_i[c]);
    end
  end

  // ==========================================================================
  // Counter read port
  // ==========================================================================
  // A low-word read in its setup phase, and a high-word read that still
  // waits for the holding register, take the port. Setup phases are never
  // back to back, so the update waits at most one cycle for each step.
  logic                     low_hit_setup;
  logic                     hold_pending;
  logic [    CLUSTER_W-1:0] hold_cluster;
  logic                     hold_forced;
  logic                     bus_port;
  logic                     low_wanted;
  logic                     high_wanted;
  logic                     low_go;
  logic                     high_go;
  logic                     hold_free;
  logic                     hold_serve;
  logic [    CLUSTER_W-1:0] bus_cluster;
  logic [    CLUSTER_W-1:0] low_cluster;
  logic [    CLUSTER_W-1:0] update_cluster;
  logic                     counter_read;
  logic [ENERGY_ADDR_W-1:0] counter_read_addr;
  logic [       HALF_W-1:0] counter_read_data;
  logic [ ENERGY_WORDS-1:0] written;
  logic                     read_written;
  logic [       HALF_W-1:0] stored;

  assign bus_cluster = bus_word_i[CLUSTER_W:1];
  assign low_hit_setup = bus_setup_i && energy_low_hit;
  assign hold_forced = bus_setup_i && energy_high_hit && hold_pending;
  assign bus_port = low_hit_setup || hold_forced;
  assign low_wanted = (step == STEP_LOW) || response_hit;
  assign high_wanted = (step == STEP_SUM) || (step == STEP_HIGH);
  assign low_go = low_wanted && !bus_port;
  assign high_go = high_wanted && !bus_port;
  assign hold_free = hold_pending && !bus_port && !low_wanted && !high_wanted;

  // The update's own high-half read serves a waiting holding register of the
  // same counter, which keeps the pair consistent across the update
  assign hold_serve    = hold_forced || hold_free
                      || (high_go && hold_pending && (update_cluster == hold_cluster));

  assign low_cluster = response_hit ? alog_rsp_i.tag[CLUSTER_W-1:0] : update_cluster;
  assign counter_read = bus_port || low_go || high_go || hold_free;

  always_comb begin
    counter_read_addr = {hold_cluster, HALF_HIGH};
    if (low_hit_setup) begin
      counter_read_addr = {bus_cluster, HALF_LOW};
    end else if (low_go) begin
      counter_read_addr = {low_cluster, HALF_LOW};
    end else if (high_go) begin
      counter_read_addr = {update_cluster, HALF_HIGH};
    end
  end

  // A half-word never written since reset reads as 0. The flag is picked with
  // a decoded mask for the same reason as the request value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_written <= 1'b0;
    end else begin
      read_written <= counter_read && |(written & (ENERGY_WORDS'(1) << counter_read_addr));
    end
  end

  assign stored = {HALF_W{read_written}} & counter_read_data;

  // ==========================================================================
  // Shared adder
  // ==========================================================================
  // The addend register takes the response and then the low sum, which waits
  // there when a bus read takes the port in the sum cycle. With the high-half
  // read it takes the carry, so the same adder also forms the high half.
  logic                     high_stage;
  logic                     adder_load;
  logic                     adder_clk;
  logic [       HALF_W-1:0] adder;
  logic                     carry;
  logic                     carry_out;
  logic [         HALF_W:0] low_sum;
  logic                     counter_write;
  logic [ENERGY_ADDR_W-1:0] counter_write_addr;
  logic [       HALF_W-1:0] counter_write_data;

  assign low_sum    = {1'b0, stored} + {1'b0, adder};
  assign carry_out  = (step == STEP_SUM) ? low_sum[HALF_W] : carry;
  assign adder_load = response_hit || (step == STEP_SUM) || high_go;

  chb_clock_gate u_gate_adder (
    .clk      (clk),
    .en_i     (adder_load),
    .test_en_i(1'b0),
    .clk_o    (adder_clk)
  );

  always_ff @(posedge adder_clk) begin
    if (response_hit) begin
      adder <= alog_rsp_i.res[HALF_W-1:0];
    end else if (high_go) begin
      adder <= HALF_W'(carry_out);
    end else begin
      adder <= low_sum[HALF_W-1:0];
      carry <= low_sum[HALF_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step           <= STEP_IDLE;
      update_cluster <= '0;
      high_stage     <= 1'b0;
    end else begin
      high_stage <= high_go;
      if (response_hit) begin
        update_cluster <= alog_rsp_i.tag[CLUSTER_W-1:0];
      end
      case (step)
        STEP_IDLE: begin
          if (response_hit) begin
            step <= low_go ? STEP_SUM : STEP_LOW;
          end
        end
        STEP_LOW: begin
          if (low_go) begin
            step <= STEP_SUM;
          end
        end
        STEP_SUM: begin
          step <= high_go ? STEP_IDLE : STEP_HIGH;
        end
        default: begin
          if (high_go) begin
            step <= STEP_IDLE;
          end
        end
      endcase
    end
  end

  // The low half is written with the high-half read, and the high half on
  // the next edge
  assign counter_write      = high_go || high_stage;
  assign counter_write_addr = {update_cluster, high_stage ? HALF_HIGH : HALF_LOW};

  assign counter_write_data = (high_stage || step == STEP_SUM) ? low_sum[HALF_W-1:0] : adder;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (counter_write) begin
      written[counter_write_addr] <= 1'b1;
    end
  end

  // No access in reset. A reset held from time zero reaches the flops only at
  // the first clock edge, and that edge must not see their power-up state.
  chb_ram_1r1w #(
    .WIDTH (HALF_W),
    .DEPTH (ENERGY_WORDS),
    .ADDR_W(ENERGY_ADDR_W)
  ) u_energy_ram (
    .clk         (clk),
    .write_en_i  (counter_write && rst_n),
    .write_addr_i(counter_write_addr),
    .write_mask_i('1),
    .write_data_i(counter_write_data),
    .read_en_i   (counter_read && rst_n),
    .read_addr_i (counter_read_addr),
    .read_data_o (counter_read_data)
  );

  // ==========================================================================
  // Holding register
  // ==========================================================================
  // A low-word read leaves the high half to be fetched into the holding
  // register in a later cycle. A high-word read in the meantime forces the
  // fetch in its setup phase and returns the fetched word directly.
  logic              hold_fill;
  logic              hold_clk;
  logic [HALF_W-1:0] hold_n;
  logic [HALF_W-1:0] hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_pending <= 1'b0;
      hold_cluster <= '0;
      hold_fill    <= 1'b0;
    end else begin
      if (low_hit_setup) begin
        hold_pending <= 1'b1;
        hold_cluster <= bus_cluster;
      end else if (hold_serve) begin
        hold_pending <= 1'b0;
      end
      hold_fill <= hold_serve;
    end
  end

  chb_clock_gate u_gate_hold (
    .clk      (clk),
    .en_i     (hold_fill || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (hold_clk)
  );

  always_ff @(posedge hold_clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_n <= '1;
    end else begin
      hold_n <= ~stored;
    end
  end

  assign hold = ~hold_n;

  // ==========================================================================
  // Droop log
  // ==========================================================================
  // The oldest entry is held in the head register and the rest in the
  // register file. A record goes straight to the head when the head empties
  // and the file holds nothing, so the file is read only at words it holds,
  // never at the word being written.
  logic [   PTR_W-1:0] read_ptr;
  logic [   PTR_W-1:0] write_ptr;
  logic [   PTR_W-1:0] file_count;
  logic                file_empty;
  logic                head_valid;
  logic [ COUNT_W-1:0] log_count;
  logic                log_full;
  logic                pop_armed;
  logic                pop;
  logic                log_write;
  logic                record_dropped;
  logic                to_head;
  logic                to_file;
  logic                refill;
  logic                refill_stage;
  logic                head_clk;
  logic [RECORD_W-1:0] head_entry;
  logic [RECORD_W-1:0] file_entry;
  logic [RECORD_W-1:0] head_value;

  assign file_count     = write_ptr - read_ptr;
  assign file_empty     = (file_count == '0);
  assign log_count      = COUNT_W'(file_count) + COUNT_W'(head_valid);
  assign log_full       = head_valid && (file_count == PTR_W'(LOG_DEPTH - 1));

  // A pop removes the entry only if the log held one when the read data was
  // sampled, so a read that returned 0 never removes a later record
  assign pop            = bus_read_i && pop_hit && pop_armed;
  assign log_write      = rec_valid_i && (!log_full || pop);
  assign record_dropped = rec_valid_i && log_full && !pop;
  assign to_head        = log_write && (!head_valid || (pop && file_empty));
  assign to_file        = log_write && !to_head;
  assign refill         = pop && !file_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr     <= '0;
      write_ptr    <= '0;
      head_valid   <= 1'b0;
      pop_armed    <= 1'b0;
      refill_stage <= 1'b0;
    end else begin
      if (refill) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (to_file) begin
        write_ptr <= write_ptr + 1'b1;
      end
      head_valid   <= to_head || (head_valid && !(pop && file_empty));
      pop_armed    <= bus_setup_i && pop_hit && head_valid;
      refill_stage <= refill;
    end
  end

  // The refill read is issued in the access phase of the pop, and in the
  // cycle after it the head is taken from the read data
  chb_clock_gate u_gate_head (
    .clk      (clk),
    .en_i     (to_head || refill_stage),
    .test_en_i(1'b0),
    .clk_o    (head_clk)
  );

  always_ff @(posedge head_clk) begin
    head_entry <= refill_stage ? file_entry : rec_i;
  end

  assign head_value = refill_stage ? file_entry : head_entry;

  chb_ram_1r1w #(
    .WIDTH(RECORD_W),
    .DEPTH(LOG_DEPTH)
  ) u_log_ram (
    .clk         (clk),
    .write_en_i  (to_file && rst_n),
    .write_addr_i(write_ptr),
    .write_mask_i('1),
    .write_data_i(rec_i),
    .read_en_i   (refill && rst_n),
    .read_addr_i (read_ptr),
    .read_data_o (file_entry)
  );

  // ==========================================================================
  // Lost records
  // ==========================================================================
  logic [   LOST_W:0] lost_count;
  logic [  DROPS_W:0] drops_sum;
  logic               drops_clear;
  logic               drops_clk;
  logic [DROPS_W-1:0] drops_n;
  logic [DROPS_W-1:0] drops;

  assign lost_count  = (LOST_W + 1)'(rec_lost_i) + (LOST_W + 1)'(record_dropped);
  assign drops_sum   = drops + DROPS_W'(lost_count);
  assign drops_clear = bus_write_i && drops_hit;

  chb_clock_gate u_gate_drops (
    .clk      (clk),
    .en_i     (drops_clear || (lost_count != '0) || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (drops_clk)
  );

  always_ff @(posedge drops_clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_n <= '1;
    end else if (drops_clear) begin
      drops_n <= ~DROPS_W'(lost_count);
    end else if (drops_sum[DROPS_W]) begin
      drops_n <= '0;
    end else begin
      drops_n <= ~drops_sum[DROPS_W-1:0];
    end
  end

  assign drops = ~drops_n;

  // ==========================================================================
  // Log level and interrupt sources
  // ==========================================================================
  logic [LEVEL_W-1:0] level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= LEVEL_RESET;
    end else if (bus_write_i && level_hit) begin
      level <= bus_wdata_i[LEVEL_W-1:0];
    end
  end

  assign log_level_o = (level != '0) && (LEVEL_W'(log_count) >= level);
  assign log_drop_o  = (lost_count != '0);

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Counter words come from the register file in the access phase, and every
  // other word from flops in the setup phase
  always_comb begin
    bus_rdata_o = '0;
    bus_rdata_o |= {APB_DATA_W{pop_hit && head_valid}} & data_t'(head_value);
    bus_rdata_o |= {APB_DATA_W{count_hit}} & data_t'(log_count);
    bus_rdata_o |= {APB_DATA_W{drops_hit}} & data_t'(drops);
    bus_rdata_o |= {APB_DATA_W{level_hit}} & data_t'(level);
  end

  // Late read selects are loaded in the setup phase, so no path runs from the
  // APB inputs to prdata
  logic late_low;
  logic late_high;
  logic late_stored;
  logic late_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_low  <= 1'b0;
      late_high <= 1'b0;
    end else begin
      late_low  <= bus_setup_i && energy_low_hit;
      late_high <= bus_setup_i && energy_high_hit;
    end
  end

  assign bus_late_o  = late_low || late_high;

  // A high-word read in the fetch cycle takes the fetched word, as the low one does
  assign late_stored = late_low || (late_high && hold_fill);
  assign late_held   = late_high && !hold_fill;

  always_comb begin
    bus_late_rdata_o = '0;
    bus_late_rdata_o |= {APB_DATA_W{late_stored}} & data_t'(stored);
    bus_late_rdata_o |= {APB_DATA_W{late_held}} & data_t'(hold);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (NCL <= (1 << CLUSTER_W) && NCL <= NUM_CLUSTERS)
    else $error("chb_telemetry: more clusters than the record holds");
    assert (RECORD_W == APB_DATA_W)
    else $error("chb_telemetry: a log entry must fill one register");
  end

  // Antilog handshake
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    alog_req_valid_o && !alog_req_ready_i && !epoch_last_i
    |=> alog_req_valid_o && $stable(
      alog_req_o
  ));

  a_requests_end_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_last_i |-> !request_active);

  a_response_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) response_hit |-> outstanding);

  a_response_of_last_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    response_hit |-> alog_rsp_i.tag[CLUSTER_W-1:0] == CLUSTER_W'(request_cluster - 1'b1));

  a_response_finds_adder_free :
  assert property (@(posedge clk) disable iff (!rst_n) response_hit |-> step == STEP_IDLE);

  a_updates_done_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_last_i |-> step == STEP_IDLE && !outstanding && !high_stage);

  // Counter register file
  a_step_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    step == STEP_LOW || step == STEP_HIGH |-> !bus_port);

  a_one_write_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(high_go && high_stage));

  // Log pointers and count
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= COUNT_W'(LOG_DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_write && log_full |-> pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  a_no_pop_in_refill :
  assert property (@(posedge clk) disable iff (!rst_n) refill_stage |-> !pop);

  a_count_follows_traffic :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> log_count == $past(
      log_count
  ) + COUNT_W'($past(
      log_write
  )) - COUNT_W'($past(
      pop
  )));

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) record_dropped |-> log_full && !pop);

  a_every_record_kept_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid_i |-> log_write != record_dropped);

  // Holding register
  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_fill |=> $stable(hold));

  a_hold_takes_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) hold_fill |=> hold == $past(stored));

  // Drop counter
  a_drops_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) drops == '1 && !drops_clear |=> drops == '1);
`endif

endmodule
