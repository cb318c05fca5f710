// Switch port stage netlist out of reset

`timescale 1ns / 1ps

module mns_switch_port_reset_tb;

`define MNS_PORT_UNIT mns_switch_port
`define MNS_PORT_COUNT 4
`include "port_reset_tb.vh"

endmodule
