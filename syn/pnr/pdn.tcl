# Power grid of a unit, with a grid of its own for the register-file macros,
# whose power pins are on M4 only
source $::env(SCRIPTS_DIR)/util.tcl

# Global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cells
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# The register files get M5 stripes of their own across their M4 rails,
# because the grid above would reach them from M5 only
set regfile_masters {}
foreach macro [find_macros] {
  dict set regfile_masters [[$macro getMaster] getName] 1
}
if { [dict size $regfile_masters] > 0 } {
  set halo_x $::env(MACRO_ROWS_HALO_X)
  set halo_y $::env(MACRO_ROWS_HALO_Y)
  define_pdn_grid -macro -cells [dict keys $regfile_masters] \
    -halo "$halo_x $halo_y $halo_x $halo_y" -voltage_domains {CORE} -name {regfile_grid}
  add_pdn_stripe -grid {regfile_grid} -layer {M5} -width {0.12} -spacing {0.072} \
    -pitch {2.16} -offset {1.0}
  add_pdn_connect -grid {regfile_grid} -layers {M4 M5}
  add_pdn_connect -grid {regfile_grid} -layers {M5 M6}
}
