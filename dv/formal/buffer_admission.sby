[tasks]
banks4

[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_buffer mns_pkg.sv mns_ram_1r1w.sv mns_ram_sp.sv mns_fifo.sv fakeram7_64x21.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram7_256x256.sv mns_buffer_pkg.sv mns_buffer_free_list.sv mns_buffer_bank_arbiter.sv mns_buffer_cell_store.sv mns_buffer_payload_writer.sv mns_buffer_header_writer.sv mns_buffer_reader.sv mns_buffer_release.sv mns_buffer_admission.sv mns_buffer.sv mns_buffer_admission_check.sv mns_buffer_admission_bind.sv
# Replace the writers, the release path, the reader and the cell store by free
# outputs, which the checker constrains by the writers' rules
cutpoint w:u_payload_writer.o_* w:u_header_writer.o_* w:u_release.o_* w:u_reader.o_* w:u_cell_store.o_*
prep -top mns_buffer

[files]
banks4: src/banks4/mns_pkg.sv
src/mns_ram_1r1w.sv
src/mns_ram_sp.sv
src/mns_fifo.sv
src/fakeram7_64x21.sv
src/fakeram7_256x32.sv
src/fakeram7_2048x39.sv
src/fakeram7_256x256.sv
src/mns_buffer_pkg.sv
src/mns_buffer_free_list.sv
src/mns_buffer_bank_arbiter.sv
src/mns_buffer_cell_store.sv
src/mns_buffer_payload_writer.sv
src/mns_buffer_header_writer.sv
src/mns_buffer_reader.sv
src/mns_buffer_release.sv
src/mns_buffer_admission.sv
src/mns_buffer.sv
mns_buffer_admission_check.sv
mns_buffer_admission_bind.sv
