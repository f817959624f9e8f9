# =============================================================================
# shell.tcl
# Turns the listed submodules of the top into ports
# =============================================================================

set top $::env(DESIGN_NAME)

# Each listed instance is removed, and its pins become ports of the top with
# the direction reversed. The copy of the clock is dropped, so that no clock
# net leaves the run as a data output.
foreach cell $::env(PNR_SHELL_CELLS) {
  expose -evert -sep _ $top/c:$cell
  delete -port $top/w:${cell}_clk
}

# Split of a shell that is still over the cell limit
if { [env_var_exists_and_non_empty PNR_SHELL_CUTS] } {
  foreach wire $::env(PNR_SHELL_CUTS) {
    expose -cut -sep _ $top/w:$wire
  }
}

# The logic that drives only the dropped outputs is removed with them
if { [env_var_exists_and_non_empty PNR_SHELL_DROP] } {
  set selection {}
  foreach item $::env(PNR_SHELL_DROP) {
    lappend selection [expr { [string match %* $item] ? $item : "$top/$item" }]
  }
  delete -port {*}$selection
}

# A port that only passes a net from an input to an output holds no logic of
# the run, and each end of it would be timed against the run's own clock tree.
# Such outputs are removed, and so are the inputs that are left unused. A port
# of which only some bits go is split into bits first. The buffers of the
# frontend's assignments are removed before the ports are read.
set ports_script [file join [file dirname [info script]] shell_ports.py]

proc shell_ports {top script} {
  set ports_json [file join $::env(OBJECTS_DIR) shell_ports.json]
  yosys opt_clean
  yosys write_json $ports_json
  return [exec python3 $script --json $ports_json --top $top]
}

set split {}
foreach {action name} [shell_ports $top $ports_script] {
  if {$action eq "split"} {
    lappend split $top/w:[string map {[ ? ] ?} $name]
  }
}
if {[llength $split] > 0} {
  splitnets -ports {*}$split
}
foreach {action name} [shell_ports $top $ports_script] {
  if {$action eq "split"} {
    error "shell port $name is still to be split"
  }
  delete -port $top/w:[string map {[ ? ] ?} $name]
}
