// ============================================================================
// conv_harness.sv : converter sweeps with bulk result dump
// ============================================================================

module conv_harness
  import chb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        [          1:0] sweep_mode_i,
    input  logic                        sweep_start_i,
    input  logic        [         24:0] sweep_count_i,
    input  logic signed [LOG_EXP_W-1:0] sweep_exponent_i,
    output logic                        sweep_done_o,

    input  logic         log_valid_i,
    input  chb_log_req_t log_req_i,
    output logic         log_rsp_valid_o,
    output chb_log_rsp_t log_rsp_o,

    input  logic          alog_valid_i,
    input  chb_alog_req_t alog_req_i,
    output logic          alog_rsp_valid_o,
    output chb_alog_rsp_t alog_rsp_o
);

  // ==========================================================================
  // Sweep modes
  // ==========================================================================
  // verilog_format: off
  localparam logic [1:0]  MODE_LOG_COUNT = 2'd0;
  localparam logic [1:0]  MODE_LOG_FILE  = 2'd1;
  localparam logic [1:0]  MODE_ALOG      = 2'd2;
  localparam int unsigned STIMULUS_DEPTH = 1 << 18;
  // verilog_format: on

  logic          [31:0] stimulus   [STIMULUS_DEPTH];
  logic                 sweeping;
  logic          [ 1:0] mode;
  logic          [24:0] index;
  logic          [24:0] written;
  int                   dump;

  logic                 log_valid;
  chb_log_req_t         log_req;
  logic                 alog_valid;
  chb_alog_req_t        alog_req;
  logic          [31:0] file_word;

  // ==========================================================================
  // Stimulus counter
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping     <= 1'b0;
      mode         <= MODE_LOG_COUNT;
      index        <= '0;
      written      <= '0;
      sweep_done_o <= 1'b0;
    end else begin
      sweep_done_o <= 1'b0;
      if (sweep_start_i && !sweeping) begin
        sweeping <= 1'b1;
        mode     <= sweep_mode_i;
        index    <= '0;
        written  <= '0;
      end else if (sweeping && index != sweep_count_i) begin
        index <= index + 1'b1;
      end

      if (sweeping && (log_rsp_valid_o || alog_rsp_valid_o)) begin
        written <= written + 1'b1;
        if (written + 1'b1 == sweep_count_i) begin
          sweeping     <= 1'b0;
          sweep_done_o <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Dump file
  // ==========================================================================
  always @(posedge clk) begin
    if (sweep_start_i && !sweeping) begin
      if (sweep_mode_i == MODE_LOG_FILE) $readmemh("log_stimulus.hex", stimulus);
      dump = $fopen(sweep_mode_i == MODE_ALOG ? "alog_sweep.bin" : "log_sweep.bin", "wb");
    end

    if (sweeping && log_rsp_valid_o) begin
      $fwrite(dump, "%u", {7'd0, log_rsp_o.tag, log_rsp_o.overflow, log_rsp_o.underflow,
                           log_rsp_o.res.zero, log_rsp_o.res.sign, log_rsp_o.res.log_mag});
    end
    if (sweeping && alog_rsp_valid_o) begin
      $fwrite(dump, "%u", alog_rsp_o.res[31:0]);
      $fwrite(dump, "%u", {alog_rsp_o.res[47:32], 8'd0, alog_rsp_o.src, alog_rsp_o.sign,
                           alog_rsp_o.tag});
    end
    if (sweeping && (log_rsp_valid_o || alog_rsp_valid_o) && written + 1'b1 == sweep_count_i) begin
      $fclose(dump);
    end
  end

  // ==========================================================================
  // Request selection
  // ==========================================================================
  assign file_word = stimulus[index[17:0]];

  always_comb begin
    log_valid  = log_valid_i;
    log_req    = log_req_i;
    alog_valid = alog_valid_i;
    alog_req   = alog_req_i;

    if (sweeping && index != sweep_count_i) begin
      unique case (mode)
        MODE_LOG_COUNT: begin
          log_valid        = 1'b1;
          log_req.value    = index[LOG_IN_W-1:0];
          log_req.exponent = sweep_exponent_i;
          log_req.tag      = index[CONV_TAG_W-1:0];
        end
        MODE_LOG_FILE: begin
          log_valid        = 1'b1;
          log_req.value    = file_word[LOG_IN_W-1:0];
          log_req.exponent = file_word[LOG_IN_W+:LOG_EXP_W];
          log_req.tag      = index[CONV_TAG_W-1:0];
        end
        default: begin
          alog_valid             = 1'b1;
          alog_req.value.zero    = index[16];
          alog_req.value.sign    = index[15];
          alog_req.value.log_mag = index[LNS_LOG_W-1:0];
          alog_req.tag           = index[CONV_TAG_W-1:0];
          alog_req.src           = index[CONV_TAG_W];
        end
      endcase
    end
  end

  // ==========================================================================
  // Converters
  // ==========================================================================
  chb_log_conv #(
      .req_t(chb_log_req_t),
      .rsp_t(chb_log_rsp_t)
  ) u_log_conv (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid_i(log_valid),
      .req_i      (log_req),
      .rsp_valid_o(log_rsp_valid_o),
      .rsp_o      (log_rsp_o)
  );

  chb_alog_conv #(
      .req_t(chb_alog_req_t),
      .rsp_t(chb_alog_rsp_t)
  ) u_alog_conv (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid_i(alog_valid),
      .req_i      (alog_req),
      .rsp_valid_o(alog_rsp_valid_o),
      .rsp_o      (alog_rsp_o)
  );

endmodule
