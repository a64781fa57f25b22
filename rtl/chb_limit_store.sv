// ============================================================================
// chb_limit_store.sv : limit controller operand store and result rules
// ============================================================================

module chb_limit_store
  import chb_pkg::*;
#(
  parameter chb_cfg_t    CFG         = CHB_CFG_DEFAULT,
  parameter int unsigned BANK_ADDR_W = 5
) (
  input logic                 clk,
  // rst_n also opens the clock gates and is sampled by assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic                 rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input logic                 enable_i,
  input logic                 active_i,
  input logic     [LNS_W-1:0] die_power_i,
  input chb_lns_t             power_read_i,

  input  logic                 lns_rsp_valid_i,
  input  chb_lns_rsp_t         lns_rsp_i,
  output logic                 result_hit_o,
  output chb_limit_dst_e       result_dest_o,
  output logic           [2:0] result_index_o,

  input logic manual_i,
  input logic at_upper_i,
  input logic at_lower_i,

  input  logic                       bank_x_read_i,
  input  logic     [BANK_ADDR_W-1:0] bank_x_addr_i,
  output chb_lns_t                   bank_x_data_o,
  input  logic                       bank_y_read_i,
  input  logic     [BANK_ADDR_W-1:0] bank_y_addr_i,
  output chb_lns_t                   bank_y_data_o,
  input  logic                       grant_open_i,

  output logic     [                 1:0][LNS_W+LNS_EXT_W-1:0] average_o,
  output logic     [                 1:0][      LNS_EXT_W-1:0] decay_ext_o,
  output chb_lns_t                                             budget_o,
  output logic     [                 1:0][          LNS_W-1:0] headroom_o,
  output logic     [CFG.num_clusters-1:0]                      clamped_o,
  output logic     [CFG.num_clusters-1:0]                      current_limited_o,

  output logic     step_valid_o,
  output chb_lns_t step_o,
  output logic     budget_empty_o,
  output logic     ratio_overflow_o
);

  localparam int unsigned NCL = CFG.num_clusters;
  localparam int unsigned BANK_DEPTH = 32;

  // Bank map, shared with chb_limit_seq
  localparam logic [BANK_ADDR_W-1:0] WINDOW_BASE = BANK_ADDR_W'(8);
  localparam logic [BANK_ADDR_W-1:0] TEMP_BASE = BANK_ADDR_W'(16);
  localparam logic [BANK_ADDR_W-1:0] CAP_BASE = BANK_ADDR_W'(24);

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic logic greater(input chb_lns_t lhs, input chb_lns_t rhs);
    return !lhs.zero && !lhs.sign && (rhs.zero || rhs.sign || (lhs.log_mag > rhs.log_mag));
  endfunction

  // A log below zero, or a zero word, is a value below one
  function automatic logic below_one(input logic zero, input logic signed [LNS_LOG_W-1:0] log_mag);
    return zero || log_mag[LNS_LOG_W-1];
  endfunction

  // ==========================================================================
  // Result decode
  // ==========================================================================
  chb_limit_dst_e       result_dest;
  logic           [2:0] result_index;
  chb_lns_t             result;
  chb_lns_t             result_cap;
  logic                 capped;
  logic                 ratio_hit;

  // Responses of an aborted run drain in the skipped epoch and are dropped
  assign result_hit_o   = lns_rsp_valid_i && (lns_rsp_i.src == LNS_SRC_LIMIT) && active_i;
  assign result_dest    = chb_limit_dst_e'(lns_rsp_i.tag[6:3]);
  assign result_index   = lns_rsp_i.tag[2:0];
  assign result         = lns_rsp_i.res;
  assign result_dest_o  = result_dest;
  assign result_index_o = result_index;

  function automatic logic hit(input chb_limit_dst_e dest);
    return result_hit_o && (result_dest == dest);
  endfunction

  // The cap of the cluster is read in the cycle before its budget arrives
  assign result_cap = bank_y_data_o;
  assign capped     = hit(LIMIT_DST_GRANT) && greater(result, result_cap);

  // ==========================================================================
  // Flags
  // ==========================================================================
  logic           loaded;
  logic           over_limit;
  logic [NCL-1:0] clamped;
  logic [NCL-1:0] current_limited;
  logic [NCL-1:0] budget_empty;
  logic [NCL-1:0] ratio_overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded          <= 1'b0;
      over_limit      <= 1'b0;
      clamped         <= '0;
      current_limited <= '0;
      budget_empty    <= '0;
      ratio_overflow  <= '0;
    end else begin
      if (!enable_i) begin
        loaded <= 1'b0;
      end else if (hit(LIMIT_DST_AVERAGE) && result_index[0]) begin
        loaded <= 1'b1;
      end

      // The budget register still holds the binding error when the budget returns
      if (hit(LIMIT_DST_BUDGET)) begin
        over_limit <= below_one(budget_o.zero, budget_o.log_mag);
      end

      if (hit(LIMIT_DST_CAP)) begin
        current_limited[result_index] <= greater(power_read_i, result);
      end

      if (hit(LIMIT_DST_SHARE)) begin
        clamped[result_index] <= manual_i || current_limited[result_index]
                                 || (at_upper_i && !over_limit)
                                 || (at_lower_i && greater(power_read_i, result));
      end else if (capped) begin
        clamped[result_index] <= 1'b1;
      end

      // The flag follows the budget as stored, so a zero or negative cap empties it too.
      // A ratio below the log range counts as no budget as well.
      if (hit(LIMIT_DST_GRANT)) begin
        budget_empty[result_index] <= capped ? (result_cap.zero || result_cap.sign)
                                             : (result.zero || result.sign);
      end else if (ratio_hit && lns_rsp_i.underflow) begin
        budget_empty[result_index] <= 1'b1;
      end

      if (ratio_hit) begin
        ratio_overflow[result_index] <= lns_rsp_i.overflow;
      end
    end
  end

  assign clamped_o         = clamped;
  assign current_limited_o = current_limited;

  // ==========================================================================
  // Window registers
  // ==========================================================================
  logic headroom_hit;

  assign headroom_hit = hit(LIMIT_DST_HEADROOM) && result_index[1];

  for (genvar w = 0; w < 2; w++) begin : g_window
    logic                           average_clk;
    logic                           headroom_clk;
    logic     [LNS_W+LNS_EXT_W-1:0] average_entry;
    chb_lns_t                       headroom_entry;

    chb_clock_gate u_gate_average (
      .clk      (clk),
      .en_i     ((hit(LIMIT_DST_AVERAGE) && result_index[0] == 1'(w)) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (average_clk)
    );

    chb_clock_gate u_gate_headroom (
      .clk      (clk),
      .en_i     ((headroom_hit && result_index[0] == 1'(w)) || !rst_n),
      .test_en_i(1'b0),
      .clk_o    (headroom_clk)
    );

    always_ff @(posedge average_clk or negedge rst_n) begin
      if (!rst_n) begin
        average_entry <= {LNS_ZERO, LNS_EXT_W'(0)};
      end else if (loaded) begin
        average_entry <= {lns_rsp_i.res, lns_rsp_i.res_ext};
      end else begin
        average_entry <= {die_power_i, LNS_EXT_W'(0)};
      end
    end

    always_ff @(posedge headroom_clk or negedge rst_n) begin
      if (!rst_n) begin
        headroom_entry <= LNS_ZERO;
      end else begin
        headroom_entry <= result;
      end
    end

    // Only the decay of the average carries an extension, and its word goes to the bank
    always_ff @(posedge clk) begin
      if (hit(LIMIT_DST_DECAY) && result_index == 3'(2 * w)) begin
        decay_ext_o[w] <= lns_rsp_i.res_ext;
      end
    end

    assign average_o[w]  = average_entry;
    assign headroom_o[w] = headroom_entry;
  end

  // ==========================================================================
  // Budget register
  // ==========================================================================
  // Holds the binding error, the short one first and the long one when it binds,
  // until the die budget replaces it. A zero error binds first, then the smaller
  // log, and the short window on a tie.
  logic error_hit;
  logic error_binds;
  logic budget_clk;

  assign error_hit = hit(LIMIT_DST_HEADROOM) && !result_index[1];
  assign error_binds = !result_index[0]
                       || (!budget_o.zero && (result.zero || result.log_mag < budget_o.log_mag));

  chb_clock_gate u_gate_budget (
    .clk      (clk),
    .en_i     (hit(LIMIT_DST_BUDGET) || (error_hit && error_binds) || !rst_n),
    .test_en_i(1'b0),
    .clk_o    (budget_clk)
  );

  always_ff @(posedge budget_clk) begin
    budget_o <= result;
  end

  // ==========================================================================
  // Cluster banks
  // ==========================================================================
  // Every word is written by a result of the same run before an item reads it,
  // and no item reads a word in the cycle its result arrives.
  logic                       write_x;
  logic                       write_y;
  logic                       write_bank_y;
  logic     [BANK_ADDR_W-1:0] write_addr;
  chb_lns_t                   write_data;

  always_comb begin
    write_bank_y = 1'b0;
    write_addr   = BANK_ADDR_W'(result_index);
    unique case (result_dest)
      LIMIT_DST_DECAY: begin
        write_bank_y = result_index[0];
        write_addr   = WINDOW_BASE | BANK_ADDR_W'(result_index[1]);
      end
      LIMIT_DST_CAP: begin
        write_bank_y = 1'b1;
        write_addr   = CAP_BASE | BANK_ADDR_W'(result_index);
      end
      LIMIT_DST_TERM: write_bank_y = result_index[0];
      LIMIT_DST_TEMP: begin
        write_bank_y = result_index[0];
        write_addr   = TEMP_BASE | BANK_ADDR_W'(result_index);
      end
      default:        ;
    endcase
  end

  // Unclamped clusters give nothing to the pool, and the cap replaces a larger budget
  always_comb begin
    write_data = result;
    if (result_dest == LIMIT_DST_TERM && !clamped[result_index]) begin
      write_data = LNS_ZERO;
    end
    if (capped) begin
      write_data = result_cap;
    end
  end

  assign write_x = result_hit_o && !write_bank_y
                   && (result_dest inside {LIMIT_DST_DECAY, LIMIT_DST_SHARE, LIMIT_DST_TERM,
                                           LIMIT_DST_TEMP, LIMIT_DST_GRANT});
  assign write_y = result_hit_o && write_bank_y
                   && (result_dest inside {LIMIT_DST_DECAY, LIMIT_DST_CAP, LIMIT_DST_TERM,
                                           LIMIT_DST_TEMP});

  chb_ram_1r1w #(
    .WIDTH (LNS_W),
    .DEPTH (BANK_DEPTH),
    .ADDR_W(BANK_ADDR_W)
  ) u_bank_x (
    .clk         (clk),
    .write_en_i  (write_x),
    .write_addr_i(write_addr),
    .write_mask_i('1),
    .write_data_i(write_data),
    .read_en_i   (bank_x_read_i),
    .read_addr_i (bank_x_addr_i),
    .read_data_o (bank_x_data_o)
  );

  // ==========================================================================
  // Cap reads
  // ==========================================================================
  // Bank Y is free of operand reads from the budget items on, so it reads the cap
  // of the next budget result in every cycle until the last one has arrived
  logic [            3:0] grant_count;
  logic [            3:0] grant_count_next;
  logic                   cap_read;
  logic                   bank_y_read;
  logic [BANK_ADDR_W-1:0] bank_y_addr;

  assign grant_count_next = grant_count + 4'(hit(LIMIT_DST_GRANT));
  assign cap_read = grant_open_i && !grant_count_next[3];
  assign bank_y_read = bank_y_read_i || cap_read;
  assign bank_y_addr      = bank_y_read_i ? bank_y_addr_i :
                                            (CAP_BASE | BANK_ADDR_W'(grant_count_next[2:0]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_count <= '0;
    end else if (!active_i) begin
      grant_count <= '0;
    end else begin
      grant_count <= grant_count_next;
    end
  end

  // The ratios are the only bank results after the last budget
  assign ratio_hit = hit(LIMIT_DST_TEMP) && grant_count[3];

  chb_ram_1r1w #(
    .WIDTH (LNS_W),
    .DEPTH (BANK_DEPTH),
    .ADDR_W(BANK_ADDR_W)
  ) u_bank_y (
    .clk         (clk),
    .write_en_i  (write_y),
    .write_addr_i(write_addr),
    .write_mask_i('1),
    .write_data_i(write_data),
    .read_en_i   (bank_y_read),
    .read_addr_i (bank_y_addr),
    .read_data_o (bank_y_data_o)
  );

  // ==========================================================================
  // Law step
  // ==========================================================================
  assign step_valid_o     = hit(LIMIT_DST_GAIN);
  assign step_o           = result;
  assign budget_empty_o   = budget_empty[result_index];
  assign ratio_overflow_o = ratio_overflow[result_index];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic                  cap_read_last;
  logic [BANK_DEPTH-1:0] written_x;
  logic [BANK_DEPTH-1:0] written_y;
  logic [       NCL-1:0] ratio_seen;

  // Words written by the run in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_x <= '0;
      written_y <= '0;
    end else if (!active_i) begin
      written_x <= '0;
      written_y <= '0;
    end else begin
      if (write_x) begin
        written_x[write_addr] <= 1'b1;
      end
      if (write_y) begin
        written_y[write_addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_read_last <= 1'b0;
    end else begin
      cap_read_last <= cap_read && !bank_y_read_i;
    end
  end

  // Ratios of the run in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_seen <= '0;
    end else if (!active_i) begin
      ratio_seen <= '0;
    end else if (ratio_hit) begin
      ratio_seen[result_index] <= 1'b1;
    end
  end

  a_known_destination :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_hit_o |-> result_dest <= LIMIT_DST_GAIN);

  a_step_after_budget :
  assert property (@(posedge clk) disable iff (!rst_n) hit(
      LIMIT_DST_GRANT
  ) |=> !step_valid_o || result_index_o != $past(
      result_index
  ));

  a_bank_x_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) bank_x_read_i |-> written_x[bank_x_addr_i]);

  a_bank_y_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) bank_y_read |-> written_y[bank_y_addr]);

  a_cap_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_read && bank_y_read_i));

  a_budgets_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) hit(
      LIMIT_DST_GRANT
  ) |-> cap_read_last && result_index == grant_count[2:0]);

  a_ratio_underflow_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    ratio_hit && lns_rsp_i.underflow |=> budget_empty[$past(
      result_index
  )]);

  a_ratio_overflow_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ratio_hit |=> ratio_overflow[$past(
      result_index
  )] == $past(
      lns_rsp_i.overflow
  ));

  a_step_after_ratio :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid_o |-> ratio_seen[result_index]);
`endif

endmodule
