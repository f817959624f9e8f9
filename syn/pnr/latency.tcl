# =============================================================================
# latency.tcl
# Clock insertion delay and flop clock-to-output of a routed run
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/6_latency.rpt
set handle [open $report w]
puts $handle "Clock latency and clock-to-output of $::env(DESIGN_NICKNAME)"
close $handle

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# The shortest register-to-register path starts at the fastest launch, so its
# first arc gives the smallest clock-to-output time of the corner
foreach corner $::env(CORNERS) {
  set handle [open $report a]
  puts $handle "Corner $corner"
  close $handle
  report_clock_latency -scenes $corner -digits 1 >> $report
  report_checks -path_delay min -corner $corner -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -digits 1 >> $report
}
