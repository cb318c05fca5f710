# Slow-corner timing after OpenROAD buffering, optionally after placement

set top $::env(TOP)
set out_dir $::env(OUT_DIR)
set place [expr {[info exists ::env(PLACE)] && $::env(PLACE)}]
set root [file normalize [file join [file dirname [info script]] ..]]
set platform [file join $::env(FLOW_HOME) platforms asap7]
set lib_dir [file join $platform lib NLDM]

# Technology, cells and macros
suppress_message STA 1212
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
set_false_path -from [get_ports i_rst_n]
source [file join $platform setRC.tcl]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t

# Place and estimate wires
if {$place} {
  puts "== global placement"
  source [file join $platform openRoad make_tracks.tcl]
  place_pins -hor_layers M4 -ver_layers M5 -random
  global_placement -density 0.6 -skip_io
  estimate_parasitics -placement
  puts "== placed, before repair"
  report_worst_slack -max -digits 1
}

# Buffer for slew, capacitance and fanout, then size on placed wires
puts "== repair"
repair_design
if {$place} {
  repair_timing -setup -skip_pin_swap
  estimate_parasitics -placement
}
report_worst_slack -max -digits 1
report_tns -digits 1
set report [file join $out_dir $top.repaired.rpt]
report_checks -path_delay max -fields {fanout net} -digits 1 > $report
puts "paths in $report"
exit
