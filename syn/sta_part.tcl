foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# before placement the staged reset of a unit is one unbuffered net to every flop of the unit, so
# paths from the reset stage, recovery checks and the reset pins of block models alike, are left to
# the layout, which buffers that net
set_false_path -from [get_cells -hierarchical -quiet *rst_stage*stage_q*]

# worst path of the part
report_checks -path_delay max -format full_clock_expanded -digits 1
set worst [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if {[llength $worst] == 0} {
  puts "worst path: none"
} else {
  set path [lindex $worst 0]
  puts [format "worst path: slack %.1f ps from %s to %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
report_worst_slack -max -digits 1
report_tns -digits 1

# the model is written with the false path above in force, so a path from a reset stage does not
# reach its arcs; write_timing_model sets the port delays of the sdc aside by itself
write_timing_model -library_name $::env(DESIGN_NAME) -cell_name $::env(DESIGN_NAME) $::env(MODEL)
puts "model written"

# run time and peak memory, the latter where the system has /proc
set peak unknown
catch {
  set status [open /proc/self/status]
  regexp -line {^VmHWM:\s+(\d+)} [read $status] -> peak
  close $status
  set peak "[expr {$peak / 1024}] MB"
}
puts [format "run time %.0f s, peak memory %s" [elapsed_run_time] $peak]
