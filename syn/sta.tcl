# =============================================================================
# sta.tcl
# OpenSTA timing and area report of the netlist
# =============================================================================

set top        $::env(SYN_TOP)
set build      $::env(SYN_BUILD)
set netlist    $::env(SYN_NETLIST)
set sdc        $::env(SYN_SDC)
set std_libs   $::env(SYN_STD_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set time_file  $::env(SYN_TIME)
set report     $::env(SYN_REPORT)
set path_file  $::env(SYN_PATHS)

set worst_count 10
set path_limit 50000

# The SS libraries carry timing groups on output pins, which are harmless
suppress_msg 1212

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# The standard cells are read first so that their units (ps, fF) are the
# units of every command and report.
foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

proc plain_name {object} {
  return [string map {"\\" ""} [get_full_name $object]]
}

# Unit path and register of a pin, with every index folded
proc stage_of {pin_name} {
  set name [regsub {/[^/]*$} $pin_name ""]
  set name [regsub {_reg$} $name ""]
  set name [regsub {(\[[0-9]+\])+$} $name ""]
  return [regsub -all {\[[0-9]+\]} $name {[*]}]
}

proc split_stage {stage} {
  set dot [string last "." $stage]
  if {$dot < 0} {
    return [list $::top $stage]
  }
  return [list [string range $stage 0 [expr {$dot - 1}]] [string range $stage [expr {$dot + 1}] end]]
}

# Cell count, largest fanout and most used cell types along a path
proc path_logic {path} {
  set counts [dict create]
  set total 0
  set fanout 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set loads [expr {[llength [get_pins -quiet -of_objects [get_nets -quiet -of_objects $pin]]] - 1}]
    set fanout [expr {max($fanout, $loads)}]
    set cells [get_cells -quiet -of_objects $pin]
    if {[llength $cells] == 0} {
      continue
    }
    set type [regsub {_ASAP7_75t_R$} [get_property [lindex $cells 0] ref_name] ""]
    dict incr counts $type
    incr total
  }
  set common {}
  foreach {type count} [lrange [lsort -stride 2 -index 1 -integer -decreasing $counts] 0 5] {
    lappend common "$count $type"
  }
  return "$total cells, fanout up to $fanout: [join $common {, }]"
}

proc ruled {handle title} {
  puts $handle ""
  puts $handle [string repeat "-" 78]
  puts $handle $title
  puts $handle [string repeat "-" 78]
}

set out [open $report w]

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

set wall "unknown"
set memory "unknown"
set handle [open $time_file r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)} $line -> value]} {
    set wall $value
  }
  if {[regexp {Maximum resident set size \(kbytes\): (\d+)} $line -> value]} {
    set memory [format "%.2f GB" [expr {$value / 1048576.0}]]
  }
}
close $handle

puts $out [string repeat "=" 78]
puts $out "Synthesis and timing report, $top, $build build"
puts $out [string repeat "=" 78]

ruled $out "Run"
puts $out [format "%-28s %s" "Top" $top]
puts $out [format "%-28s %s" "Build" $build]
puts $out [format "%-28s %s" "Corner" "ASAP7 RVT, SS, 0.63 V, 100 C, NLDM"]
puts $out [format "%-28s %.0f ps" "Clock period" [get_property [get_clocks clk] period]]
puts $out [format "%-28s %s" "Synthesis wall time" $wall]
puts $out [format "%-28s %s" "Synthesis peak memory" $memory]

# -----------------------------------------------------------------------------
# Setup summary
# -----------------------------------------------------------------------------

set wns [worst_slack -max]
set tns [total_negative_slack -max]
set whs [worst_slack -min]

# Endpoints are grouped by unit and register. Every failing group and at
# least the ten worst groups are kept, each described by its worst path. Path
# objects die at the next path search, so everything is copied out here.
set failing_count 0
set group_count [dict create]
set group_text [dict create]
set group_pin [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count $path_limit \
                -endpoint_path_count 1] {
  set slack [get_property $path slack]
  set key [stage_of [plain_name [get_property $path endpoint]]]
  if {$slack < 0} {
    incr failing_count
    dict incr group_count $key
  }
  if {[dict exists $group_text $key] || ($slack >= 0 && [dict size $group_text] >= $worst_count)} {
    continue
  }
  dict set group_text $key [list $slack \
    [stage_of [plain_name [get_property $path startpoint]]] [path_logic $path]]
  dict set group_pin $key [get_property $path endpoint]
}
if {$failing_count >= $path_limit} {
  set failing_count "$failing_count or more"
}

ruled $out "Setup"
puts $out [format "%-28s %10.1f ps" "Worst setup slack" $wns]
puts $out [format "%-28s %10.1f ps" "Total negative slack" $tns]
puts $out [format "%-28s %10s" "Failing endpoints" $failing_count]
puts $out [format "%-28s %10.1f ps" "Worst hold slack (ideal)" $whs]

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------

ruled $out "Worst paths"
puts $out [format "%9s  %s" "Slack" "Startpoint -> endpoint"]
foreach path [find_timing_paths -path_delay max -group_path_count $worst_count -endpoint_path_count 1] {
  puts $out [format "%9.1f  %s" [get_property $path slack] [plain_name [get_property $path startpoint]]]
  puts $out [format "%9s  -> %s" "" [plain_name [get_property $path endpoint]]]
}

# -----------------------------------------------------------------------------
# Stages
# -----------------------------------------------------------------------------

ruled $out "Stages"
puts $out [format "%9s  %8s  %s" "Slack" "Failing" "Unit, start register, end register, logic"]
dict for {key text} $group_text {
  lassign $text slack start logic
  lassign [split_stage $key] unit stage
  set count [expr {[dict exists $group_count $key] ? [dict get $group_count $key] : 0}]
  puts $out [format "%9.1f  %8d  %s" $slack $count $unit]
  puts $out [format "%19s  from %s" "" $start]
  puts $out [format "%19s  to   %s" "" $stage]
  puts $out [format "%19s  %s" "" $logic]
}

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------

set type_count [dict create]
set type_area [dict create]
set cell_total 0
set area_total 0.0
set macro_area 0.0
set sequential_area 0.0
foreach cell [get_cells *] {
  set type [get_property $cell ref_name]
  if {![dict exists $type_area $type]} {
    dict set type_area $type [get_property [get_lib_cells -of_objects $cell] area]
    dict set type_count $type 0
  }
  dict incr type_count $type
  set area [dict get $type_area $type]
  incr cell_total
  set area_total [expr {$area_total + $area}]
  if {[string match "fake*" $type]} {
    set macro_area [expr {$macro_area + $area}]
  } elseif {[string match "DFF*" $type]} {
    set sequential_area [expr {$sequential_area + $area}]
  }
}

ruled $out "Cells"
puts $out [format "%-28s %12d" "Cells" $cell_total]
puts $out [format "%-28s %12.1f um2" "Area" $area_total]
puts $out [format "%-28s %12.1f um2" "Macro area" $macro_area]
puts $out [format "%-28s %12.1f um2" "Flop area" $sequential_area]
puts $out [format "%-28s %12.1f um2" "Other standard cells" [expr {$area_total - $macro_area - $sequential_area}]]
puts $out ""
puts $out [format "%-28s %10s %14s" "Cell type" "Count" "Area (um2)"]
set rows {}
dict for {type count} $type_count {
  lappend rows [list $type $count [expr {$count * [dict get $type_area $type]}]]
}
foreach row [lsort -index 2 -real -decreasing $rows] {
  lassign $row type count area
  puts $out [format "%-28s %10d %14.1f" $type $count $area]
}

puts $out ""
puts $out "End of report"
close $out

# -----------------------------------------------------------------------------
# Path detail
# -----------------------------------------------------------------------------

set fields {fanout cap slew}
report_checks -path_delay max -group_path_count $worst_count -endpoint_path_count 1 \
  -fields $fields -digits 1 > $path_file
dict for {key pin} $group_pin {
  report_checks -path_delay max -to $pin -fields $fields -digits 1 >> $path_file
}

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------

# A path that misses the clock fails the run, after the reports are written
if {$wns < 0} {
  puts "Error: worst setup slack is $wns ps, with $failing_count failing endpoints"
  exit 1
}
