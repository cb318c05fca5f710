# Core synthesis from the interface logic of its units

yosys -import

set root [file normalize [file join [file dirname [info script]] ..]]
set top $::env(TOP)
set out_dir $::env(OUT_DIR)
set flist $::env(FLIST)
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
set units {mns_ingress mns_parser mns_header_cache mns_stage mns_deparser mns_buffer mns_egress mns_landing mns_cfg}

# The deparser edits the header in the cycle its inputs arrive, so its
# input logic is most of the unit and too large to join here. Its own run
# gives these inputs 600 ps, and they come straight from the last stage's
# vector flops and the header cache macros. Only the read request that
# passes through to the header cache is kept.
set budgeted_inputs {mns_deparser {i_hv i_side i_hc_window i_hc_record}}

# Slow corner, regular threshold voltage
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  lappend cell_libs [file join $lib_dir asap7sc7p5t_$group]
}
set seq_lib [lindex $cell_libs end]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set macros {}
foreach model [lsort [glob [file join $root rtl common macros *.sv]]] {
  lappend macros [file rootname [file tail $model]]
}

# Cells that hold state end an interface path
set state_types [concat {$dff $dffe $sdff $sdffe $sdffce $adff $adffe $aldff $aldffe $dffsr $dffsre $dlatch $adlatch $dlatchsr $sr $ff} $macros]
set state_rule "-[join $state_types ,]"
set state_select {}
foreach type $state_types {
  lappend state_select t:$type
  if {[llength $state_select] > 1} {
    lappend state_select %u
  }
}

# Select the logic from the unit inputs to the first state and from the
# last state to the outputs, with the fan-in of every gate on those paths.
# The clock and reset are left out, because they reach every flop.
proc interface_paths {unit} {
  global state_rule state_select budgeted_inputs
  set skipped [list $unit/w:i_clk $unit/w:i_rst_n]
  if {[dict exists $budgeted_inputs $unit]} {
    foreach input [dict get $budgeted_inputs $unit] {
      lappend skipped $unit/w:$input
    }
  }
  set unions [lrepeat [expr {[llength $skipped] - 1}] %u]
  yosys select -set starts $unit/i:* {*}$skipped {*}$unions %d
  yosys select -set in_cone @starts %co*:$state_rule
  yosys select -set in_fanin @in_cone %ci*:$state_rule
  yosys select -set out_cone $unit/o:* %ci*:$state_rule
  yosys select -set paths @in_cone @in_fanin @out_cone
  yosys select -set ends @paths %co1 @paths %ci1 %u {*}$state_select %i
}

proc read_libraries {} {
  global lib_dir macros cell_libs
  foreach macro $macros {
    yosys read_liberty -lib [file join $lib_dir $macro.lib]
  }
  foreach lib $cell_libs {
    yosys read_liberty -lib $lib
  }
}

# Read the list printed by a command into a Tcl list
proc listed {args} {
  global out_dir
  set file [file join $out_dir listed.txt]
  yosys tee -q -o $file {*}$args
  set handle [open $file r]
  set lines [split [string trim [read $handle]] "\n"]
  close $handle
  return [lsearch -all -inline -not $lines ""]
}

# Parameters a unit declares in its header, which are the ones an
# instance can set
proc header_parameters {unit} {
  global root
  set source [lindex [glob [file join $root rtl * $unit.sv]] 0]
  set handle [open $source r]
  set text [read $handle]
  close $handle
  set start [string first "module $unit" $text]
  set header [string range $text $start [string first ");" $text $start]]
  return [regexp -all -inline {\mparameter\s+\w+\s+(\w+)\s*=} $header]
}

# Elaborate the core with every unit as a black box, with the requested
# parameters, if any
puts "== core $top with black-box units ([clock format [clock seconds] -format %T])"
read_libraries
set blackbox_args {}
foreach unit $units {
  lappend blackbox_args --blackboxed-module $unit
}
set top_param_args {}
if {[info exists ::env(PARAMS)]} {
  foreach param $::env(PARAMS) {
    lappend top_param_args -G $param
  }
}
yosys read_slang -F $flist --top $top --ignore-assertions --no-implicit-memories {*}$blackbox_args \
  {*}$top_param_args
yosys hierarchy -top $top

# Find each distinct unit instance by its type and parameters
set instances {}
set cells {}
foreach unit $units {
  set params {}
  foreach {match param} [header_parameters $unit] {
    lappend params $param
  }
  foreach path [listed select -list $top/t:$unit] {
    set cell [lindex [split $path /] 1]
    set values {}
    foreach param $params {
      lappend values $param [rtlil::get_param -int $top $cell $param]
    }
    set key [list $unit $values]
    if {![dict exists $instances $key]} {
      dict set instances $key "${unit}_model[dict size $instances]"
    }
    dict set cells $cell [dict get $instances $key]
  }
}
yosys design -save core

# Reduce each unit to its interface paths
dict for {key model} $instances {
  lassign $key unit values
  puts "== interface of $unit $values ([clock format [clock seconds] -format %T])"
  yosys design -reset
  read_libraries
  set param_args {}
  foreach {param value} $values {
    lappend param_args -G $param=$value
  }
  yosys read_slang -F $flist --top $unit --ignore-assertions --no-implicit-memories {*}$param_args
  yosys hierarchy -top $unit
  yosys opt_clean
  if {[llength [listed select -list $unit/t:\$mem_v2]] > 0} {
    error "$unit has memories, which the interface paths cannot pass"
  }
  interface_paths $unit
  yosys delete $unit/t:* @paths @ends %u %d

  # Keep the outputs of the end flops and macros, which now drive nothing
  yosys setattr -set keep 1 @ends %co1 $unit/w:* %i
  yosys opt_clean
  yosys tee -q -o [file join $out_dir $model.stat.rpt] stat
  yosys rename $unit $model
  yosys design -copy-to models $model
}

# Put the interface models in place of the units
puts "== join the interface models ([clock format [clock seconds] -format %T])"
yosys design -load core
yosys design -copy-from models {*}[dict values $instances]
dict for {cell model} $cells {
  set selection "$top/[string map {\[ \\\[ \] \\\]} $cell]"
  set unset_args {}
  foreach line [listed dump $selection] {
    if {[regexp {^\s*parameter \\(\S+)} $line -> param]} {
      lappend unset_args -unset $param
    }
  }
  yosys setparam -type $model {*}$unset_args $selection
}
yosys hierarchy -top $top
yosys flatten
set core_inputs [lmap path [listed select -list $top/i:*] {lindex [split $path /] 1}]

# Drive the inputs of the flops and macros that only launch interface
# paths from new top ports, so that they are not optimized away as
# constants. The ports are taken away again after mapping.
yosys setundef -undriven -expose
yosys synth -top $top -flatten

# Map to cells
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
set cell_args {}
foreach lib $cell_libs {
  lappend cell_args -liberty $lib
}
set liberty_args {}
foreach macro $macros {
  lappend liberty_args -liberty [file join $lib_dir $macro.lib]
}
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args

# Give ABC a driver and a load, as for a single unit
set constr_file [file join $out_dir $top.abc.constr]
set handle [open $constr_file w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle
yosys abc -D 2500 -constr $constr_file {*}$cell_args {*}$dont_use_args

yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys check -assert

# Turn the extra ports back into undriven wires for the timer, because an
# input delay on each of them slows OpenSTA to a crawl
yosys select -set model_inputs $top/i:* {*}[lmap port $core_inputs {string cat $top/w: $port}] \
    {*}[lrepeat [expr {[llength $core_inputs] - 1}] %u] %d
yosys delete -port @model_inputs

# Reports and netlist
yosys tee -q -o [file join $out_dir $top.stat.rpt] stat -top $top {*}$cell_args {*}$liberty_args
yosys write_verilog -noattr -noexpr [file join $out_dir $top.v]
