[tasks]
ingress
parser
stage
deparser
egress_parser
egress_stage
egress_deparser

[options]
mode prove
ingress: depth 4
parser: depth 15
stage: depth 14
deparser: depth 11
egress_parser: depth 15
egress_stage: depth 14
egress_deparser: depth 11

[engines]
smtbmc yices

[script]
ingress: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_ingress mns_pkg.sv mns_ecc_ram_free.sv mns_fifo.sv mns_ingress_pkg.sv mns_ingress_frame.sv mns_ingress_classify.sv mns_ingress_tables.sv mns_ingress_bucket.sv mns_ingress_policer.sv mns_ingress.sv mns_ingress_bank_check.sv mns_ingress_bank_bind.sv
parser: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_parser mns_pkg.sv mns_ecc_ram_free.sv mns_parser_pkg.sv mns_parser_program.sv mns_parser_step.sv mns_parser_extract.sv mns_parser.sv mns_bank_check.sv mns_parser_bank_bind.sv
egress_parser: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS -G EGRESS=1 --top mns_parser mns_pkg.sv mns_ecc_ram_free.sv mns_parser_pkg.sv mns_parser_program.sv mns_parser_step.sv mns_parser_extract.sv mns_parser.sv mns_bank_check.sv mns_parser_bank_bind.sv
stage: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_stage mns_pkg.sv mns_ecc_ram_free.sv mns_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv mns_tcam.sv mns_stage_pkg.sv mns_h3_pkg.sv mns_stage_scrub.sv mns_stage_cfg.sv mns_stage_overlay.sv mns_stage_key.sv mns_stage_range.sv mns_stage_stateful.sv mns_stage_hash.sv mns_stage_exact.sv mns_stage_stash.sv mns_stage_ternary.sv mns_stage_action.sv mns_stage_vliw.sv mns_stage_operand.sv mns_stage_crossbar.sv mns_stage_alu.sv mns_stage_alu_array.sv mns_stage.sv mns_bank_check.sv mns_stage_bank_bind.sv
egress_stage: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS -G EGRESS=1 -G EXACT_BUCKETS=256 -G STASH_ENTRIES=16 -G TERNARY_ENTRIES=64 -G STATEFUL_DEPTH=8192 --top mns_stage mns_pkg.sv mns_ecc_ram_free.sv mns_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv mns_tcam.sv mns_stage_pkg.sv mns_h3_pkg.sv mns_stage_scrub.sv mns_stage_cfg.sv mns_stage_overlay.sv mns_stage_key.sv mns_stage_range.sv mns_stage_stateful.sv mns_stage_hash.sv mns_stage_exact.sv mns_stage_stash.sv mns_stage_ternary.sv mns_stage_action.sv mns_stage_vliw.sv mns_stage_operand.sv mns_stage_crossbar.sv mns_stage_alu.sv mns_stage_alu_array.sv mns_stage.sv mns_bank_check.sv mns_stage_bank_bind.sv
deparser: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_deparser mns_pkg.sv mns_ecc_ram_free.sv mns_deparser_pkg.sv mns_deparser_program.sv mns_deparser_template.sv mns_deparser_writeback.sv mns_deparser_prefix.sv mns_deparser_checksum.sv mns_deparser_editor.sv mns_deparser.sv mns_bank_check.sv mns_deparser_bank_bind.sv
egress_deparser: read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS -G EGRESS=1 --top mns_deparser mns_pkg.sv mns_ecc_ram_free.sv mns_deparser_pkg.sv mns_deparser_program.sv mns_deparser_template.sv mns_deparser_writeback.sv mns_deparser_prefix.sv mns_deparser_checksum.sv mns_deparser_editor.sv mns_deparser.sv mns_bank_check.sv mns_deparser_bank_bind.sv
ingress: prep -flatten -top mns_ingress
parser: hierarchy -top mns_parser
egress_parser: hierarchy -top mns_parser
stage: hierarchy -top mns_stage
egress_stage: hierarchy -top mns_stage
deparser: hierarchy -top mns_deparser
egress_deparser: hierarchy -top mns_deparser
# Keep only the logic that the rules read. The unit outputs stop being
# ports, and flops, small arrays and wide cells are split to bits, so that
# the data path and every unread field of a packed register are removed.
# Arrays of more than 64 rows are left whole, and they drop out once nothing
# reads them.
proc
flatten
# Drop the keep marks of the ALU carry tree, which are for the mapper only
setattr -unset keep w:*
delete -output
setundef -undriven -anyseq
opt_clean
memory_collect
opt_clean
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$adffe t:$aldff
opt_clean
splitcells
opt_expr
opt_clean
memory_map t:$mem_v2 r:SIZE<=64 %i
opt -fast
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$adffe t:$aldff
opt_clean
splitcells
opt_expr
opt_clean
splitcells
opt_expr
opt_clean

[files]
ingress: src/ingress/mns_pkg.sv
parser: src/parser/mns_pkg.sv
egress_parser: src/egress_parser/mns_pkg.sv
stage: src/stage/mns_pkg.sv
egress_stage: src/egress_stage/mns_pkg.sv
deparser: src/deparser/mns_pkg.sv
egress_deparser: src/egress_deparser/mns_pkg.sv
src/mns_fifo.sv
src/mns_ram_1r1w.sv
src/fakeregfile_32x46.sv
src/fakeregfile_64x64.sv
src/fakeregfile_128x64.sv
src/mns_tcam.sv
src/mns_ingress_pkg.sv
src/mns_ingress_frame.sv
src/mns_ingress_classify.sv
src/mns_ingress_tables.sv
src/mns_ingress_bucket.sv
src/mns_ingress_policer.sv
src/mns_ingress.sv
src/mns_parser_pkg.sv
src/mns_parser_program.sv
src/mns_parser_step.sv
src/mns_parser_extract.sv
src/mns_parser.sv
src/mns_stage_pkg.sv
src/mns_h3_pkg.sv
src/mns_stage_scrub.sv
src/mns_stage_cfg.sv
src/mns_stage_overlay.sv
src/mns_stage_key.sv
src/mns_stage_range.sv
src/mns_stage_stateful.sv
src/mns_stage_hash.sv
src/mns_stage_exact.sv
src/mns_stage_stash.sv
src/mns_stage_ternary.sv
src/mns_stage_action.sv
src/mns_stage_vliw.sv
src/mns_stage_operand.sv
src/mns_stage_crossbar.sv
src/mns_stage_alu.sv
src/mns_stage_alu_array.sv
src/mns_stage.sv
src/mns_deparser_pkg.sv
src/mns_deparser_program.sv
src/mns_deparser_template.sv
src/mns_deparser_writeback.sv
src/mns_deparser_prefix.sv
src/mns_deparser_checksum.sv
src/mns_deparser_editor.sv
src/mns_deparser.sv
mns_ecc_ram_free.sv
mns_bank_check.sv
mns_ingress_bank_check.sv
mns_ingress_bank_bind.sv
mns_parser_bank_bind.sv
mns_stage_bank_bind.sv
mns_deparser_bank_bind.sv
