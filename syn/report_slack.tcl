source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# the reset net is unbuffered until placement, so its paths are left out of this report
if {[llength [get_ports -quiet rst_ni]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

report_checks -path_delay max -format full_clock_expanded
puts "setup slack at WC:"
report_worst_slack -max -digits 1
report_tns -digits 1
