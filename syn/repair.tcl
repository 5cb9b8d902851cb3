# ============================================================================
# repair.tcl
# Fanout buffering of the mapped netlist before layout
# ============================================================================

# High-fanout nets are buffered here because the layout flow will buffer
# them, and their unbuffered slews would hide the logic paths. Nothing is
# placed, so every wire has zero length.

set top     $::env(GSF_TOP)
set netlist $::env(GSF_NETLIST)
set sdc     $::env(GSF_SDC)
set output  $::env(GSF_REPAIRED)
set libs    $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

read_lef $libs/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $libs/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $libs/sg13g2_sram/lef/RM_IHPSG13_*.lef]] {
  read_lef $lef
}
read_liberty $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $libs/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]] {
  read_liberty $lib
}

read_verilog $netlist
link_design $top
read_sdc $sdc
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

remove_buffers
repair_design -pre_placement

write_verilog $output
