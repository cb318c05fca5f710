// Landing buffer and output join, after common.f
mns_landing_pkg.sv
mns_landing_reader.sv
mns_landing_stream.sv
mns_landing.sv
