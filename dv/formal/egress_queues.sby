[tasks]
queues2

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_egress_queues mns_pkg.sv mns_ram_1r1w.sv mns_egress_pkg.sv mns_egress_queues.sv mns_egress_queues_check.sv mns_egress_queues_bind.sv
prep -top mns_egress_queues
setundef -undriven -anyseq
memory_map
opt -fast

[files]
queues2: src/queues2/mns_pkg.sv
src/mns_ram_1r1w.sv
src/mns_egress_pkg.sv
src/mns_egress_queues.sv
mns_egress_queues_check.sv
mns_egress_queues_bind.sv
