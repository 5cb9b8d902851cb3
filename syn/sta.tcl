# ============================================================================
# sta.tcl
# Pre-layout setup and hold timing in OpenSTA
# ============================================================================

set top     $::env(GSF_TOP)
set netlist $::env(GSF_NETLIST)
set sdc     $::env(GSF_SDC)
set corner  $::env(GSF_CORNER)
set libs    $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# ----------------------------------------------------------------------------
# Libraries of the corner
# ----------------------------------------------------------------------------
if {$corner eq "slow"} {
  set cell_corner  slow_1p08V_125C
  set macro_corner slow_1p08V_125C
} else {
  set cell_corner  fast_1p32V_m40C
  set macro_corner fast_1p32V_m55C
}

read_liberty $libs/sg13g2_stdcell/lib/sg13g2_stdcell_$cell_corner.lib
foreach lib [lsort [glob $libs/sg13g2_sram/lib/RM_IHPSG13_*_$macro_corner.lib]] {
  read_liberty $lib
}

read_verilog $netlist
link_design $top
read_sdc $sdc

# ----------------------------------------------------------------------------
# Register and unit of a pin
# ----------------------------------------------------------------------------
# Flop instances are named after their register bit and cell type, for
# example u_top.u_reseq.head_reg[3]$_DFF_P_/D, and macro pins after the macro
proc register_of {pin} {
  regsub {/[^/]*$} $pin {} name
  regsub {\$.*$} $name {} name
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

proc unit_of {pin} {
  if {[regexp {^u_top\.(g_link\[[0-9]+\]\.[^.]+|[^.]+)} $pin -> unit]} {
    return $unit
  }
  return top
}

# ----------------------------------------------------------------------------
# Worst registers and units
# ----------------------------------------------------------------------------
# Lists the worst bit of the worst failing registers, then the failing
# endpoints of every unit with its worst register. Returns the endpoint pins
# of both lists.
proc report_registers {delay count} {
  set ends [find_timing_paths -path_delay $delay -group_path_count 100000 \
    -endpoint_path_count 1 -sort_by_slack -slack_max 0.0]
  set listed {}
  set pins {}
  set macro_ends 0
  array set unit_count {}
  array set unit_line {}
  foreach end $ends {
    set pin   [get_full_name [get_property $end endpoint]]
    set from  [register_of [get_full_name [get_property $end startpoint]]]
    set slack [get_property $end slack]
    set unit  [unit_of $pin]
    set register [register_of $pin]
    if {[string match {*u_macro/*} $pin]} {
      incr macro_ends
    }
    set line [format "%8.3f  %s  from  %s" $slack $register $from]
    if {![info exists unit_count($unit)]} {
      set unit_count($unit) 0
      set unit_line($unit) $line
      lappend pins $pin
    }
    incr unit_count($unit)
    if {[lsearch -exact $listed $register] < 0 && [llength $listed] < $count} {
      lappend listed $register
      lappend pins $pin
      puts "  $line"
    }
  }
  puts "failing endpoints ($delay): [llength $ends], $macro_ends of them SRAM macro pins"
  foreach unit [lsort [array names unit_count]] {
    puts [format "  %-22s %6d  %s" $unit $unit_count($unit) $unit_line($unit)]
  }
  return [lsort -unique $pins]
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
puts "corner $corner"
report_worst_slack -max -digits 3
report_tns -max -digits 3
report_worst_slack -min -digits 3
report_tns -min -digits 3

puts "\nworst setup registers"
set setup_pins [report_registers max 10]
puts "\nworst hold registers"
set hold_pins [report_registers min 5]

foreach pin $setup_pins {
  report_checks -path_delay max -to $pin -fields {fanout slew capacitance} -digits 3
}
foreach pin $hold_pins {
  report_checks -path_delay min -to $pin -fields {fanout slew capacitance} -digits 3
}

report_check_types -max_slew -max_capacitance -max_fanout -digits 3
