# Unit netlist in generic gates for simulation

yosys -import

set root [file normalize [file join [file dirname [info script]] ..]]
set top $::env(TOP)
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]

# Read every cell with its function, so that flattening leaves plain gates
# and flops, and keep the macros as black boxes for the project's models
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  yosys read_liberty -ignore_miss_func [file join $lib_dir asap7sc7p5t_$group]
}
foreach model [lsort [glob [file join $root rtl common macros *.sv]]] {
  yosys read_liberty -lib [file join $lib_dir "[file rootname [file tail $model]].lib"]
}

# Flatten the netlist and rename it, so that a wrapper with the RTL's
# parameters can stand in the unit's place
yosys read_verilog $::env(NETLIST)
yosys hierarchy -check -top $top
yosys flatten

# Drop the internal names, whose aliases of wide buses would give Verilator
# lines of more than its 40,000 tokens
yosys opt_clean -purge
yosys rename $top ${top}_netlist
yosys check -assert
yosys write_verilog -noattr -selected [file join $::env(OUT_DIR) ${top}_netlist.v]
