# timing of the whole top from the netlists of its synthesized parts, at the slow corner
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

# the units are the instances of the top; cells of the top itself are its glue
set units {}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  lappend units [get_full_name $cell]
}
puts "units: [llength $units]"

# a top port stands for the memory or host behind it
proc unit_of {pin} {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash >= 0} {
    return [string range $name 0 [expr {$slash - 1}]]
  }
  if {[llength [get_ports -quiet $name]] > 0} {
    return port
  }
  return top
}

proc boundary_pins {unit direction} {
  set pins {}
  foreach pin [get_pins $unit/*] {
    if {[get_property $pin direction] ne $direction} {
      continue
    }
    set port [lindex [split [get_full_name $pin] /] end]
    if {$port in {clk_i rst_ni}} {
      continue
    }
    lappend pins $pin
  }
  return $pins
}

proc path_line {label path} {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  puts [format "%s slack %.1f ps from %s to %s" $label [get_property $path slack] \
    [get_full_name $start] [get_full_name $end]]
}

# worst path overall
report_checks -path_delay max -format full_clock_expanded -digits 1
set worst [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if {[llength $worst] == 0} {
  puts "worst path: none"
} else {
  path_line "worst path:" [lindex $worst 0]
}

# worst path that crosses the boundary of a unit
set crossing {}
foreach unit $units {
  set crossing [concat $crossing [boundary_pins $unit input] [boundary_pins $unit output]]
}
set inter {}
if {[llength $crossing] > 0} {
  set inter [find_timing_paths -path_delay max -through $crossing -group_path_count 1 -sort_by_slack]
}
if {[llength $inter] == 0} {
  puts "worst inter-unit path: none"
} else {
  report_checks -path_delay max -through $crossing -format full_clock_expanded -digits 1
  path_line "worst inter-unit path:" [lindex $inter 0]
}

# a path into a unit and out of it again, from one other unit to a third, is a feedthrough
set feedthroughs 0
set port_paths 0
foreach unit $units {
  set inputs [boundary_pins $unit input]
  set outputs [boundary_pins $unit output]
  if {[llength $inputs] == 0 || [llength $outputs] == 0} {
    continue
  }
  set paths [find_timing_paths -path_delay max -through $inputs -through $outputs \
    -group_path_count 10000 -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    set from [unit_of [get_property $path startpoint]]
    set to [unit_of [get_property $path endpoint]]
    if {$from eq $unit || $to eq $unit || $from eq $to} {
      continue
    }
    if {$from eq "port" || $to eq "port"} {
      path_line "port path through $unit ($from to $to):" $path
      incr port_paths
    } else {
      path_line "feedthrough of $unit ($from to $to):" $path
      incr feedthroughs
    }
  }
}
puts "feedthroughs: $feedthroughs"
puts "port paths through a unit: $port_paths"

report_worst_slack -max -digits 1
report_tns -digits 1
