# =============================================================================
# kcf.sdc
# Layout constraints of every unit run, in ps and fF
# =============================================================================

set clk_period 2034

set input_max  500
set output_max 500
set output_min -20

# A unit run times its inputs from the ideal clock edge, while the flops that
# launch them in the block sit on the same clock tree as the capturing flops.
# The minimum input delay therefore adds the launching clock's insertion delay
# and a flop's clock-to-output time to the 50 ps of the synthesis constraints.
# Both figures are the smallest at the BC corner in the routed kcf_detect_back
# run (make pnr-latency-kcf_detect_back, 6_latency.rpt), so the input hold
# checks of both corners stay on the safe side.
set launch_latency  85.6
set launch_clk_to_q 37.4
set input_min       [expr {50 + $launch_latency + $launch_clk_to_q}]

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# The reset is timed like any other input, with recovery and removal checks,
# because the flow buffers its net before routing
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
