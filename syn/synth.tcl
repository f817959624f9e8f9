# =============================================================================
# synth.tcl
# Yosys synthesis to ASAP7 standard cells and macros
# =============================================================================

yosys -import

set top        $::env(SYN_TOP)
set file_list  $::env(SYN_FILE_LIST)
set netlist    $::env(SYN_NETLIST)
set std_libs   $::env(SYN_STD_LIBS)
set dff_lib    $::env(SYN_DFF_LIB)
set macro_libs $::env(SYN_MACRO_LIBS)
set macro_dir  $::env(SYN_MACRO_DIR)
set abc_delay  $::env(SYN_ABC_DELAY)
set max_bits   $::env(SYN_MEMORY_MAX_BITS)
set carry_map  $::env(SYN_CARRY_MAP)

set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# The RAM wrappers are swapped for their macro views. Every library cell is
# read as a black box first, so that the checks know its pin directions.
foreach lib [concat $std_libs $macro_libs] {
  read_liberty -lib $lib
}

set macro_views {kcf_ram_1p.sv kcf_ram_1r1w.sv}
set sources {}
set defines {}
set swapped 0
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+define+*" $line]} {
    foreach macro [lrange [split $line "+"] 2 end] {
      lappend defines -D $macro
    }
    continue
  }
  if {[file tail $line] in $macro_views} {
    lappend sources [file join $macro_dir [file tail $line]]
    incr swapped
  } else {
    lappend sources $line
  }
}
close $handle
if {$swapped != [llength $macro_views]} {
  error "the file list does not hold both RAM wrappers"
}

read_slang -D SYNTHESIS --ignore-assertions --top $top {*}$defines {*}$sources
hierarchy -check -top $top

# Nothing may rely on an initial value, so none is carried into the netlist
select -assert-none a:init

# -----------------------------------------------------------------------------
# Coarse synthesis and the memory check
# -----------------------------------------------------------------------------

synth -flatten -top $top -booth -noabc -run :fine

set too_big 0
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $cell WIDTH] * [rtlil::get_param -uint $module $cell SIZE]}]

  # A constant table has no write port and becomes logic
  if {[rtlil::get_param -uint $module $cell WR_PORTS] == 0} {
    log "table in logic: $cell, $bits bits"
    continue
  }
  log "memory in flops: $cell, $bits bits"
  if {$bits > $max_bits} {
    set too_big 1
  }
}
if {$too_big} {
  error "a memory over $max_bits bits would be built from flops"
}

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------

# Carry chains become Kogge-Stone prefix trees, as in the layout flow, unless
# the run asks for ripple carries
synth -top $top -noabc -extra-map $carry_map -run fine:check
opt -purge

# Flops are named after the signal they hold, so that timing reports can be
# read by unit and stage. Tcl has its own rename, hence the yosys prefix.
yosys rename -wire -suffix _reg {t:$_*DFF*}

set dont_use_args {}
foreach pattern $dont_use {
  lappend dont_use_args -dont_use $pattern
}
set lib_args {}
foreach lib $std_libs {
  lappend lib_args -liberty $lib
}

dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

# With a constraint file ABC also buffers and sizes, which the high-fanout
# pipeline enable needs before it can be timed at all.
set constr [file rootname $netlist].constr
set handle [open $constr w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 4.0"
close $handle
abc -D $abc_delay -constr $constr {*}$lib_args {*}$dont_use_args

opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
splitnets
opt_clean -purge

# -----------------------------------------------------------------------------
# Checks and output
# -----------------------------------------------------------------------------

check -assert -mapped
tee -o [file rootname $netlist].stat stat {*}$lib_args {*}[concat {*}[lmap lib $macro_libs {list -liberty $lib}]]
write_verilog -noattr -noexpr -nohex -nodec $netlist
