# ============================================================================
# sta.tcl
# Pre-layout timing of the synthesized netlist
# ============================================================================

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

read_db  $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

set reports $::env(REPORTS_DIR)
set corners $::env(CORNERS)
set worst_per_unit 10

# ----------------------------------------------------------------------------
# Path helpers
# ----------------------------------------------------------------------------
proc unit_of {name} {
  if {[regexp {^u_top\.(g_link\[[0-9]+\]\.[^.]+|[^.]+)\.} $name -> unit]} {
    return $unit
  }
  if {[regexp {^u_top\.} $name]} {
    return top
  }
  if {[string first / $name] >= 0} {
    return unnamed
  }
  return ports
}

# Cells between start and end, the launching register not counted
proc logic_levels {path_end} {
  set levels 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      if {!$first} {
        incr levels
      }
    }
    set first 0
  }
  return $levels
}

# Flop and macro pins are named after the register bit, for example
# u_top.u_reseq.head_reg[3]$_DFF_P_/D
proc register_of {name} {
  regsub {/[^/]*$} $name {} name
  regsub {\$.*$} $name {} name
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

# ----------------------------------------------------------------------------
# Slack summary per corner
# ----------------------------------------------------------------------------
set summary [open $reports/gsf_timing.txt w]
puts $summary "design $::env(DESIGN_NAME)"
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0]
    puts $summary [format "%-5s %-5s worst %.3f tns %.3f failing %d" $corner $check \
      [sta::worst_slack -$delay -corner $corner] [sta::total_negative_slack -$delay -corner $corner] \
      [llength $ends]]
  }
}
puts $summary "end"
close $summary

# ----------------------------------------------------------------------------
# Worst setup paths per unit, slow corner
# ----------------------------------------------------------------------------
# One line per failing register, worst bit first, up to ten per unit
set ends [find_timing_paths -path_delay max -corner slow \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0 -sort_by_slack]
array set listed {}
array set count {}
set lines {}
foreach end $ends {
  set to   [get_full_name [get_property $end endpoint]]
  set from [get_full_name [get_property $end startpoint]]
  set unit [unit_of $to]
  set register [register_of $to]
  if {[info exists listed($register)]} {
    continue
  }
  set listed($register) 1
  if {![info exists count($unit)]} {
    set count($unit) 0
  }
  if {$count($unit) >= $worst_per_unit} {
    continue
  }
  incr count($unit)
  lappend lines [list $unit [get_property $end slack] [logic_levels $end] $from $to]
}

set paths [open $reports/gsf_worst_paths.txt w]
puts $paths [format "%-22s %9s %6s  %s" unit slack levels "start -> end"]
foreach line [lsort -index 0 $lines] {
  lassign $line unit slack levels from to
  puts $paths [format "%-22s %9.3f %6d  %s -> %s" $unit $slack $levels $from $to]
}
close $paths

# ----------------------------------------------------------------------------
# Full reports of the worst paths
# ----------------------------------------------------------------------------
foreach corner $corners {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -fields {fanout slew capacitance} -digits 3 > $reports/gsf_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -fields {fanout slew capacitance} -digits 3 > $reports/gsf_hold_$corner.rpt
}
