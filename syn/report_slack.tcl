source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# before placement the staged reset of a unit is one unbuffered net to every flop of the unit, so
# paths from the reset stage, recovery checks and the reset pins of block models alike, are left to
# the layout, which buffers that net
set_false_path -from [get_cells -hierarchical -quiet *rst_stage*stage_q*]

report_checks -path_delay max -format full_clock_expanded
puts "setup slack at WC:"
report_worst_slack -max -digits 1
report_tns -digits 1
