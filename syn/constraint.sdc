# ============================================================================
# constraint.sdc : 320 MHz timing constraints for chb_top
# ============================================================================

current_design chb_top

# ============================================================================
# Clock
# ============================================================================
set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

# ============================================================================
# Synchronous inputs
# ============================================================================
# The APB interconnect, the margin and event synchronizers of the cores and
# the thermal sensor interface launch from flops on clk in the same island.
# The maximum leaves 30% of the period for their clock-to-output and routing
# to the block. The minimum of 10% is the insertion delay of the island's
# clock tree at the launching flops, taken equal to this block's own, plus a
# fast clock-to-output, because both ends hang from one tree.
set apb_inputs    [get_ports {paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]}]
set core_inputs   [get_ports {margin_code[*] event_inc[*]}]
set sensor_inputs [get_ports {thermal_code[*] thermal_valid[*]}]

set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.10}]

foreach group [list $apb_inputs $core_inputs $sensor_inputs] {
  set_input_delay -max $input_max -clock clk $group
  set_input_delay -min $input_min -clock clk $group
}

# ============================================================================
# Asynchronous inputs
# ============================================================================
# rst_n is asserted asynchronously and released through chb_reset_sync, so
# only the synchronizer's asynchronous pins see it. The external throttle and
# the lock and done acknowledges of the PLLs and the cluster and core
# regulators come from other clock domains and enter two-flop synchronizers,
# so no path from them is timed. The delays give the timer a launch point;
# the false path removes the check.
set async_inputs [get_ports {rst_n ext_throttle_in freq_lock[*] volt_done[*] core_vdone[*]}]

set_input_delay -max $input_max -clock clk $async_inputs
set_input_delay -min $input_min -clock clk $async_inputs
set_false_path -from $async_inputs

# ============================================================================
# Outputs
# ============================================================================
# The receivers (core issue logic, clock generators, regulator and PLL
# controllers, the APB interconnect and the interrupt controller) sample on
# clk, so the maximum leaves 30% of the period for routing and their setup.
# Their flops hang from the island's clock tree, whose insertion delay is
# taken as 10% of the period as on the input side, and they need a hold time
# of about 2%. An output must therefore stay stable until 12% of the period
# after the edge at the clk port, which is a minimum delay of -12%.
# Every output leaves a flop except pslverr, which the access phase decodes
# from psel and penable, and prdata, which passes the late-read multiplexer
# after the read-data flop.
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {-$clk_period * 0.12}]

set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
