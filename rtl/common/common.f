// Common library, package first
mns_pkg.sv
mns_ram_1r1w.sv
mns_ram_sp.sv
mns_tcam.sv
mns_secded_enc.sv
mns_secded_dec.sv
mns_ecc_ram.sv
mns_fifo.sv
