[tasks]
rows4

[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_buffer_free_list mns_pkg.sv mns_ram_1r1w.sv mns_buffer_pkg.sv mns_buffer_free_list.sv mns_buffer_free_list_check.sv mns_buffer_free_list_bind.sv
prep -top mns_buffer_free_list

[files]
rows4: src/rows4/mns_pkg.sv
src/mns_ram_1r1w.sv
src/mns_buffer_pkg.sv
src/mns_buffer_free_list.sv
mns_buffer_free_list_check.sv
mns_buffer_free_list_bind.sv
