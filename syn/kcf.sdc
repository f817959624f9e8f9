# =============================================================================
# kcf.sdc
# Timing constraints, times in ps and loads in fF
# =============================================================================

set clock_period    2034
set input_max       500
set input_min       50
set output_max      500
set output_min      -20

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# The reset tree is not buffered before placement, so the reset pins are not
# timed. The ports are gated by a separate copy of the synchronized reset,
# which is timed as data.
set reset_pins [get_pins -hierarchical {*/RESETN */SETN}]
set_false_path -from [get_ports rst_n]
set_false_path -to $reset_pins
