// Reset check shared by the unit netlist testbenches

// Include it at the end of the testbench module, which declares clk, rst_n,
// RUN_CYCLES and the wire control. Before the include it can define
// MNS_RESET_INIT_DONE (the flag to wait for), MNS_RESET_REPORT_UNKNOWN (a
// task given the cycle that names the unknown outputs) and
// MNS_RESET_IDLE_CHECK (a task that reports the idle unit at the end of the
// run and sets its output bit on a fault).

  localparam integer RESET_CYCLES = 4;

  integer cycle;
  integer unknown_cycles;
  integer init_cycle;
  reg idle_failed;

  always #1.25 clk = !clk;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    unknown_cycles = 0;
    init_cycle = -1;
    idle_failed = 1'b0;

    // Hold reset from power-up with every flop and RAM row unknown
    #0.5;
    if (^control !== 1'bx) begin
      $display("FAIL: control outputs known before the first clock edge");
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
`ifdef MNS_RESET_REPORT_UNKNOWN
        if (unknown_cycles == 0) `MNS_RESET_REPORT_UNKNOWN(cycle);
`else
        if (unknown_cycles == 0) $display("cycle %0d: control outputs %b", cycle, control);
`endif
        unknown_cycles = unknown_cycles + 1;
      end
`ifdef MNS_RESET_INIT_DONE
      if (`MNS_RESET_INIT_DONE === 1'b1 && init_cycle < 0) begin
        init_cycle = cycle;
        $display("o_init_done set %0d cycles after reset", cycle);
      end
`endif
    end

    // Report the run, the unit's own idle checks last
    if (unknown_cycles != 0) begin
      $display("FAIL: control outputs unknown in %0d of %0d cycles", unknown_cycles, RUN_CYCLES);
      $finish;
    end
`ifdef MNS_RESET_INIT_DONE
    if (init_cycle < 0) begin
      $display("FAIL: o_init_done not set within %0d cycles", RUN_CYCLES);
      $finish;
    end
`endif
`ifdef MNS_RESET_IDLE_CHECK
    `MNS_RESET_IDLE_CHECK(idle_failed);
`endif
    if (!idle_failed) begin
      $display("PASS: every control output known in %0d cycles after reset", RUN_CYCLES);
    end
    $finish;
  end

  // Clear the hooks, because Icarus keeps a macro for the later files of one
  // compile
`undef MNS_RESET_INIT_DONE
`undef MNS_RESET_REPORT_UNKNOWN
`undef MNS_RESET_IDLE_CHECK
