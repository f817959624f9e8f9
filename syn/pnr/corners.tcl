# =============================================================================
# corners.tcl
# Worst slack and paths of each corner after routing
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# The routed design is loaded as load_design does, but with the project's own
# constraints in place of the flow's copy, so that nothing a flow step or hook
# added to that copy reaches the sign-off
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db {*}[hier_options] $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl

# The routed parasitics are read for every corner, as in the final report
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Boundary delays on the routed tree, with no margin
source [file join [file dirname [info script]] boundary.tcl]
lassign [boundary_delays 0.0] earliest latest change

set report $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report w]
puts $handle "Boundary $change launch $earliest capture $latest"

# -----------------------------------------------------------------------------
# Worst slack
# -----------------------------------------------------------------------------

puts $handle "Slack"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack]
    if {[llength $paths] == 0} {
      close $handle
      error "no $check path at corner $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $handle [format "%-4s %-6s %12.3f" $corner $check $slack]
  }
}
puts $handle "End of slack"

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------

# A net with a driver and at least one load must have routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "Unrouted nets $unrouted"
close $handle

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -fields {fanout} \
      -digits 1 >> $report
  }
}
