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
