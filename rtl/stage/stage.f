// Match-action stage, after common.f
mns_stage_pkg.sv
mns_h3_pkg.sv
mns_stage_scrub.sv
mns_stage_cfg.sv
mns_stage_overlay.sv
mns_stage_key.sv
mns_stage_range.sv
mns_stage_stateful.sv
mns_stage_hash.sv
mns_stage_exact.sv
mns_stage_stash.sv
mns_stage_ternary.sv
mns_stage_action.sv
mns_stage_vliw.sv
mns_stage_operand.sv
mns_stage_crossbar.sv
mns_stage_alu.sv
mns_stage_alu_array.sv
mns_stage.sv
