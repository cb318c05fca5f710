[tasks]
m112

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top mns_cfg_banks_miter mns_pkg.sv mns_stage_pkg.sv mns_cfg_pkg.sv mns_cfg_banks.sv mns_cfg_banks_mutant.sv mns_cfg_banks_miter.sv
prep -flatten -top mns_cfg_banks_miter

[files]
m112: src/m112/mns_pkg.sv
src/mns_stage_pkg.sv
src/mns_cfg_pkg.sv
src/mns_cfg_banks.sv
src/mns_cfg_banks_mutant.sv
mns_cfg_banks_miter.sv
