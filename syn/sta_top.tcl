foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# before placement the staged reset of a unit is one unbuffered net to every flop of the unit, so
# paths from the reset stage, recovery checks and the reset pins of block models alike, are left to
# the layout, which buffers that net
set_false_path -from [get_cells -hierarchical -quiet *rst_stage*stage_q*]

# units as model instances, and the gates of each module that holds units
set models {}
foreach model $::env(MODELS) {
  foreach cell [get_cells -hierarchical -quiet -filter "ref_name == $model"] {
    lappend models $cell
    set model_names([get_full_name $cell]) $model
  }
}
set glue_names($::env(DESIGN_NAME)) $::env(DESIGN_NAME)
foreach module $::env(GLUE) {
  foreach cell [get_cells -hierarchical -quiet -filter "ref_name == $module"] {
    set glue_names([get_full_name $cell]) $module
  }
}
puts "models: [llength $models]"

# names are compared as strings, because the brackets of generate blocks are patterns to get_cells
proc glue_of {name} {
  global glue_names
  set found $::env(DESIGN_NAME)
  set length 0
  foreach glue [array names glue_names] {
    if {[string first "$glue/" $name] == 0 && [string length $glue] > $length} {
      set found $glue
      set length [string length $glue]
    }
  }
  return $found
}

proc unit_of {pin} {
  global model_names
  if {[llength [get_ports -quiet [get_full_name $pin]]] > 0} {
    return port
  }
  set instance [get_full_name [get_cells -of_objects $pin]]
  if {[info exists model_names($instance)]} {
    return $instance
  }
  return [glue_of $instance]
}

proc unit_label {unit} {
  global model_names glue_names
  if {$unit eq "port"} {
    return "top port"
  }
  if {[info exists model_names($unit)]} {
    return "$model_names($unit) $unit"
  }
  if {$unit eq $::env(DESIGN_NAME)} {
    return "gates of $unit"
  }
  return "gates of $glue_names($unit) $unit"
}

# a path object lives only until the next search, so each search keeps its slack and pins
proc find_worst {args} {
  set worst {}
  foreach path [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args] {
    set slack [get_property $path slack]
    if {[llength $worst] == 0 || $slack < [lindex $worst 0]} {
      set worst [list $slack [get_property $path startpoint] [get_property $path endpoint]]
    }
  }
  return $worst
}

proc path_line {label worst} {
  lassign $worst slack start end
  puts [format "%s slack %.1f ps from %s (%s) to %s (%s)" $label $slack \
    [get_full_name $start] [unit_label [unit_of $start]] \
    [get_full_name $end] [unit_label [unit_of $end]]]
}

# worst path of the run
report_checks -path_delay max -format full_clock_expanded -digits 1
set worst [find_worst]
if {[llength $worst] == 0} {
  puts "worst path: none"
} else {
  path_line "worst path:" $worst
}

# worst path between units, which leaves a model, enters one, or joins the gates of two modules
set registers [all_registers]
set glue_registers [dict create]
foreach cell $registers {
  set name [get_full_name $cell]
  if {![info exists model_names($name)]} {
    dict lappend glue_registers [glue_of $name] $cell
  }
}
set candidates {}
if {[llength $models] > 0} {
  lappend candidates [find_worst -from $models -to $registers]
  lappend candidates [find_worst -from $registers -to $models]
}
foreach from [dict keys $glue_registers] {
  foreach to [dict keys $glue_registers] {
    if {$from ne $to} {
      lappend candidates [find_worst -from [dict get $glue_registers $from] \
        -to [dict get $glue_registers $to]]
    }
  }
}
set between {}
foreach candidate $candidates {
  if {[llength $candidate] > 0 && ([llength $between] == 0 || [lindex $candidate 0] < [lindex $between 0])} {
    set between $candidate
  }
}
if {[llength $between] == 0} {
  puts "worst path between units: none"
} else {
  report_checks -path_delay max -from [lindex $between 1] -to [lindex $between 2] \
    -format full_clock_expanded -digits 1
  path_line "worst path between units:" $between
}

# the setup margin of a model is one number taken with a sharp edge at its input, so the slowest
# edge that reaches a model input is reported beside the slacks; reset inputs are left out, because
# they come from the reset stages above
set slowest [list 0.0 ""]
foreach cell $models {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    set slew [get_property $pin slew_max]
    if {[get_property $pin lib_pin_name] ne "rst_ni" && $slew > [lindex $slowest 0]} {
      set slowest [list $slew $pin]
    }
  }
}
if {[lindex $slowest 1] ne ""} {
  set pin [lindex $slowest 1]
  puts [format "slowest edge at a model input: %.1f ps at %s (%s)" [lindex $slowest 0] \
    [get_full_name $pin] [unit_label [unit_of $pin]]]
}

report_worst_slack -max -digits 1
report_tns -digits 1

# run time and peak memory, the latter where the system has /proc
set peak unknown
catch {
  set status [open /proc/self/status]
  regexp -line {^VmHWM:\s+(\d+)} [read $status] -> peak
  close $status
  set peak "[expr {$peak / 1024}] MB"
}
puts [format "run time %.0f s, peak memory %s" [elapsed_run_time] $peak]
