# ============================================================================
# constraint.sdc : 320 MHz timing constraints for chb_top
# ============================================================================

current_design chb_top

# ============================================================================
# Clock
# ============================================================================
set clk_period   3125
set input_max    [expr {$clk_period * 0.30}]
set input_min    [expr {$clk_period * 0.05}]
set output_max   [expr {$clk_period * 0.30}]
set output_min   [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]

# ============================================================================
# Ports
# ============================================================================
set async_inputs [get_ports {rst_n ext_throttle_in freq_lock[*] volt_done[*]}]
set sync_inputs  [get_ports {paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*] \
                              margin_code[*] event_inc[*] thermal_code[*] thermal_valid[*]}]

set_input_delay  -max $input_max  -clock clk $sync_inputs
set_input_delay  -min $input_min  -clock clk $sync_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Asynchronous inputs enter through two-flop synchronizers, so only their
# first stage sees them and no path from these ports is timed
set_input_delay  -max $input_max  -clock clk $async_inputs
set_input_delay  -min $input_min  -clock clk $async_inputs
set_false_path   -from $async_inputs
