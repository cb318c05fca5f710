# Setup and hold slack of a routed block at each corner

set results $::env(RESULTS_DIR)
set platform [file join $::env(FLOW_HOME) platforms asap7]
set lib_dir [file join $platform lib NLDM]
set root [file normalize [file join [file dirname [info script]] .. ..]]

suppress_message STA 1212

# Slow and fast cell libraries, macros in both
define_corners WC BC
set groups {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz OA_RVT_%s_nldm_211120.lib.gz SIMPLE_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib}
foreach {corner process} {WC SS BC FF} {
  foreach group $groups {
    read_liberty -corner $corner [file join $lib_dir asap7sc7p5t_[format $group $process]]
  }
  foreach model [lsort [glob [file join $root rtl common macros *.sv]]] {
    read_liberty -corner $corner [file join $lib_dir "[file rootname [file tail $model]].lib"]
  }
}

# Routed block with extracted wires, a globally routed block with wires
# estimated from its routing guides, or an earlier stage with wires
# estimated from its placement
set stage [expr {[info exists ::env(STAGE)] ? $::env(STAGE) : "6_final"}]
read_db [file join $results $stage.odb]
read_sdc [file join $results $stage.sdc]
set spef [file join $results $stage.spef]
set from_guides 0
if {[file exists $spef]} {
  set figures [list "== wires from $spef"]
  # Read the SPEF once for each corner. Read once without -corner, it
  # annotated the slow corner only and left the fast corner with no wires.
  foreach corner {WC BC} {
    read_spef -corner $corner $spef
  }
} elseif {[grt::have_routes]} {
  set figures [list "== wires from global routing"]
  set from_guides 1
  source [file join $platform setRC.tcl]
  estimate_parasitics -global_routing
} else {
  set figures [list "== wires estimated from the placement"]
  source [file join $platform setRC.tcl]
  estimate_parasitics -placement
}
set_propagated_clock [all_clocks]

# Worst slack and total negative slack of each check at each corner
foreach corner {WC BC} {
  foreach {check kind} {max setup min hold} {
    set scene [sta::find_scene $corner]
    set slack [sta::format_time [sta::worst_slack_scene $scene $check] 1]
    set tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene $check] 1]
    lappend figures "corner $corner $kind worst slack $slack tns $tns"
  }
}

# Signal nets with two or more pins and no wire, before detailed routing
# those without a global route, and at each corner those timed with wires
set nets 0
set unrouted 0
set unguided 0
array set wired {WC 0 BC 0}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
  if {[llength [$net getGuides]] == 0} {
    incr unguided
  }
  set timed_net [sta::find_net [$net getName]]
  foreach corner {WC BC} {
    if {$timed_net ne "NULL"
        && [$timed_net wire_capacitance [sta::find_scene $corner] max] > 0} {
      incr wired($corner)
    }
  }
}
lappend figures "unrouted nets $unrouted of $nets"
foreach corner {WC BC} {
  lappend figures "corner $corner nets with wires $wired($corner) of $nets"
}
if {$from_guides} {
  lappend figures "nets without a global route $unguided of $nets"
}

# Figures on the console and, with REPORTS_DIR set, in a report
foreach line $figures {
  puts $line
}
if {[info exists ::env(REPORTS_DIR)]} {
  set file [open [file join $::env(REPORTS_DIR) ${stage}_corner_slack.rpt] w]
  puts $file [join $figures "\n"]
  close $file
}

# Worst path of each check over both corners
set report [file join $results $stage.corner_paths.rpt]
report_checks -path_delay max -fields {fanout net} -digits 1 > $report
report_checks -path_delay min -fields {fanout net} -digits 1 >> $report
puts "paths in $report"
exit
