// ============================================================================
// chb_apb_slave.sv : APB4 slave to register bus bridge
// ============================================================================

module chb_apb_slave
  import chb_pkg::*;
(
  input  logic                    clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input  logic                    rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input  logic [APB_ADDR_W-1:0]   paddr_i,
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [APB_DATA_W-1:0]   pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  // Protection type is ignored by policy
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [2:0]              pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                    pready_o,
  output logic [APB_DATA_W-1:0]   prdata_o,
  output logic                    pslverr_o,

  output logic                    bus_write_o,
  output logic                    bus_read_o,
  output logic [APB_ADDR_W-1:0]   bus_addr_o,
  output logic [APB_DATA_W-1:0]   bus_wdata_o,
  output logic [APB_DATA_W/8-1:0] bus_wstrb_o,
  input  logic [APB_DATA_W-1:0]   bus_rdata_i,
  input  logic                    bus_error_i
);

  logic                  ready;
  logic                  access;
  logic                  sample;
  logic                  sample_clk;
  logic [APB_DATA_W-1:0] read_data;

  // ==========================================================================
  // Ready
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  assign pready_o = ready;
  assign access   = psel_i && penable_i && ready;

  // ==========================================================================
  // Register bus
  // ==========================================================================
  assign bus_write_o = access && pwrite_i;
  assign bus_read_o  = access && !pwrite_i;
  assign bus_addr_o  = paddr_i;
  assign bus_wdata_o = pwdata_i;
  assign bus_wstrb_o = pstrb_i;
  assign pslverr_o   = access && bus_error_i;

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The read mux is sampled at the end of the setup phase, which keeps it off
  // the paddr to prdata path. A wait state out of reset samples it again.
  assign sample = psel_i && (!penable_i || !ready);

  chb_clock_gate u_read_gate (
    .clk      (clk),
    .en_i     (sample),
    .test_en_i(1'b0),
    .clk_o    (sample_clk)
  );

  always_ff @(posedge sample_clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data <= '0;
    end else begin
      read_data <= bus_rdata_i;
    end
  end

  assign prdata_o = read_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready_o);

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable_i |-> psel_i);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel_i && !penable_i |=> psel_i && penable_i);

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel_i && (!penable_i || !pready_o)
    |=> $stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i));

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(bus_write_o && bus_read_o));
`endif

endmodule
