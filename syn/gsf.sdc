# ============================================================================
# gsf.sdc
# Core clock and port constraints
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 15.625

# A unit laid out alone is one side of each cycle that crosses a unit
# boundary. Every unit output leaves a flop with at most a gate or two
# after it, so the driving side needs little of the cycle and the
# receiving side gets the larger share. The two delays add up to exactly
# one period.
if {[info exists ::env(GSF_UNIT)] && $::env(GSF_UNIT) ne ""} {
  set in_share  0.30
  set out_share 0.70
} else {
  set in_share  0.25
  set out_share 0.25
}
set in_max  [expr {$in_share * $clk_period}]
set out_max [expr {$out_share * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# The clock is ideal until clock tree synthesis, so uncertainty stands in
# for skew and jitter
set_clock_uncertainty -setup 0.300 [get_clocks clk]
set_clock_uncertainty -hold  0.100 [get_clocks clk]
set_clock_transition         0.150 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
set inputs [all_inputs -no_clocks]

set_input_delay  -max $in_max -clock clk $inputs
set_input_delay  -min $io_min -clock clk $inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load         0.006 [all_outputs]

# ----------------------------------------------------------------------------
# Scheduler pick
# ----------------------------------------------------------------------------
# The transmit scheduler's pick leaves its search over registered candidates
# without a flop, because the VOQ manager and the credit table must take it
# into their first pipeline stage in the cycle of the pick to sustain 0.25
# cells per cycle from one VOQ. The pick ports get half the period on each
# side instead.
set pick_max [expr {0.50 * $clk_period}]
set pick_pattern {^(deq_valid|deq_voq|cdq_valid|cdq_voq)(\[[0-9]+\])?$}

if {[info exists ::env(GSF_UNIT)] && $::env(GSF_UNIT) ne ""} {
  foreach port [all_outputs] {
    if {[regexp $pick_pattern [get_full_name $port]]} {
      set_output_delay -max $pick_max -clock clk $port
    }
  }
  foreach port $inputs {
    if {[regexp $pick_pattern [get_full_name $port]]} {
      set_input_delay -max $pick_max -clock clk $port
    }
  }
}
