[tasks]
modules33
drain5

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_cfg_sequencer mns_pkg.sv mns_stage_pkg.sv mns_cfg_pkg.sv mns_cfg_sequencer.sv mns_cfg_sequencer_check.sv mns_cfg_sequencer_bind.sv
prep -top mns_cfg_sequencer
setundef -undriven -anyseq

[files]
modules33: src/modules33/mns_pkg.sv
drain5: src/drain5/mns_pkg.sv
src/mns_stage_pkg.sv
src/mns_cfg_pkg.sv
src/mns_cfg_sequencer.sv
mns_cfg_sequencer_check.sv
mns_cfg_sequencer_bind.sv
