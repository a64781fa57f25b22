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
  output logic                  bus_error_o,

  output logic log_level_o,
  output logic log_drop_o
);

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned CLUSTER_W = $bits(rec_i.cluster);
  localparam int unsigned HALF_W = ENERGY_W / 2;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned LEVEL_W = 6;
  localparam int unsigned DROPS_W = 16;
  localparam int unsigned RECORD_W = $bits(chb_droop_rec_t);

  localparam logic [CLUSTER_W-1:0] CLUSTER_LAST = CLUSTER_W'(NCL - 1);
  localparam logic [LEVEL_W-1:0] LEVEL_RESET = LEVEL_W'(16);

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
  logic pop_hit;
  logic count_hit;
  logic drops_hit;
  logic level_hit;

  assign energy_hit = (bus_word_i[TEL_WORD_W-1:4] == '0);
  assign energy_low_hit = energy_hit && !bus_word_i[0];
  assign pop_hit = (bus_word_i == W_POP);
  assign count_hit = (bus_word_i == W_COUNT);
  assign drops_hit = (bus_word_i == W_DROPS);
  assign level_hit = (bus_word_i == W_LEVEL);

  assign bus_error_o = (bus_read_i && !(energy_hit || pop_hit || count_hit || drops_hit || level_hit))
                    || (bus_write_i && !(drops_hit || level_hit));

  // ==========================================================================
  // Antilog requests
  // ==========================================================================
  logic                 request_active;
  logic [CLUSTER_W-1:0] request_cluster;
  logic                 request_taken;

  assign request_taken = request_active && alog_req_ready_i;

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

  assign alog_req_valid_o = request_active;
  assign alog_req_o.src   = ALOG_SRC_TELEMETRY;
  assign alog_req_o.tag   = CONV_TAG_W'(request_cluster);
  assign alog_req_o.value = chb_lns_t'(cluster_power_i[request_cluster]);

  // ==========================================================================
  // Shared adder
  // ==========================================================================
  // The 64-bit add is split over two cycles. The low half is added in the
  // response cycle and the high half takes the carry one cycle later, when
  // both halves are written together.
  logic [      NCL-1:0][ENERGY_W-1:0] energy;
  logic [CLUSTER_W-1:0]               ring_position;

  logic                               response_hit;
  logic [   HALF_W-1:0]               response_low;
  logic [     HALF_W:0]               low_sum;

  logic                               sum_valid;
  logic [   HALF_W-1:0]               sum_low;
  logic                               sum_carry;
  logic [   HALF_W-1:0]               sum_high;
  logic [ ENERGY_W-1:0]               energy_next;

  assign response_hit = alog_rsp_valid_i && (alog_rsp_i.src == ALOG_SRC_TELEMETRY);

  // A response that meets a write adds to slot 1, because the ring moves on
  // the edge that ends the write
  assign response_low = sum_valid ? energy[1][HALF_W-1:0] : energy[0][HALF_W-1:0];
  assign low_sum      = response_low + alog_rsp_i.res[HALF_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= response_hit;
    end
  end

  always_ff @(posedge clk) begin
    sum_low   <= low_sum[HALF_W-1:0];
    sum_carry <= low_sum[HALF_W];
  end

  assign sum_high    = energy[0][ENERGY_W-1:HALF_W] + HALF_W'(sum_carry);
  assign energy_next = {sum_high, sum_low};

  // ==========================================================================
  // Energy counters
  // ==========================================================================
  // The counters form a ring that moves one slot per update, so the adder
  // always works on slot 0 and needs no counter select. Responses come back
  // in request order, and ring_position is the cluster in slot 0.
  logic                         ring_clk;
  logic [NCL-1:0][ENERGY_W-1:0] ring_in;

  chb_clock_gate u_gate_ring (
    .clk      (clk),
    .en_i     (sum_valid || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (ring_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_position <= '0;
    end else if (sum_valid) begin
      ring_position <= (ring_position == CLUSTER_LAST) ? '0 : ring_position + 1'b1;
    end
  end

  // Reset flops have an inverted output only. Even slots hold the complement
  // of their counter and odd slots the true value, so each slot feeds the
  // next from its output pin without an inverter.
  for (genvar slot = 0; slot < NCL; slot++) begin : g_counter
    localparam bit INVERTED = (slot % 2 == 0);

    logic [ENERGY_W-1:0] stored;

    always_ff @(posedge ring_clk or negedge rst_n) begin
      if (!rst_n) begin
        stored <= INVERTED ? '1 : '0;
      end else begin
        stored <= ring_in[slot];
      end
    end

    if (slot > 0) begin : g_shift
      assign ring_in[slot-1] = ~stored;
    end

    assign energy[slot] = INVERTED ? ~stored : stored;
  end

  assign ring_in[NCL-1] = (NCL % 2 == 1) ? ~energy_next : energy_next;

  // ==========================================================================
  // Holding register
  // ==========================================================================
  // Loaded on the edge that ends the setup phase of a low-word read, the same
  // edge on which the APB slave samples the low word
  logic [CLUSTER_W-1:0] bus_cluster;
  logic [  CLUSTER_W:0] bus_offset;
  logic [CLUSTER_W-1:0] bus_slot;
  logic [      NCL-1:0] bus_select;
  logic [ ENERGY_W-1:0] bus_energy;
  logic                 hold_load;
  logic                 hold_clk;
  logic [   HALF_W-1:0] hold_n;
  logic [   HALF_W-1:0] hold;

  assign bus_cluster = bus_word_i[CLUSTER_W:1];
  assign bus_offset = {1'b0, bus_cluster} - {1'b0, ring_position};
  assign bus_slot    = bus_offset[CLUSTER_W] ? bus_offset[CLUSTER_W-1:0] + CLUSTER_W'(NCL)
                                             : bus_offset[CLUSTER_W-1:0];

  for (genvar slot = 0; slot < NCL; slot++) begin : g_bus_select
    assign bus_select[slot] = (bus_slot == CLUSTER_W'(slot));
  end

  always_comb begin
    bus_energy = '0;
    for (int slot = 0; slot < NCL; slot++) begin
      bus_energy |= {ENERGY_W{bus_select[slot]}} & energy[slot];
    end
  end

  assign hold_load = bus_setup_i && energy_low_hit;

  chb_clock_gate u_gate_hold (
    .clk      (clk),
    .en_i     (hold_load || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (hold_clk)
  );

  always_ff @(posedge hold_clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_n <= '1;
    end else begin
      hold_n <= ~bus_energy[ENERGY_W-1:HALF_W];
    end
  end

  assign hold = ~hold_n;

  // ==========================================================================
  // Droop log
  // ==========================================================================
  logic [     PTR_W:0] head;
  logic [     PTR_W:0] tail;
  logic [ COUNT_W-1:0] log_count;
  logic                log_empty;
  logic                log_full;
  logic                pop_armed;
  logic                pop;
  logic                log_write;
  logic                record_dropped;
  logic [RECORD_W-1:0] head_entry;

  assign log_count      = COUNT_W'(tail - head);
  assign log_empty      = (head == tail);
  assign log_full       = log_count[PTR_W];

  // A pop removes the entry only if the log held one when the read data was
  // sampled, so a read that returned 0 never removes a later record
  assign pop            = bus_read_i && pop_hit && pop_armed;
  assign log_write      = rec_valid_i && (!log_full || pop);
  assign record_dropped = rec_valid_i && log_full && !pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head      <= '0;
      tail      <= '0;
      pop_armed <= 1'b0;
    end else begin
      if (pop) begin
        head <= head + 1'b1;
      end
      if (log_write) begin
        tail <= tail + 1'b1;
      end
      pop_armed <= bus_setup_i && pop_hit && !log_empty;
    end
  end

  chb_ram_1r1w #(
    .WIDTH(RECORD_W),
    .DEPTH(LOG_DEPTH)
  ) u_log_ram (
    .clk         (clk),
    .write_en_i  (log_write),
    .write_addr_i(tail[PTR_W-1:0]),
    .write_mask_i('1),
    .write_data_i(rec_i),
    .read_en_i   (1'b1),
    .read_addr_i (head[PTR_W-1:0]),
    .read_data_o (head_entry)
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
  always_comb begin
    bus_rdata_o = '0;
    bus_rdata_o |= {APB_DATA_W{energy_low_hit}} & data_t'(bus_energy[HALF_W-1:0]);
    bus_rdata_o |= {APB_DATA_W{energy_hit && bus_word_i[0]}} & data_t'(hold);
    bus_rdata_o |= {APB_DATA_W{pop_hit && !log_empty}} & data_t'(head_entry);
    bus_rdata_o |= {APB_DATA_W{count_hit}} & data_t'(log_count);
    bus_rdata_o |= {APB_DATA_W{drops_hit}} & data_t'(drops);
    bus_rdata_o |= {APB_DATA_W{level_hit}} & data_t'(level);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (NCL <= (1 << CLUSTER_W) && NCL <= NUM_CLUSTERS)
    else $error("chb_telemetry: more clusters than the record holds");
    assert (NCL >= 2)
    else $error("chb_telemetry: the counter ring needs two slots");
    assert (RECORD_W == APB_DATA_W)
    else $error("chb_telemetry: a log entry must fill one register");
  end

  logic [3:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 4'(alog_req_valid_o && alog_req_ready_i) - 4'(response_hit);
    end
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
  assert property (@(posedge clk) disable iff (!rst_n) response_hit |-> outstanding != '0);

  logic [CLUSTER_W-1:0] response_cluster;

  assign response_cluster = !sum_valid                    ? ring_position
                          : ring_position == CLUSTER_LAST ? '0
                          :                                 ring_position + 1'b1;

  a_response_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    response_hit |-> alog_rsp_i.tag[CLUSTER_W-1:0] == response_cluster);

  a_updates_done_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_last_i |-> !sum_valid && outstanding == '0 && ring_position == '0);

  // Log pointers and count
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= COUNT_W'(LOG_DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) log_write && log_full |-> pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !log_empty);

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
  assert property (@(posedge clk) disable iff (!rst_n) !hold_load |=> $stable(hold));

  a_hold_matches_low :
  assert property (@(posedge clk) disable iff (!rst_n) hold_load |=> hold == $past(
      bus_energy[ENERGY_W-1:HALF_W]
  ));

  // Drop counter
  a_drops_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) drops == '1 && !drops_clear |=> drops == '1);
`endif

endmodule
