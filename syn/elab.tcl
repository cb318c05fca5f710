# Elaboration check of one build

yosys -import

set root [file normalize [file join [file dirname [info script]] ..]]
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
set dump_file [file join $::env(OUT_DIR) buffers.il]

# Macro definitions of the build, for example -DMNS_LAYOUT_SMALL
set defines [expr {[info exists ::env(DEFINES)] ? $::env(DEFINES) : ""}]

# Count buffers that carry x bits. read_slang drives a variable that is
# never assigned from an x constant, which check does not report.
proc count_undriven {dump_file} {
  yosys tee -q -o $dump_file dump t:\$buf
  set undriven 0
  set cell ""
  set handle [open $dump_file r]
  while {[gets $handle line] >= 0} {
    if {[regexp {^\s*cell \S+ (\S+)} $line -> name]} {
      set cell $name
    } elseif {[regexp {^\s*connect \\A (.*)$} $line -> value] && [regexp {'[01xz]*x} $value]} {
      yosys log -warning "undriven bits reach buffer $cell: $value"
      incr undriven
    }
  }
  close $handle
  return $undriven
}

foreach top $::env(TOPS) {
  yosys log "Elaborating $top from $::env(FLIST)"
  yosys design -reset

  # Read the macro libraries as black boxes
  foreach model [lsort [glob [file join $root rtl common macros *.sv]]] {
    yosys read_liberty -lib [file join $lib_dir "[file rootname [file tail $model]].lib"]
  }

  # read_slang defines SYNTHESIS, so arrays over 4096 bits become macro
  # instances and a large RAM is never expanded into flops.
  yosys read_slang {*}$defines -F $::env(FLIST) --top $top
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten

  # Latches, loops, undriven and multiply driven nets
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  yosys check -assert
  set undriven [count_undriven $dump_file]
  if {$undriven > 0} {
    error "$top: $undriven buffers carry undriven bits"
  }
  yosys stat
}
