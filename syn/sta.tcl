# ============================================================================
# sta.tcl
# Timing per corner and cells per unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set reports $::env(REPORTS_DIR)
set corners $::env(CORNERS)

# Reports of an earlier run must not stand in for a step that fails
foreach name {gsf_timing.txt gsf_worst_paths.txt gsf_units.txt gsf_route.txt} {
  file delete $reports/$name
}

# A unit is timed after routing with the flow's extracted parasitics. The
# whole design is timed after placement and the flow's post-placement timing
# repair.
set layout [expr {[info exists ::env(GSF_UNIT)] && $::env(GSF_UNIT) ne ""}]
if {$layout} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  load_design 3_6_place_repair_timing.odb 3_place.sdc
  estimate_parasitics -placement
}

# ----------------------------------------------------------------------------
# Name helpers
# ----------------------------------------------------------------------------
# Unit of a hierarchical name, for example
# u_top.u_links.g_link[2].u_link_rx.state_reg gives u_link_rx. Copies of a
# unit are counted together. u_links only groups the link pairs, so it is
# skipped and its own flops count as top.
proc unit_of {name} {
  set name [string map {\\ {}} $name]
  regsub {^u_top\.u_links\.} $name {u_top.} name
  if {[regexp {^u_top\.(?:[a-z_]+\[[0-9]+\]\.)?(u_[a-z0-9_]+)\.} $name -> unit]} {
    return $unit
  }
  if {[regexp {^u_top\.} $name]} {
    return top
  }
  return ""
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

proc endpoint_unit {path_end} {
  set pin [get_property $path_end endpoint]
  if {[get_property $pin is_port]} {
    return ports
  }
  set unit [unit_of [regsub {/[^/]*$} [get_full_name $pin] {}]]
  if {$unit eq ""} {
    return unnamed
  }
  return $unit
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
      [sta::worst_slack -$delay -corner $corner] \
      [sta::total_negative_slack -$delay -corner $corner] [llength $ends]]
  }
}
puts $summary "end"
close $summary

# ----------------------------------------------------------------------------
# Full reports of the worst paths
# ----------------------------------------------------------------------------
foreach corner $corners {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -fields {fanout slew capacitance} -digits 3 > $reports/gsf_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -fields {fanout slew capacitance} -digits 3 > $reports/gsf_hold_$corner.rpt
}

# Signal nets with two or more pins and no routed wire
if {$layout} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  set route [open $reports/gsf_route.txt w]
  puts $route "design $::env(DESIGN_NAME)"
  puts $route "unrouted $unrouted"
  puts $route "end"
  close $route

  # Worst path per corner and check, overall and with a cell at either end
  set paths [open $reports/gsf_worst_paths.txt w]
  puts $paths [format "%-5s %-5s %-4s %9s %6s  %s" corner check kind slack levels "start -> end"]
  foreach corner $corners {
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -corner $corner \
        -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
      set worst [lindex $ends 0]
      set cell ""
      foreach end $ends {
        if {![get_property [get_property $end startpoint] is_port] ||
            ![get_property [get_property $end endpoint] is_port]} {
          set cell $end
          break
        }
      }
      foreach kind {any cell} end [list $worst $cell] {
        if {$end eq ""} {
          puts $paths [format "%-5s %-5s %-4s %9s %6s  %s" $corner $check $kind none - -]
          continue
        }
        puts $paths [format "%-5s %-5s %-4s %9.3f %6d  %s -> %s" $corner $check $kind \
          [get_property $end slack] [logic_levels $end] \
          [get_full_name [get_property $end startpoint]] \
          [get_full_name [get_property $end endpoint]]]
      }
    }
  }
  puts $paths "end"
  close $paths
  exit
}

# ----------------------------------------------------------------------------
# Worst setup path per unit, slow corner
# ----------------------------------------------------------------------------
set ends [find_timing_paths -path_delay max -corner slow \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
array set worst {}
array set failing {}
foreach end $ends {
  set unit [endpoint_unit $end]
  if {![info exists failing($unit)]} {
    set failing($unit) 0
  }
  if {[get_property $end slack] < 0.0} {
    incr failing($unit)
  }
  if {![info exists worst($unit)] ||
      [get_property $end slack] < [get_property $worst($unit) slack]} {
    set worst($unit) $end
  }
}

set paths [open $reports/gsf_worst_paths.txt w]
puts $paths [format "%-14s %9s %8s %6s  %s" unit slack failing levels "start -> end"]
foreach unit [lsort [array names worst]] {
  set end $worst($unit)
  puts $paths [format "%-14s %9.3f %8d %6d  %s -> %s" $unit [get_property $end slack] \
    $failing($unit) [logic_levels $end] \
    [get_full_name [get_property $end startpoint]] \
    [get_full_name [get_property $end endpoint]]]
}
puts $paths "end"
close $paths

# ----------------------------------------------------------------------------
# Cells per unit
# ----------------------------------------------------------------------------
# Flops and macros keep their hierarchical names through synthesis, but
# mapped logic and the buffers of the placement repairs do not. Such a cell is
# charged to the unit of the nearest named cell that it drives, or failing
# that, of the nearest named cell that drives it.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set owner [dict create]
set queue {}
foreach inst [$block getInsts] {
  set unit [unit_of [$inst getName]]
  if {$unit ne ""} {
    dict set owner [$inst getId] $unit
    lappend queue $inst
  }
}

proc claim {inst unit} {
  upvar owner owner next next
  set id [$inst getId]
  if {![dict exists $owner $id] && ![[$inst getMaster] isBlock]} {
    dict set owner $id $unit
    lappend next $inst
  }
}

# Backward from named cells through their input nets. A net is walked
# once only, or the clock and reset nets would be scanned once per flop.
set walked [dict create]
set front $queue
while {[llength $front]} {
  set next {}
  foreach inst $front {
    set unit [dict get $owner [$inst getId]]
    foreach iterm [$inst getITerms] {
      if {![$iterm isInputSignal]} {
        continue
      }
      set net [$iterm getNet]
      if {$net eq "NULL" || [dict exists $walked [$net getId]]} {
        continue
      }
      dict set walked [$net getId] 1
      foreach driver [$net getITerms] {
        if {[$driver isOutputSignal]} {
          claim [$driver getInst] $unit
        }
      }
    }
  }
  set front $next
}

# Forward for logic that drives only ports
set front {}
foreach inst [$block getInsts] {
  if {[dict exists $owner [$inst getId]]} {
    lappend front $inst
  }
}
while {[llength $front]} {
  set next {}
  foreach inst $front {
    set unit [dict get $owner [$inst getId]]
    foreach iterm [$inst getITerms] {
      if {![$iterm isOutputSignal]} {
        continue
      }
      set net [$iterm getNet]
      if {$net eq "NULL"} {
        continue
      }
      foreach load [$net getITerms] {
        if {[$load isInputSignal]} {
          claim [$load getInst] $unit
        }
      }
    }
  }
  set front $next
}

array set cells {}
array set area {}
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set size [expr {double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $size}]
    continue
  }
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  set unit top
  if {[dict exists $owner [$inst getId]]} {
    set unit [dict get $owner [$inst getId]]
  }
  if {![info exists cells($unit)]} {
    set cells($unit) 0
    set area($unit) 0.0
  }
  incr cells($unit)
  set area($unit) [expr {$area($unit) + $size}]
}

set units [open $reports/gsf_units.txt w]
puts $units [format "%-14s %8s %14s" unit cells "area (um2)"]
set total_cells 0
set total_area 0.0
foreach unit [lsort [array names cells]] {
  puts $units [format "%-14s %8d %14.1f" $unit $cells($unit) $area($unit)]
  incr total_cells $cells($unit)
  set total_area [expr {$total_area + $area($unit)}]
}
puts $units [format "%-14s %8d %14.1f" "standard" $total_cells $total_area]
puts $units [format "%-14s %8d %14.1f" "macros" $macro_count $macro_area]
puts $units "end"
close $units
