# ============================================================================
# sta.tcl : setup and hold slack of one corner
# ============================================================================

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design chb_top
read_sdc $::env(STA_SDC)

if {[info exists ::env(STA_SPEF)]} {
  # Routed netlist: extracted wires and the built clock tree
  read_spef $::env(STA_SPEF)
  set_propagated_clock [all_clocks]
} else {
  # Before placement the reset tree is not built, so only data pins are timed
  set_false_path -through [get_nets -hierarchical *rst_sync_n*]
}

puts "corner $::env(STA_CORNER)"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 1 -format end
report_checks -path_delay min -group_path_count 1 -format end

# Hold to the outputs and to the flops and macros apart, because before the
# clock tree is built only the layout's hold repair can meet the outputs
puts "hold to outputs"
report_checks -path_delay min -to [all_outputs] -group_path_count 1 -format end
puts "hold to registers"
report_checks -path_delay min -to [all_registers -data_pins] -group_path_count 1 -format end
exit
