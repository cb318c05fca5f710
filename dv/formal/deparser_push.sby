[tasks]
bound

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_deparser mns_pkg.sv mns_ecc_ram_free.sv mns_deparser_pkg.sv mns_deparser_program.sv mns_deparser_template.sv mns_deparser_writeback.sv mns_deparser_prefix.sv mns_deparser_checksum.sv mns_deparser_editor.sv mns_deparser.sv mns_deparser_push_check.sv mns_deparser_push_bind.sv
# Keep only the push length path, as the overlay bank proof does for its reads
hierarchy -top mns_deparser
proc
flatten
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

[files]
src/bound/mns_pkg.sv
src/mns_deparser_pkg.sv
src/mns_deparser_program.sv
src/mns_deparser_template.sv
src/mns_deparser_writeback.sv
src/mns_deparser_prefix.sv
src/mns_deparser_checksum.sv
src/mns_deparser_editor.sv
src/mns_deparser.sv
mns_ecc_ram_free.sv
mns_deparser_push_check.sv
mns_deparser_push_bind.sv
