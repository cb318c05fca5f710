// Deparser, after common.f
mns_deparser_pkg.sv
mns_deparser_program.sv
mns_deparser_template.sv
mns_deparser_writeback.sv
mns_deparser_prefix.sv
mns_deparser_checksum.sv
mns_deparser_editor.sv
mns_deparser.sv
