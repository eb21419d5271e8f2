source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# extracted parasitics, as in the final report of the flow
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  puts "no 6_final.spef"
  exit 1
}

# logic cells and macros, without fill, tap and decap cells
set block [ord::get_db_block]
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP} } {
    continue
  }
  if { [string match "*DECAP*" [$master getName]] || [string match "TAPCELL*" [$master getName]] } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}

puts "pnr cells $cells"
puts [format "pnr area %.1f" $area]
puts "pnr unrouted $unrouted"
foreach corner $::env(CORNERS) {
  puts [format "pnr setup %s %.1f" $corner [sta::worst_slack -scene $corner -max]]
  puts [format "pnr hold %s %.1f" $corner [sta::worst_slack -scene $corner -min]]
}
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner
  report_checks -path_delay min -scenes $corner
}
