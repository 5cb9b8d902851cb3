# ============================================================================
# pdn.tcl
# Core power grid with SRAM macro straps
# ============================================================================

# ----------------------------------------------------------------------------
# Core grid
# ----------------------------------------------------------------------------
source $::env(PLATFORM_DIR)/pdn.tcl

# ----------------------------------------------------------------------------
# SRAM macro grid
# ----------------------------------------------------------------------------
# The macros bring VDD!, VDDARRAY! and VSS! up as Metal4 columns and leave
# Metal5 free above the array. Horizontal Metal5 straps pick up the columns
# and reach the TopMetal1 stripes of the core grid, which pass over the
# macros. VDD! covers only the lower 38.8 um of each column and VDDARRAY!
# the rest, so the strap pitch is kept well below both spans.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS!$} -ground
global_connect

define_pdn_grid -macro -name {sram_grid} -voltage_domains {CORE} \
  -cells {RM_IHPSG13_.*} -halo {0 0 0 0} -starts_with POWER
add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.000} -pitch {12.000} \
  -offset {3.000}
add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
