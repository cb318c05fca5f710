// Parser for synthesis, paths relative to this file
-F ../rtl/common/common.f
-F ../rtl/parser/parser.f
mns_parser_step_timing.sv
