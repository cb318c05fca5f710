# Slow-corner timing of a synthesized netlist

# Nets are not yet buffered, so a high-fanout net such as a write decode
# reads slower here than after placement.

set top $::env(TOP)
set out_dir $::env(OUT_DIR)
set root [file normalize [file join [file dirname [info script]] ..]]
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]

foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty [file join $lib_dir asap7sc7p5t_$group]
}
foreach model [lsort [glob [file join $root rtl common macros *.sv]]] {
  read_liberty [file join $lib_dir "[file rootname [file tail $model]].lib"]
}
read_verilog [file join $out_dir $top.v]
link_design $top
read_sdc [file join $root syn orfs constraints.sdc]

# The reset net is buffered only at placement, so its unbuffered fanout
# delay means nothing here.
set reset_ports [get_ports -quiet i_rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

report_checks -path_delay max -digits 1 > [file join $out_dir $top.timing.rpt]
report_checks -path_delay min -digits 1 >> [file join $out_dir $top.timing.rpt]
report_wns > [file join $out_dir $top.wns.rpt]
report_tns >> [file join $out_dir $top.wns.rpt]
exit
