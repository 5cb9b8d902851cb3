# ============================================================================
# gsf.sdc
# Core clock and port constraints
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period     15.625
set io_max         [expr {0.25 * $clk_period}]
set io_min         [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# The clock is ideal before layout, so uncertainty stands in for skew and jitter
set_clock_uncertainty -setup 0.300 [get_clocks clk]
set_clock_uncertainty -hold  0.100 [get_clocks clk]
set_clock_transition         0.150 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load         0.006 [all_outputs]
