// Egress, after common.f
mns_egress_pkg.sv
mns_egress_queues.sv
mns_egress_dwrr.sv
mns_egress_credits.sv
mns_egress.sv
