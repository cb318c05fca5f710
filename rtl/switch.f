// Switch build, top mns_switch_top
// Paths are relative to this file, read it with -F

// Common library, same order as common/common.f
common/mns_pkg.sv
common/mns_ram_1r1w.sv
common/mns_ram_sp.sv
common/mns_tcam.sv
common/mns_secded_enc.sv
common/mns_secded_dec.sv
common/mns_ecc_ram.sv
common/mns_fifo.sv

// Ingress, with the switch port stage
-F ingress/ingress.f
ingress/mns_switch_pkg.sv
ingress/mns_switch_port.sv

// Packet buffer
-F buffer/buffer.f

// Parser
-F parser/parser.f

// Match-action stage
-F stage/stage.f

// Deparser
-F deparser/deparser.f

// Egress scheduler and launch
-F egress/egress.f

// Landing buffer and output join
-F landing/landing.f

// Configuration
-F cfg/cfg.f

// Top
top/mns_core.sv
top/mns_switch_top.sv
