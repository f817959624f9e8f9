# =============================================================================
# kcf.sdc
# Layout constraints of every unit run, in ps and fF
# =============================================================================

set clk_period 2034

set input_max  500
set output_max 500

# Hold across a unit boundary is split at this time after the clock edge at
# the flops. It lies below the clock-to-output time of the fastest flop at the
# BC corner with the smallest load, so a port driven straight from a flop meets
# it, and it leaves the capturing side most of that time against its hold.
# Before the clock tree exists the edge is ideal. From clock tree synthesis on,
# boundary_cts.tcl and the sign-off refer the minimum delays to the run's own
# tree.
set boundary_change 25.0

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The maximum delays are budgets from the ideal edge, as in synthesis. They sit
# on a virtual clock, because a reference pin on the minimum delays of clk
# would also move them onto the tree.
create_clock -name clk_port -period $clk_period

# The reset is timed like any other input, with recovery and removal checks,
# because the flow buffers its net before routing
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max -clock clk_port $data_inputs
set_input_delay  -min $boundary_change -clock clk -add_delay $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min [expr {-$boundary_change}] -clock clk -add_delay [all_outputs]

# The minimum side has no driver delay and the smallest sink, so the split
# time is met at the port itself
set_driving_cell -max -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_input_transition -min 10.0 $data_inputs
set_load -max 2.0 [all_outputs]
set_load -min 0.5 [all_outputs]
