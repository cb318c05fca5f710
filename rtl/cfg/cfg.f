mns_cfg_pkg.sv
mns_cfg_decoder.sv
mns_cfg_sequencer.sv
mns_cfg_banks.sv
mns_cfg_counter_bank.sv
mns_cfg_counters.sv
mns_cfg_irq.sv
mns_cfg_regs.sv
mns_cfg_init.sv
mns_cfg_scrub.sv
mns_cfg.sv
