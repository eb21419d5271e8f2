# a parent's core is sized to hold its blocks with their halos in rows, and its own cells at
# CORE_UTILIZATION; the flow takes the utilization over all instances, so it is set here, together
# with the aspect ratio, which keeps a block from counting at 40% again at every level
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macro_area 0.0
set cell_area 0.0
set outlines {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr { [$master getWidth] / double($dbu) }]
  set height [expr { [$master getHeight] / double($dbu) }]
  if { [$master isBlock] } {
    set macro_area [expr { $macro_area + $width * $height }]
    lappend outlines [list [expr { $width + 2 * $halo_x }] [expr { $height + 2 * $halo_y }]]
  } else {
    set cell_area [expr { $cell_area + $width * $height }]
  }
}
set outlines [lsort -real -decreasing -index 1 $outlines]
set cell_share [expr { $cell_area * 100.0 / $::env(CORE_UTILIZATION) }]

# rows of blocks, tallest first
proc rows_height { outlines core_width } {
  set total 0.0
  set x 0.0
  set row 0.0
  foreach outline $outlines {
    lassign $outline width height
    if { $width > $core_width } {
      return -1
    }
    if { $x + $width > $core_width } {
      set total [expr { $total + $row }]
      set x 0.0
      set row 0.0
    }
    set x [expr { $x + $width }]
    set row [expr { max($row, $height) }]
  }
  return [expr { $total + $row }]
}

# widths from half to twice the side of a square
set side [expr { sqrt($macro_area + $cell_share) }]
set best_area 0.0
for {set step 0} {$step <= 300} {incr step} {
  set core_width [expr { $side * (0.5 + $step * 0.005) }]
  set rows [rows_height $outlines $core_width]
  if { $rows < 0 } {
    continue
  }
  set core_height [expr { $rows + $cell_share / $core_width }]
  set ratio [expr { $core_height / $core_width }]
  if { $ratio < 0.5 || $ratio > 2.0 } {
    continue
  }
  set area [expr { $core_width * $core_height }]
  if { $best_area == 0.0 || $area < $best_area } {
    set best_area $area
    set best_ratio $ratio
  }
}
if { $best_area == 0.0 } {
  utl::error FLW 900 "no core with an aspect ratio from 0.5 to 2 holds the blocks"
}

# the macro placer needs room beyond a tight packing
set best_area [expr { $best_area * 1.1 }]
set utilization [expr { 100.0 * ($macro_area + $cell_area) / $best_area }]
puts [format "parent floorplan: blocks and rams %.0f um2, cells %.0f um2, core %.0f um2,\
  utilization %.1f%%, aspect ratio %.2f" $macro_area $cell_area $best_area $utilization $best_ratio]
set ::env(CORE_UTILIZATION) $utilization
set ::env(CORE_ASPECT_RATIO) $best_ratio
