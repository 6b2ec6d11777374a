# ==============================================================================
# pdn.tcl : power grid of dwk_top with its SRAM macros
# ==============================================================================

# ==============================================================================
# Global connections
# ==============================================================================

add_global_connection -net VDD -pin_pattern {^VDD$} -power
add_global_connection -net VSS -pin_pattern {^VSS$} -ground

# The macros' logic and array supplies both go to the core supply
add_global_connection -net VDD -pin_pattern {^VDD!$} -power
add_global_connection -net VDD -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net VSS -pin_pattern {^VSS!$} -ground
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# ==============================================================================
# Core grid
# ==============================================================================

define_pdn_grid -name core -voltage_domains CORE -pins {TopMetal1 TopMetal2}

add_pdn_ring   -grid core -layers {TopMetal1 TopMetal2} -widths 5.0 -spacings 2.0 \
  -core_offsets 4.5 -connect_to_pads
add_pdn_stripe -grid core -layer Metal1    -width 0.44 -pitch 7.56 -offset 0 \
  -followpins -extend_to_core_ring
add_pdn_stripe -grid core -layer TopMetal1 -width 2.20 -pitch 75.6 -offset 13.6 \
  -extend_to_core_ring
add_pdn_stripe -grid core -layer TopMetal2 -width 2.20 -pitch 75.6 -offset 13.6 \
  -extend_to_core_ring

add_pdn_connect -grid core -layers {Metal1 TopMetal1}
add_pdn_connect -grid core -layers {TopMetal1 TopMetal2}

# ==============================================================================
# SRAM macro grid
# ==============================================================================

# The macros bring VDD!, VDDARRAY! and VSS! out as vertical Metal4 straps.
# Horizontal Metal5 stripes cross them and meet the TopMetal1 core stripes.
set sram_macros {
  RM_IHPSG13_1P_1024x64_c2_bm_bist
  RM_IHPSG13_1P_1024x32_c2_bm_bist
  RM_IHPSG13_1P_1024x8_c2_bm_bist
  RM_IHPSG13_1P_256x64_c2_bm_bist
  RM_IHPSG13_2P_512x32_c2_bm_bist
}

# A run without macros builds the core grid alone
set used_masters [dict create]
foreach instance [[ord::get_db_block] getInsts] {
  dict set used_masters [[$instance getMaster] getName] 1
}
set used_macros {}
foreach macro $sram_macros {
  if {[dict exists $used_masters $macro]} {
    lappend used_macros $macro
  }
}

if {[llength $used_macros] > 0} {
  define_pdn_grid -name sram -voltage_domains CORE -macro -cells $used_macros \
    -halo {2.0 2.0 2.0 2.0} -grid_over_boundary

  add_pdn_stripe -grid sram -layer Metal5 -width 2.20 -pitch 20.0 -offset 10.0

  add_pdn_connect -grid sram -layers {Metal4 Metal5}
  add_pdn_connect -grid sram -layers {Metal5 TopMetal1}
}
