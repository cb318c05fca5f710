// Layout groups over the NIC build, read with -F
-F ../../../rtl/nic.f

mns_stage_layout_group.sv
mns_stage_lookup_group.sv
mns_stage_table_group.sv
mns_buffer_write_group.sv
mns_buffer_read_group.sv
mns_parser_walk_group.sv
