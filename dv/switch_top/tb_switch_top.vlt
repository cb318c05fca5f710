`verilator_config

// Ports of the wrapper for the testbench, the buffer's descriptor output as a latency probe,
// and the stage input sideband as a probe of where maintenance slots enter
public_flat_rw -module "tb_switch_top" -var "*"
public_flat_rd -module "mns_buffer" -var "o_enq_valid"
public_flat_rd -module "mns_buffer" -var "o_enq"
public_flat_rd -module "mns_stage" -var "i_side"
