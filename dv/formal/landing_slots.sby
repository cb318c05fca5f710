[tasks]
nic4
switch8

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
nic4: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_landing mns_pkg.sv mns_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv mns_fifo.sv mns_landing_pkg.sv mns_landing_reader.sv mns_landing_stream.sv mns_landing.sv mns_landing_slot_check.sv mns_landing_slot_bind.sv
switch8: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS -G N_OUTPUTS=4 -G OUT_BYTES=32 --top mns_landing mns_pkg.sv mns_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv mns_fifo.sv mns_landing_pkg.sv mns_landing_reader.sv mns_landing_stream.sv mns_landing.sv mns_landing_slot_check.sv mns_landing_slot_bind.sv
# Replace the output streams and the cell reader by free outputs. The checker
# lets a stream end only a packet whose header it was given.
cutpoint w:g_output*u_stream.o_* w:u_reader.o_*
prep -top mns_landing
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
nic4: src/nic4/mns_pkg.sv
switch8: src/switch8/mns_pkg.sv
src/mns_ram_1r1w.sv
src/fakeregfile_32x46.sv
src/fakeregfile_64x64.sv
src/fakeregfile_128x64.sv
src/mns_fifo.sv
src/mns_landing_pkg.sv
src/mns_landing_reader.sv
src/mns_landing_stream.sv
src/mns_landing.sv
mns_landing_slot_check.sv
mns_landing_slot_bind.sv
