[tasks]
depth4
depth5
depth16

[options]
mode prove
depth4: depth 8
depth5: depth 10
depth16: depth 8

[engines]
smtbmc boolector

[script]
depth4: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS -G DEPTH=4 -G WIDTH=8 --top mns_fifo mns_pkg.sv mns_fifo.sv mns_fifo_check.sv mns_fifo_bind.sv
depth5: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS -G DEPTH=5 -G WIDTH=8 --top mns_fifo mns_pkg.sv mns_fifo.sv mns_fifo_check.sv mns_fifo_bind.sv
depth16: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS -G DEPTH=16 -G WIDTH=8 --top mns_fifo mns_pkg.sv mns_fifo.sv mns_fifo_check.sv mns_fifo_bind.sv
prep -top mns_fifo
setundef -undriven -anyseq

[files]
src/mns_pkg.sv
src/mns_fifo.sv
mns_fifo_check.sv
mns_fifo_bind.sv
