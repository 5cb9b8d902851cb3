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
