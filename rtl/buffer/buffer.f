// Packet buffer, after common.f
mns_buffer_pkg.sv
mns_buffer_free_list.sv
mns_buffer_bank_arbiter.sv
mns_buffer_cell_store.sv
mns_buffer_payload_writer.sv
mns_buffer_header_writer.sv
mns_buffer_reader.sv
mns_buffer_release.sv
mns_buffer_admission.sv
mns_buffer.sv
