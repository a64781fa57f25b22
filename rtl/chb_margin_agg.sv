// ============================================================================
// chb_margin_agg.sv : margin thresholds, warning debounce, droop events
// ============================================================================

module chb_margin_agg
  import chb_pkg::*;
#(
  parameter chb_cfg_t CFG = CHB_CFG_DEFAULT
) (
  input  logic                                                    clk,
  // The clock gates also open while rst_n is low
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                                    rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  chb_margin_cfg_t                                         cfg_i,
  input  logic               [   CFG.num_cores-1:0][MARGIN_W-1:0] code_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Droop records keep bits 25:3 of the timestamp only
  input  logic               [     TIMESTAMP_W-1:0]               timestamp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic               [CFG.num_clusters-1:0]               emergency_o,
  output logic               [CFG.num_clusters-1:0]               warning_o,
  output logic                                                    rec_valid_o,
  output chb_droop_rec_t                                          rec_o,
  input  logic                                                    rec_ready_i,
  output logic               [    DROOP_LOST_W-1:0]               rec_lost_o,
  output chb_margin_status_t                                      status_o
);

  localparam int unsigned NC = CFG.num_cores;
  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned CPC = NC / NCL;
  localparam int unsigned CLUSTER_W = $bits(rec_o.cluster);
  localparam int unsigned EVENT_W = DROOP_TIME_W + MARGIN_W;
  localparam int unsigned COUNT_W = $bits(cfg_i.debounce);

  typedef logic [MARGIN_W-1:0] code_t;
  typedef logic [EVENT_W-1:0] event_t;

  // ==========================================================================
  // Comparators and input register
  // ==========================================================================
  code_t [NCL-1:0] code_min;
  code_t [NCL-1:0] cluster_min;
  logic  [NCL-1:0] raw_warning;
  logic  [NCL-1:0] emergency;

  // Thresholds are compared with the cluster minimum instead of every channel,
  // which gives the same flags with two comparators per cluster
  always_comb begin
    code_t [CPC-1:0] tree;
    for (int c = 0; c < NCL; c++) begin
      for (int k = 0; k < CPC; k++) tree[k] = code_i[c*CPC+k];
      for (int span = 1; span < CPC; span *= 2) begin
        for (int k = 0; k + span < CPC; k += 2 * span) begin
          if (tree[k+span] < tree[k]) tree[k] = tree[k+span];
        end
      end
      code_min[c] = tree[0];
    end
  end

  // The register holds the minimum and both flags per cluster instead of all
  // 32 codes, so the comparison is made before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_min <= '1;
      raw_warning <= '0;
      emergency   <= '0;
    end else begin
      cluster_min <= code_min;
      for (int c = 0; c < NCL; c++) begin
        raw_warning[c] <= code_min[c] <= cfg_i.warn_threshold[c];
        emergency[c]   <= code_min[c] <= cfg_i.emerg_threshold[c];
      end
    end
  end

  // The droop sequencer loads level 7 from these on the next edge
  assign emergency_o = emergency;

  // ==========================================================================
  // Warning debounce
  // ==========================================================================
  logic [    NCL-1:0]              warning_q;
  logic [    NCL-1:0][COUNT_W-1:0] debounce_count;
  logic [COUNT_W-1:0]              debounce_last;

  // Debounce counts down from N - 1 over a mismatching run, and N = 0 acts as 1
  assign debounce_last = (cfg_i.debounce == '0) ? '0 : cfg_i.debounce - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warning_q      <= '0;
      debounce_count <= '0;
    end else begin
      for (int c = 0; c < NCL; c++) begin
        if (raw_warning[c] == warning_q[c] || debounce_count[c] == '0) begin
          debounce_count[c] <= debounce_last;
          warning_q[c]      <= raw_warning[c];
        end else begin
          debounce_count[c] <= debounce_count[c] - 1'b1;
        end
      end
    end
  end

  assign warning_o = warning_q;

  // ==========================================================================
  // Droop events
  // ==========================================================================
  logic   [NCL-1:0]                   event_active;
  logic   [NCL-1:0]                   event_start;
  logic   [NCL-1:0]                   event_finish;
  code_t  [NCL-1:0]                   event_min;
  logic   [NCL-1:0]                   start_clk;
  logic   [NCL-1:0][DROOP_TIME_W-1:0] event_time;
  event_t [NCL-1:0]                   last_event;

  always_comb begin
    for (int c = 0; c < NCL; c++) begin
      event_start[c]  = !event_active[c] && (raw_warning[c] || emergency[c]);
      event_finish[c] = event_active[c] && !raw_warning[c] && !emergency[c] && !warning_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_active <= '0;
      event_min    <= '0;
    end else begin
      event_active <= (event_active & ~event_finish) | event_start;
      for (int c = 0; c < NCL; c++) begin
        if (event_start[c]) begin
          event_min[c] <= cluster_min[c];
        end else if (event_active[c] && !event_finish[c] && cluster_min[c] < event_min[c]) begin
          event_min[c] <= cluster_min[c];
        end
      end
    end
  end

  // Start times are stored inverted. The library flops have only a QN output,
  // so this moves the inverters from the 184 bank outputs to the 23 shared
  // timestamp bits.
  for (genvar c = 0; c < NCL; c++) begin : g_event_time

    logic [DROOP_TIME_W-1:0] time_n_q;

    chb_clock_gate u_start_gate (
      .clk      (clk),
      .en_i     (event_start[c] || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (start_clk[c])
    );

    always_ff @(posedge start_clk[c] or negedge rst_n) begin
      if (!rst_n) begin
        time_n_q <= '1;
      end else begin
        time_n_q <= ~timestamp_i[DROOP_TIME_W+2:3];
      end
    end

    assign event_time[c] = ~time_n_q;
    assign last_event[c] = {event_time[c], event_min[c]};

  end

  // ==========================================================================
  // Record output
  // ==========================================================================
  logic           [         NCL-1:0] pending;
  logic           [         NCL-1:0] first;
  logic           [         NCL-1:0] take;
  logic           [         NCL-1:0] lost;
  logic           [DROOP_LOST_W-1:0] lost_count;
  logic           [   CLUSTER_W-1:0] take_index;
  event_t                            take_event;
  logic                              rec_load;
  logic                              rec_valid_q;
  logic                              rec_clk;
  chb_droop_rec_t                    rec_q;

  // Lowest-numbered pending cluster first, read through a one-hot AND-OR
  // instead of an indexed multiplexer
  assign first = pending & ~(pending - 1'b1);

  always_comb begin
    take_index = '0;
    take_event = '0;
    for (int c = 0; c < NCL; c++) begin
      if (first[c]) take_index = take_index | CLUSTER_W'(c);
      take_event = take_event | (last_event[c] & {EVENT_W{first[c]}});
    end
  end

  assign rec_load = (|pending) && (!rec_valid_q || rec_ready_i);

  assign take     = rec_load ? first : '0;

  // A record still pending when its cluster starts again is dropped, because
  // the start overwrites the time and minimum that the record is read from
  assign lost     = pending & ~take & event_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= '0;
      rec_valid_q <= 1'b0;
    end else begin
      pending     <= (pending & ~take & ~event_start) | event_finish;
      rec_valid_q <= rec_load || (rec_valid_q && !rec_ready_i);
    end
  end

  always_comb begin
    lost_count = '0;
    for (int c = 0; c < NCL; c++) begin
      lost_count = lost_count + DROOP_LOST_W'(lost[c]);
    end
  end

  chb_clock_gate u_rec_gate (
    .clk      (clk),
    .en_i     (rec_load || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (rec_clk)
  );

  always_ff @(posedge rec_clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= '0;
    end else begin
      rec_q <= {take_index, take_event};
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o       = rec_q;
  assign rec_lost_o  = lost_count;

  // ==========================================================================
  // Status
  // ==========================================================================
  always_comb begin
    status_o = '0;
    for (int c = 0; c < NCL; c++) begin
      status_o.warning[c]    = warning_q[c];
      status_o.emergency[c]  = emergency[c];
      status_o.event_end[c]  = event_finish[c];
      status_o.last_event[c] = last_event[c];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (NC == NCL * CPC)
    else $error("chb_margin_agg: cores must divide evenly into clusters");
    assert (NCL <= NUM_CLUSTERS)
    else $error("chb_margin_agg: more clusters than the settings hold");
    assert (NCL < 2 ** DROOP_LOST_W)
    else $error("chb_margin_agg: lost count too narrow");
  end

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));

  // Ended events not yet accepted as a record or counted as lost
  logic [7:0] records_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_owed <= '0;
    end else begin
      records_owed <= records_owed + 8'($countones(event_finish)) - 8'(rec_valid_o && rec_ready_i) -
          8'(rec_lost_o);
    end
  end

  a_every_record_once :
  assert property (@(posedge clk) disable iff (!rst_n) records_owed == 8'($countones(
      pending
  )) + 8'(rec_valid_o));

  a_warning_inside_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    warning_o != '0 |-> (warning_o & ~event_active) == '0);

  for (genvar c = 0; c < NCL; c++) begin : g_assert

    a_warning_follows_raw :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        warning_o[c]
    ) |-> $past(
        raw_warning[c]
    ) == warning_o[c]);

    a_end_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      event_finish[c] |=> pending[c] && !event_active[c]);

    a_pending_idle :
    assert property (@(posedge clk) disable iff (!rst_n) pending[c] |-> !event_active[c]);

  end
`endif

endmodule
