# ============================================================================
# sta.tcl : setup and hold slack of the synthesized netlist
# ============================================================================

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design chb_top
read_sdc $::env(STA_SDC)

# The reset tree is built in placement, so before it only data pins are timed
set reset_nets [get_nets -hierarchical *rst_sync_n*]
set_false_path -through $reset_nets

puts "corner $::env(STA_CORNER)"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
report_checks -path_delay max -group_path_count 1 -format end
exit
