source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

report_checks -path_delay max -format full_clock_expanded
puts "setup slack at WC:"
report_worst_slack -max -digits 1
report_tns -digits 1
