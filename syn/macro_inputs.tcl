# Unit inputs that reach a macro pin without a flop

yosys -import

set root [file normalize [file join [file dirname [info script]] ..]]
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
set unit $::env(TOP)
set report [file join $::env(OUT_DIR) $::env(REPORT)]
set defines [expr {[info exists ::env(DEFINES)] ? $::env(DEFINES) : ""}]
set params [expr {[info exists ::env(PARAMS)] ? $::env(PARAMS) : ""}]

# Read the macros as black boxes with their pin directions
set macros {}
foreach model [lsort [glob [file join $root rtl common macros *.sv]]] {
  set macro [file rootname [file tail $model]]
  lappend macros $macro
  yosys read_liberty -lib [file join $lib_dir $macro.lib]
}

# Read the list printed by a command into a Tcl list
proc listed {args} {
  global report
  set file "$report.list"
  yosys tee -q -o $file {*}$args
  set handle [open $file r]
  set lines [split [string trim [read $handle]] "\n"]
  close $handle
  file delete $file
  return [lsearch -all -inline -not $lines ""]
}

# Elaborate the unit with its arrays as flops, so every memory is a flop
set param_args {}
foreach param $params {
  lappend param_args -G $param
}
yosys read_slang {*}$defines -F $::env(FLIST) --top $unit --ignore-assertions --no-implicit-memories {*}$param_args
yosys hierarchy -top $unit
yosys proc
yosys flatten
yosys opt_clean
if {[llength [listed select -list $unit/t:\$mem_v2]] > 0} {
  error "$unit has memories, which the cone search cannot pass"
}

# Follow the inputs forward through logic, stopping at flops and macros.
# Only the clock is left out, since the reset is timed like a data input.
set state_types [concat {$dff $dffe $sdff $sdffe $sdffce $adff $adffe $aldff $aldffe $dffsr $dffsre $dlatch $adlatch $dlatchsr $sr $ff} $macros]
set state_rule "-[join $state_types ,]"
yosys select -set starts $unit/i:* $unit/w:i_clk %d
yosys select -set cone @starts %co*:$state_rule

# Group the macro tiles by the RAM that holds them
set rams {}
set ram_macro {}
foreach macro $macros {
  foreach cell [listed select -list $unit/t:$macro] {
    set name [lindex [split $cell /] end]
    regsub {\.g_macro\..*$} $name {} ram
    dict lappend rams $ram $name
    dict set ram_macro $ram $macro
  }
}

# Input pins of each macro type, without its clocks
proc input_pins {macro} {
  global lib_dir
  set pins {}
  foreach line [split [exec zcat -f [file join $lib_dir $macro.lib]] "\n"] {
    if {[regexp {^\s*(pin|bus)\s*\(\s*(\w+)\s*\)} $line -> kind pin]} {
      set current $pin
    } elseif {[regexp {^\s*direction\s*:\s*input} $line] && [info exists current]} {
      if {[lsearch $pins $current] < 0 && ![string match *clk* $current]} {
        lappend pins $current
      }
    }
  }
  if {[llength $pins] < 3} {
    error "$macro: found only the input pins {$pins} in its Liberty file"
  }
  return $pins
}

# Check every input pin of every RAM
set found 0
set lines {}
set macro_count [llength [listed select -list $unit/t:fake*]]
dict for {ram tiles} $rams {
  set macro [dict get $ram_macro $ram]
  set pattern [string map {[ ? ] ?} $ram]
  yosys select -set ram_cells $unit/c:$pattern.g_macro.* $unit/c:$pattern $unit/t:$macro %i %u
  set reached {}
  foreach pin [input_pins $macro] {
    yosys select -set pin_wires @ram_cells %ci1:+$macro\[$pin\] @cone %i $unit/w:* %i
    if {[llength [listed select -list @pin_wires]] == 0} {
      continue
    }
    set inputs {}
    foreach input [listed select -list @pin_wires %ci*:$state_rule $unit/i:* %i] {
      lappend inputs [lindex [split $input /] end]
    }
    lappend reached "$pin from [join [lsort $inputs] {, }]"
  }
  if {[llength $reached] > 0} {
    lappend lines "$unit $ram ([llength $tiles] x $macro): [join $reached {; }]"
    incr found
  }
}

# Write the paths found
set handle [open $report w]
puts $handle "$unit $defines $params: $macro_count macro tiles in [dict size $rams] RAMs, $found RAMs with a pin reached from an input"
foreach line [lsort $lines] {
  puts $handle $line
}
close $handle
