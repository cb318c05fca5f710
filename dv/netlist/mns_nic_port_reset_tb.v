// NIC port stage netlist out of reset

`timescale 1ns / 1ps

module mns_nic_port_reset_tb;

`define MNS_PORT_UNIT mns_nic_port
`define MNS_PORT_COUNT 1
`include "port_reset_tb.vh"

endmodule
