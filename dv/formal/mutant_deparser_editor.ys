# Original editor as gold, with the push length clamped as the deparser does
read_slang -D SYNTHESIS -D MNS_EDITOR=mns_deparser_editor --top mns_deparser_editor_clamp src/m012/mns_pkg.sv src/mns_deparser_pkg.sv src/mns_deparser_editor.sv mns_deparser_editor_clamp.sv
prep -flatten -top mns_deparser_editor_clamp
rename mns_deparser_editor_clamp gold
design -stash gold

# Mutant editor as gate
read_slang -D SYNTHESIS -D MNS_EDITOR=mns_deparser_editor_mutant --top mns_deparser_editor_clamp src/m012/mns_pkg.sv src/mns_deparser_pkg.sv src/mns_deparser_editor_mutant.sv mns_deparser_editor_clamp.sv
prep -flatten -top mns_deparser_editor_clamp
rename mns_deparser_editor_clamp gate
design -stash gate

# Match the registers and outputs by name and prove every pair
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
