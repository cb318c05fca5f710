`verilator_config

// Ports of the wrapper for the testbench, and the buffer's descriptor output as a latency probe
public_flat_rw -module "tb_switch_top" -var "*"
public_flat_rd -module "mns_buffer" -var "o_enq_valid"
public_flat_rd -module "mns_buffer" -var "o_enq"
