// NIC port stage netlist out of reset

`timescale 1ns / 1ps

module mns_nic_port_reset_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 200;
  localparam integer WORD_VALID = 1037;

  reg             clk;
  reg             rst_n;

  wire            rx_tready;
  wire   [1037:0] word;

  wire   [   1:0] control;
  integer         cycle;
  integer         unknown_cycles;

  mns_nic_port u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_init_done(1'b1),
      .i_rx_tvalid(1'b0),
      .o_rx_tready(rx_tready),
      .i_rx_tdata (1024'd0),
      .i_rx_tkeep (128'd0),
      .i_rx_tlast (1'b0),
      .i_rx_tuser (2'd0),
      .o_word     (word)
  );

  // Stream ready and the valid bit of the word record
  assign control = {rx_tready, word[WORD_VALID]};

  always #1.25 clk = !clk;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    unknown_cycles = 0;

    // Hold reset from power-up with every flop unknown
    #0.5;
    if (word[WORD_VALID] !== 1'bx) begin
      $display("FAIL: word valid known before the first clock edge");
      $finish;
    end
    if (rx_tready !== 1'b0) begin
      $display("FAIL: o_rx_tready is %b in reset", rx_tready);
      $finish;
    end
    $display("reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Check the control outputs in every cycle after reset, inputs idle
    $display("released reset, checking %0d cycles", RUN_CYCLES);
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1.0;
      if (^control === 1'bx) begin
        if (unknown_cycles == 0) $display("cycle %0d: control outputs %b", cycle, control);
        unknown_cycles = unknown_cycles + 1;
      end
    end

    // No beat was offered, so no word may leave
    if (unknown_cycles != 0) begin
      $display("FAIL: control outputs unknown in %0d of %0d cycles", unknown_cycles, RUN_CYCLES);
    end else if (rx_tready !== 1'b1 || word[WORD_VALID] !== 1'b0) begin
      $display("FAIL: idle port shows ready %b, word valid %b", rx_tready, word[WORD_VALID]);
    end else begin
      $display("PASS: every control output known in %0d cycles after reset", RUN_CYCLES);
    end
    $finish;
  end

endmodule
