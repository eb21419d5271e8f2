# power grid of a unit that its parent places as a macro: the grid stops at M5 and its pins are
# on M5, so the parent's M6 straps can reach them across the block
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M5}
add_pdn_ring -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} -core_offset {0.084}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} -offset {1.5} \
  -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M4 M5}

# ram macros
foreach orient {{R0 R180 MX MY} {R90 R270 MXR90 MYR90}} name {ram_grid ram_grid_rotated} {
  define_pdn_grid -name $name -voltage_domains {CORE} -macro -orient $orient \
    -halo {2.0 2.0 2.0 2.0} -default
  add_pdn_connect -grid $name -layers {M4 M5}
}
