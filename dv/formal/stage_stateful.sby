[tasks]
words4

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_stage_stateful mns_pkg.sv mns_secded_enc.sv mns_secded_dec.sv mns_ram_1r1w.sv mns_ecc_ram.sv mns_stage_pkg.sv mns_stage_stateful.sv mns_stage_stateful_check.sv mns_stage_stateful_bind.sv
prep -top mns_stage_stateful
setundef -undriven -anyseq

[files]
words4: src/words4/mns_pkg.sv
src/mns_secded_enc.sv
src/mns_secded_dec.sv
src/mns_ram_1r1w.sv
src/mns_ecc_ram.sv
src/mns_stage_pkg.sv
src/mns_stage_stateful.sv
mns_stage_stateful_check.sv
mns_stage_stateful_bind.sv
