// Parser and header cache, after common.f
mns_parser_pkg.sv
mns_parser_program.sv
mns_parser_step.sv
mns_parser_extract.sv
mns_parser.sv
mns_header_cache.sv
