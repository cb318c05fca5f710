[tasks]
words2
cover

[options]
words2: mode prove
words2: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MNS_FLOP_TABLES -D SYNTHESIS --top mns_cfg_decoder mns_pkg.sv mns_stage_pkg.sv mns_cfg_pkg.sv mns_cfg_decoder.sv mns_cfg_decoder_check.sv mns_cfg_decoder_bind.sv
prep -top mns_cfg_decoder
# Map the resource depth ROM to logic, because induction treats a memory's contents as free
memory_map
opt -fast
setundef -undriven -anyseq

[files]
words2: src/words2/mns_pkg.sv
cover: src/cover/mns_pkg.sv
src/mns_stage_pkg.sv
src/mns_cfg_pkg.sv
src/mns_cfg_decoder.sv
mns_cfg_decoder_check.sv
mns_cfg_decoder_bind.sv
