# ============================================================================
# pdn.tcl : power grid with SRAM macro straps
# ============================================================================

# ----------------------------------------------------------------------------
# Global connections
# ----------------------------------------------------------------------------

add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -pin_pattern {^VSSE$}

# The SRAM periphery (VDD!) and array (VDDARRAY!) run from the core supply
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# ----------------------------------------------------------------------------
# Standard cell grid
# ----------------------------------------------------------------------------

# A sub-module laid out for its unit has no ring and leaves TopMetal2 to the
# unit's grid, which joins the sub-module's TopMetal1 straps from above.
if { [info exists ::env(PBD_PDN_BLOCK)] } {
  define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1}
  add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} \
    -followpins
  add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600}
  add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
} else {
  define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1 TopMetal2}
  add_pdn_ring -grid {grid} -layers {TopMetal1 TopMetal2} -widths {5.0} -spacings {2.0} \
    -core_offsets {4.5} -connect_to_pads
  add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} \
    -followpins -extend_to_core_ring
  add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {75.6} -offset {13.600} \
    -extend_to_core_ring
  add_pdn_stripe -grid {grid} -layer {TopMetal2} -width {2.200} -pitch {75.6} -offset {13.600} \
    -extend_to_core_ring
  add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
  add_pdn_connect -grid {grid} -layers {TopMetal1 TopMetal2}
}

# ----------------------------------------------------------------------------
# SRAM macro grid
# ----------------------------------------------------------------------------

# The macro supply pins are vertical Metal4 columns. VDD! covers only the
# 30 um next to the periphery edge and VDDARRAY! the rest, so the Metal5
# straps repeat every 20 um to cross both in any orientation.
set sram_cells {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  if { [string match RM_IHPSG13_* $master] && $master ni $sram_cells } {
    lappend sram_cells $master
  }
}
if { [llength $sram_cells] > 0 } {
  define_pdn_grid -macro -cells $sram_cells -name {sram} -voltage_domains {CORE} \
    -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.0} -pitch {20.0} -offset {4.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}

# ----------------------------------------------------------------------------
# Sub-module grid
# ----------------------------------------------------------------------------

# Sub-modules laid out first for this unit, read as macros
if { [info exists ::env(PBD_BLOCK_CELLS)] && [llength $::env(PBD_BLOCK_CELLS)] > 0 } {
  define_pdn_grid -macro -cells $::env(PBD_BLOCK_CELLS) -name {block} -voltage_domains {CORE} \
    -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
  add_pdn_connect -grid {block} -layers {TopMetal1 TopMetal2}
}
