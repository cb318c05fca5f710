// Port stage reset testbench body

// Include it in the module of a port stage testbench after defining
// MNS_PORT_UNIT (the stage) and MNS_PORT_COUNT (its stream ports).

  localparam integer RUN_CYCLES = 200;
  localparam integer PORTS = `MNS_PORT_COUNT;
  localparam integer WORD_VALID = 1037;

  reg                clk;
  reg                rst_n;

  wire   [PORTS-1:0] rx_tready;
  wire   [   1037:0] word;

  wire   [  PORTS:0] control;

  `MNS_PORT_UNIT u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_init_done(1'b1),
      .i_rx_tvalid({PORTS{1'b0}}),
      .o_rx_tready(rx_tready),
      .i_rx_tdata (1024'd0),
      .i_rx_tkeep (128'd0),
      .i_rx_tlast ({PORTS{1'b0}}),
      .i_rx_tuser ({2 * PORTS{1'b0}}),
      .o_word     (word)
  );

  // Ready of every port and the valid bit of the word record
  assign control = {rx_tready, word[WORD_VALID]};

  // Check every stream ready in reset
  initial begin
    #0.5;
    if (rx_tready !== {PORTS{1'b0}}) begin
      $display("FAIL: o_rx_tready is %b in reset", rx_tready);
      $finish;
    end
  end

  // Check that no word leaves without a beat. The single NIC port must also
  // be ready again, while the switch ports are left to their arbiter.
  task check_idle(output reg failed);
    begin
      failed = (PORTS == 1 && rx_tready !== 1'b1) || word[WORD_VALID] !== 1'b0;
      if (failed) $display("FAIL: idle port shows ready %b, word valid %b", rx_tready,
                           word[WORD_VALID]);
    end
  endtask

`define MNS_RESET_IDLE_CHECK check_idle
`include "reset_check.vh"
`undef MNS_PORT_UNIT
`undef MNS_PORT_COUNT
