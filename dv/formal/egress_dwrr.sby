[tasks]
turns3
bound3

[options]
mode prove
turns3: depth 4
bound3: depth 24

[engines]
smtbmc yices

[script]
turns3: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_egress_dwrr mns_pkg.sv mns_egress_pkg.sv mns_egress_dwrr.sv mns_egress_dwrr_check.sv mns_egress_dwrr_bind.sv
bound3: read_slang -D FORMAL -D MNS_FLOP_TABLES -D MNS_DWRR_ISSUE_READY -D SYNTHESIS --top mns_egress_dwrr mns_pkg.sv mns_egress_pkg.sv mns_egress_dwrr.sv mns_egress_dwrr_check.sv mns_egress_dwrr_bind.sv
prep -top mns_egress_dwrr
memory_map
opt -fast

[files]
turns3: src/turns3/mns_pkg.sv
bound3: src/bound3/mns_pkg.sv
src/mns_egress_pkg.sv
src/mns_egress_dwrr.sv
mns_egress_dwrr_check.sv
mns_egress_dwrr_bind.sv
