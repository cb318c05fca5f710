# Slow-corner timing of a unit netlist after buffering

set top $::env(TOP)
set out_dir $::env(OUT_DIR)
set root [file normalize [file join [file dirname [info script]] ..]]
set platform [file join $::env(FLOW_HOME) platforms asap7]
set lib_dir [file join $platform lib NLDM]

# Skip the warning on timing groups of output pins in the ASAP7 libraries
suppress_message STA 1212

# Technology, cells and macros
read_lef [file join $platform lef asap7_tech_1x_201209.lef]
read_lef [file join $platform lef asap7sc7p5t_28_R_1x_220121a.lef]
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty [file join $lib_dir asap7sc7p5t_$group]
}
foreach model [lsort [glob [file join $root rtl common macros *.sv]]] {
  set macro [file rootname [file tail $model]]
  read_lef [file join $platform lef $macro.lef]
  read_liberty [file join $lib_dir $macro.lib]
}

read_verilog [file join $out_dir $top.v]
link_design $top
read_sdc [file join $root syn orfs constraints.sdc]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Time data pins only, because the reset net is buffered at placement
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
puts "== before buffering"
report_worst_slack -max -digits 1

# Buffer the nets that ABC could not see whole. A net that drives macro
# pins, such as a bucket address into 120 register file tiles, carries a
# single gate's load in ABC and is left unbuffered.
puts "== buffer"
repair_design -pre_placement
puts "== after buffering"
report_worst_slack -max -digits 1
report_tns -digits 1

# Report the worst path to each of the worst endpoints
set report [file join $out_dir $top.paths.rpt]
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout net} -digits 1 > $report

# Name the worst path by the nets its flops drive, since mapping renames them
proc flop_net {pin} {
  set inst [get_full_name [$pin instance]]
  set outputs [get_pins -quiet $inst/Q*]
  if {[llength $outputs] == 0} {
    return [get_full_name $pin]
  }
  return [get_full_name [get_nets -of_objects [lindex $outputs 0]]]
}
foreach path [find_timing_paths -path_delay max -group_path_count 1] {
  set pins [[$path path] pins]
  set names [lmap pin $pins {get_full_name $pin}]
  set launch [lsearch -inline -glob $names */CLK]
  if {$launch eq ""} {
    set start [lindex $pins end]
  } else {
    set start [get_pins $launch]
  }
  puts "worst path from [flop_net $start] to [flop_net [$path pin]]"
}
puts "paths in $report"
exit
