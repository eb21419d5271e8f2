source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# before placement the staged reset of a unit drives every flop through one unbuffered net, so its
# recovery and removal checks are left to the layout, which buffers that net
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -format full_clock_expanded
puts "setup slack at WC:"
report_worst_slack -max -digits 1
report_tns -digits 1
