# Synthesis of one block to ASAP7 cells with buffered fanout

yosys -import

set root [file normalize [file join [file dirname [info script]] ..]]
set top $::env(TOP)
set out_dir $::env(OUT_DIR)
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]

# Slow corner, regular threshold voltage
set cell_libs {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  lappend cell_libs [file join $lib_dir asap7sc7p5t_$group]
}
set seq_lib [lindex $cell_libs end]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the macro libraries as black boxes
set liberty_args {}
foreach model [lsort [glob [file join $root rtl common macros *.sv]]] {
  set lib [file join $lib_dir "[file rootname [file tail $model]].lib"]
  yosys read_liberty -lib $lib
  lappend liberty_args -liberty $lib
}
foreach lib $cell_libs {
  yosys read_liberty -lib $lib
}

# Elaborate with the requested parameters, if any
set param_args {}
if {[info exists ::env(PARAMS)]} {
  foreach param $::env(PARAMS) {
    lappend param_args -G $param
  }
}
yosys read_slang -F $::env(FLIST) --top $top {*}$param_args
yosys hierarchy -check -top $top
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
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args

# Give ABC a driver and a load, so it buffers and sizes against the target.
# Without them a flop drives hundreds of pins through one small inverter.
set constr_file [file join $out_dir $top.abc.constr]
set handle [open $constr_file w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle
yosys abc -D 2500 -constr $constr_file {*}$cell_args {*}$dont_use_args

yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys check -assert

# Reports and netlist
yosys tee -q -o [file join $out_dir $top.stat.rpt] stat -top $top {*}$cell_args {*}$liberty_args
yosys write_verilog -noattr -noexpr [file join $out_dir $top.v]
