// Stage netlist out of reset

`timescale 1ns / 1ps

module mns_stage_reset_tb;

  localparam integer RUN_CYCLES = 3000;

`include "unit_sizes.vh"

  reg               clk;
  reg               rst_n;

  wire [     130:0] scrub_rsp;
  wire [       7:0] ahead;
  wire [  HV_W-1:0] hv;
  wire [SIDE_W-1:0] side;
  wire [      32:0] ecc;
  wire              init_done;

  wire [       5:0] control;

  mns_stage u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ahead    (8'd0),
      .i_hv       ({HV_W{1'b0}}),
      .i_side     ({SIDE_W{1'b0}}),
      .i_cfg      (1061'd0),
      .i_scrub    (24'd0),
      .o_scrub    (scrub_rsp),
      .o_ahead    (ahead),
      .o_hv       (hv),
      .o_side     (side),
      .o_ecc      (ecc),
      .o_init_done(init_done)
  );

  // The valid bit at the top of each record, the two error flags of the ECC
  // event and the initialization flag
  assign control = {scrub_rsp[130], ahead[7], side[SIDE_W-1], ecc[32:31], init_done};

  // Check that nothing is launched or flagged without a vector
  task check_idle(output reg failed);
    begin
      failed = {scrub_rsp[130], ahead[7], side[SIDE_W-1], ecc[32:31]} !== 5'd0;
      if (failed) $display("FAIL: idle stage shows activity, control outputs %b", control);
    end
  endtask

`define MNS_RESET_INIT_DONE init_done
`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"

endmodule
