// ============================================================================
// chb_apb_slave.sv : APB4 slave to register bus bridge
// ============================================================================

module chb_apb_slave
  import chb_pkg::*;
(
  input logic clk,
  // The assertion samplers read rst_n as data
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  input  logic [  APB_ADDR_W-1:0] paddr_i,
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [  APB_DATA_W-1:0] pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  // Protection type is ignored by policy
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [             2:0] pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                    pready_o,
  output logic [  APB_DATA_W-1:0] prdata_o,
  output logic                    pslverr_o,

  output logic                    bus_setup_o,
  output logic                    bus_write_o,
  output logic                    bus_read_o,
  output logic [  APB_ADDR_W-1:0] bus_addr_o,
  output logic [  APB_DATA_W-1:0] bus_wdata_o,
  output logic [APB_DATA_W/8-1:0] bus_wstrb_o,
  input  logic [  APB_DATA_W-1:0] bus_rdata_i,
  input  logic                    bus_late_i,
  input  logic [  APB_DATA_W-1:0] bus_late_rdata_i,
  input  logic                    bus_error_i
);

  logic                  ready;
  logic                  access;
  logic                  setup_seen;
  logic                  granted;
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

  // A transfer that spans a reset lost the state its setup phase saw, so its
  // access is refused. Wait states occur only in such a transfer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
    end else begin
      setup_seen <= psel_i && !penable_i;
    end
  end

  assign granted     = access && setup_seen;

  // ==========================================================================
  // Register bus
  // ==========================================================================
  // High in the setup phase of a read, so a unit can latch state along with
  // the read data that the transfer returns
  assign bus_setup_o = psel_i && !penable_i && !pwrite_i;
  assign bus_write_o = granted && pwrite_i;
  assign bus_read_o  = granted && !pwrite_i;
  assign bus_addr_o  = paddr_i;
  assign bus_wdata_o = pwdata_i;
  assign bus_wstrb_o = pstrb_i;
  assign pslverr_o   = access && (bus_error_i || !setup_seen);

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Loads every cycle, so in an access phase it holds the word addressed in
  // the setup phase. No reset is needed because pready is low in the first
  // cycle out of reset, and without one it maps to a flop with a true output
  // that drives prdata directly.
  always_ff @(posedge clk) begin
    read_data <= bus_rdata_i;
  end

  // A source with a registered read gives its data only in the access phase
  assign prdata_o = bus_late_i ? bus_late_rdata_i : read_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Checked one edge late, because a random power-up state can show a clock
  // edge at time 0 before the asynchronous reset has reached the flop
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready_o);

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable_i |-> psel_i);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel_i && !penable_i |=> psel_i && penable_i);

  a_stable_into_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel_i && (!penable_i || !pready_o)
    |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(bus_write_o && bus_read_o));

  a_read_data_of_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel_i && !penable_i |=> bus_late_i || prdata_o == $past(
      bus_rdata_i
  ));

  a_late_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) bus_late_i |-> access && !pwrite_i);
`endif

endmodule
