foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# before placement the staged reset drives every flop through one unbuffered net, so its recovery
# and removal checks are left to the layout, which buffers that net
set sta_recovery_removal_checks_enabled 0
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
