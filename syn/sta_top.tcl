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

# the units are the instances of the top; a top that holds one instance, as a wrapper does, is
# looked through
proc hierarchical_cells {pattern} {
  set found {}
  foreach cell [get_cells -quiet $pattern] {
    if {[get_property $cell is_hierarchical]} {
      lappend found $cell
    }
  }
  return $found
}

set parent ""
set units [hierarchical_cells *]
if {[llength $units] == 1} {
  set parent "[get_full_name [lindex $units 0]]/"
  set units [hierarchical_cells ${parent}*]
}
puts "units: [llength $units]"

# a top port stands for the memory or host behind it, and a cell of the top itself is its glue
proc unit_of {pin} {
  global parent
  set name [get_full_name $pin]
  if {$parent ne "" && [string first $parent $name] == 0} {
    set name [string range $name [string length $parent] end]
  } elseif {[llength [get_ports -quiet $name]] > 0} {
    return port
  }
  set slash [string first / $name]
  if {$slash < 0} {
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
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

# worst path between two units, over the worst path to each endpoint; where none is found the
# slack of the last endpoint searched bounds every path between units from below
set searched 2000
set paths [find_timing_paths -path_delay max -group_path_count $searched -endpoint_path_count 1 \
  -sort_by_slack]
set inter ""
foreach path $paths {
  set from [unit_of [get_property $path startpoint]]
  set to [unit_of [get_property $path endpoint]]
  if {$from ne $to && $from ne "port" && $to ne "port"} {
    set inter $path
    break
  }
}
if {$inter eq ""} {
  if {[llength $paths] > 0} {
    puts [format "worst inter-unit path: none among the %d worst endpoints, whose last has %.1f ps" \
      [llength $paths] [get_property [lindex $paths end] slack]]
  } else {
    puts "worst inter-unit path: none"
  }
} else {
  report_checks -path_delay max -from [get_property $inter startpoint] \
    -to [get_property $inter endpoint] -format full_clock_expanded -digits 1
  path_line "worst inter-unit path ([unit_of [get_property $inter startpoint]] to\
    [unit_of [get_property $inter endpoint]]):" $inter
}

report_worst_slack -max -digits 1
report_tns -digits 1
