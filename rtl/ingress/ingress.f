// Ingress, after common.f
mns_ingress_pkg.sv
mns_ingress_frame.sv
mns_ingress_classify.sv
mns_ingress_tables.sv
mns_ingress_bucket.sv
mns_ingress_policer.sv
mns_ingress.sv
mns_nic_port.sv
