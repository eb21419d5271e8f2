# the platform grid with M7 straps added; each child block keeps the platform grid and routing up
# to M6, so the M7 straps cross it and reach its M6 straps, and the ram macros keep their M4 pins
# tied to M5 as in the platform grid
source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# child blocks and ram macros
set blocks {}
set rams {}
foreach macro [find_macros] {
  set master [[$macro getMaster] getName]
  if { [string match "fake*" $master] } {
    dict set rams $master 1
  } else {
    dict set blocks $master 1
  }
}
if { [llength [dict keys $blocks]] > 0 } {
  define_pdn_grid -macro -cells [dict keys $blocks] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name block_grid
  add_pdn_connect -grid block_grid -layers {M6 M7}
}
if { [llength [dict keys $rams]] > 0 } {
  define_pdn_grid -macro -cells [dict keys $rams] -halo {2.0 2.0 2.0 2.0} \
    -voltage_domains {CORE} -name ram_grid
  add_pdn_connect -grid ram_grid -layers {M4 M5}
}
