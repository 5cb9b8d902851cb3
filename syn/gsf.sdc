# ============================================================================
# gsf.sdc
# Core clock and port constraints
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 15.625

# A unit laid out alone splits each cycle that crosses a unit boundary
# evenly between the driving and the receiving unit. Input and output
# delays of 50% each make the two halves add up to exactly one period.
if {[info exists ::env(GSF_UNIT)] && $::env(GSF_UNIT) ne ""} {
  set io_share 0.50
} else {
  set io_share 0.25
}
set io_max [expr {$io_share * $clk_period}]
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

set_input_delay  -max $io_max -clock clk $inputs
set_input_delay  -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load         0.006 [all_outputs]
