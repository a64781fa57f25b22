# ============================================================================
# grt_timing.tcl : setup and hold after global routing
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt.odb 5_1_grt.sdc
estimate_parasitics -global_routing

report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

# Every violating endpoint, one line each
puts "setup violations"
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 -slack_max 0 \
  -format end
puts "hold violations"
report_checks -path_delay min -group_path_count 5000 -endpoint_path_count 1 -slack_max 0 \
  -format end
exit
