# ============================================================================
# gsf.sdc
# Core clock and port constraints
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 15.625
set io_max     [expr {0.25 * $clk_period}]
set io_min     [expr {0.05 * $clk_period}]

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

# ----------------------------------------------------------------------------
# Pre-layout exception
# ----------------------------------------------------------------------------
# Timing the synthesized netlist, the reset is cut and only data paths are
# checked. rst_n reaches every control flop unbuffered until the layout flow
# buffers it, so its slew before placement says nothing about the design.
# GSF_PRE_LAYOUT is set only by the pre-layout timing run, and layout times
# rst_n like any other input.
if {[info exists ::env(GSF_PRE_LAYOUT)]} {
  set_false_path -from [get_ports rst_n]
}
