# =============================================================================
# boundary_cts.tcl
# Boundary constraints and timing repair after the clock tree
# =============================================================================

source [file join [file dirname [info script]] boundary.tcl]

# The flops at the ends of the tree can move by a few ps in routing, so the
# repair aims 5 ps past the split. Sign-off sets the delays again on the
# routed tree with no margin.
set boundary [boundary_delays 5.0]
puts "Boundary launch [lindex $boundary 0] capture [lindex $boundary 1]"

estimate_parasitics -placement
# A run whose tree spreads far, as around macros, may need more hold buffers
# than the repair inserts by default
set buffer_args {}
if {[info exists ::env(PNR_HOLD_BUFFER_PERCENT)]} {
  set buffer_args [list -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT)]
}
repair_timing_helper {*}$buffer_args

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "Detailed placement failed after boundary repair: $message"
}
check_placement -verbose
