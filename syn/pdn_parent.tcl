# the platform grid with one strap layer added for each level of blocks, from M7 up to the run's
# top routing layer, which also carries the run's own power pins; a block is reached from the strap
# layer just above its power pins, and the ram macros keep their M4 pins tied to M5 as in the
# platform grid
source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

set tech [ord::get_db_tech]
set top_level [[$tech findLayer $::env(MAX_ROUTING_LAYER)] getRoutingLevel]
set top_layer M$top_level

# straps above m6
# m7 keeps to 0.16 um and twice the platform pitch, because a parent's signals cross its blocks on
# the layers above m6 only
set straps {
  M7 {0.16 0.096 10.8 0.513}
  M8 {0.32 0.16 10.8 2.7}
  M9 {0.32 0.16 21.6 5.4}
}

define_pdn_grid -name {top} -voltage_domains {CORE} -pins $top_layer
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
set lower M6
for {set level 7} {$level <= $top_level} {incr level} {
  lassign [dict get $straps M$level] width spacing pitch offset
  add_pdn_stripe -grid {top} -layer M$level -width $width -spacing $spacing -pitch $pitch \
    -offset $offset
  add_pdn_connect -grid {top} -layers [list $lower M$level]
  set lower M$level
}

# blocks by the layer of their power pins
set blocks {}
set rams {}
foreach macro [find_macros] {
  set master [$macro getMaster]
  if { [string match "fake*" [$master getName]] } {
    dict set rams [$master getName] 1
    continue
  }
  set pin_level 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] != "POWER" } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_level [expr { max($pin_level, [[$box getTechLayer] getRoutingLevel]) }]
      }
    }
  }
  if { $pin_level < 6 || $pin_level >= $top_level } {
    utl::error PDN 900 "block [$master getName] has its power pins on level $pin_level, which\
      the grid of a run up to $top_layer cannot reach"
  }
  dict lappend blocks $pin_level [$master getName]
}
foreach pin_level [dict keys $blocks] {
  set cells {}
  foreach name [lsort -unique [dict get $blocks $pin_level]] {
    lappend cells "^$name\$"
  }
  define_pdn_grid -macro -cells $cells -halo {2.0 2.0 2.0 2.0} -voltage_domains {CORE} \
    -name block_grid_m$pin_level
  add_pdn_connect -grid block_grid_m$pin_level -layers [list M$pin_level M[expr { $pin_level + 1 }]]
}
if { [llength [dict keys $rams]] > 0 } {
  define_pdn_grid -macro -cells [dict keys $rams] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name ram_grid
  add_pdn_connect -grid ram_grid -layers {M4 M5}
}
