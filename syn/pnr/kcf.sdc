# =============================================================================
# kcf.sdc
# Layout constraints of every unit run, in ps and fF
# =============================================================================

set clk_period 2034

set input_max  500
set output_max 500

# A unit run times its ports from the ideal clock edge, while the flops on both
# sides of a unit boundary sit on the clock tree of the block. Hold across a
# boundary is budgeted from both sides, each assuming no logic on the other.
# The minimum input delay is the earliest a launching flop can change, its
# insertion delay and clock-to-output time. Both are the smallest of the BC
# corner in the routed kcf_detect_back run (make pnr-latency-kcf_detect_back,
# 6_latency.rpt).
set launch_latency  85.6
set launch_clk_to_q 37.4
set input_min       [expr {$launch_latency + $launch_clk_to_q}]

# The minimum output delay charges the capturing flop's insertion delay and
# hold time. The insertion delay is a budget for the tree of the block at the
# BC corner, and every run's own BC insertion delay is checked against it and
# against launch_latency (make pnr-report). The hold time is the 20 ps of the
# synthesis constraints.
set capture_latency 100.0
set capture_hold    20.0
set output_min      [expr {-($capture_latency + $capture_hold)}]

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
