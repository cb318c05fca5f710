[tasks]
slots4
switch8

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
slots4: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_egress mns_pkg.sv mns_ram_1r1w.sv mns_fifo.sv mns_egress_pkg.sv mns_egress_queues.sv mns_egress_dwrr.sv mns_egress_credits.sv mns_egress.sv mns_egress_launch_check.sv mns_egress_launch_bind.sv
switch8: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS -D MNS_FORMAL_FOUR_OUTPUTS -G N_OUTPUTS=4 --top mns_egress mns_pkg.sv mns_ram_1r1w.sv mns_fifo.sv mns_egress_pkg.sv mns_egress_queues.sv mns_egress_dwrr.sv mns_egress_credits.sv mns_egress.sv mns_egress_launch_check.sv mns_egress_launch_bind.sv
# Replace the queues by free outputs, which the checker constrains by the
# rule of the egress_queues proof
cutpoint w:g_output*u_queues.o_*
prep -top mns_egress
# Keep only the logic that the rules read
delete -output
setundef -undriven -anyseq
opt_clean
memory_map
opt -fast
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce
opt_clean
splitcells
opt_expr
opt_clean

[files]
slots4: src/slots4/mns_pkg.sv
switch8: src/switch8/mns_pkg.sv
src/mns_ram_1r1w.sv
src/mns_fifo.sv
src/mns_egress_pkg.sv
src/mns_egress_queues.sv
src/mns_egress_dwrr.sv
src/mns_egress_credits.sv
src/mns_egress.sv
mns_egress_launch_check.sv
mns_egress_launch_bind.sv
