# =============================================================================
# boundary.tcl
# Unit boundary hold constraints on the run's clock tree
# =============================================================================

# Both sides of a unit boundary sit on one clock tree in the block, and a run
# has only its own. A boundary is therefore split at a fixed time after the
# clock edge at the flops: the launching side must not change its output
# earlier, and the capturing side is timed with inputs that change that early.
# Inputs are referred to the run's earliest flop and outputs to its latest, so
# the skew inside the run is charged to it. The flops are found at the BC
# corner, and the reference pins follow each corner's own tree.

# The split time is read from the constraints beside this file, because the
# flow's later steps see only the constraints that it wrote out
set ::boundary_sdc [file join [file dirname [file normalize [info script]]] kcf.sdc]

proc boundary_change { } {
  set handle [open $::boundary_sdc r]
  set text [read $handle]
  close $handle
  if { ![regexp -line {^set\s+boundary_change\s+([0-9.]+)\s*$} $text -> value] } {
    error "$::boundary_sdc sets no boundary_change"
  }
  return $value
}

# Earliest and latest register clock pins of the BC corner
proc boundary_flops { } {
  sta::with_output_to_variable text {
    report_clock_latency -scenes BC -digits 1
  }
  set rise [string first "rise -> rise" $text]
  if { $rise < 0 } {
    error "no rise latency at the BC corner"
  }
  set pins {}
  foreach line [lrange [split [string range $text $rise end] "\n"] 1 end] {
    if { [string match "*---*" $line] } {
      break
    }
    if { [regexp {network latency (\S+)\s*$} $line -> pin] } {
      lappend pins $pin
    }
  }
  if { [llength $pins] == 1 } {
    lappend pins [lindex $pins 0]
  }
  if { [llength $pins] != 2 } {
    error "no earliest and latest flop in the BC latency report"
  }
  return $pins
}

# A margin moves both sides away from the split, for repair before routing
proc boundary_delays { margin } {
  set change [boundary_change]
  lassign [boundary_flops] earliest latest
  unset_input_delay -clock clk [all_inputs -no_clocks]
  unset_output_delay -clock clk [all_outputs]
  set_input_delay -min [expr {$change - $margin}] -clock clk \
    -reference_pin [get_pins $earliest] -add_delay [all_inputs -no_clocks]
  set_output_delay -min [expr {-($change + $margin)}] -clock clk \
    -reference_pin [get_pins $latest] -add_delay [all_outputs]
  return [list $earliest $latest $change $margin]
}
