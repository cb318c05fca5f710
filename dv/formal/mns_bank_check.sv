// Overlay bank checker

module mns_bank_check
  import mns_pkg::*;
#(
    parameter int                   N_READS        = 1,
    // Cycles from the module going ahead to its vector at the unit input
    parameter int                   AHEAD_IN       = T_AHEAD,
    // Cycle of each overlay read after the module goes ahead, 8 bits each
    parameter logic [N_READS*8-1:0] READ_CYCLE     = '0,
    parameter bit                   AHEAD_OUT      = 1'b1,
    // An egress unit reads nothing for a packet that goes ahead as bypassed
    parameter bit                   EGRESS         = 1'b0,
    parameter int                   AHEAD_OUT_CYCLE = 1,
    parameter int                   SIDE_OUT_CYCLE = 1
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input ahead_t                     i_ahead,
    input hv_side_t                   i_side,
    input logic       [N_READS-1:0]   i_read_en,
    input module_id_t [N_READS-1:0]   i_read_module,
    input logic       [N_READS-1:0]   i_read_bank,
    input ahead_t                     i_out_ahead,
    input logic                       i_out_valid,
    input hv_side_t                   i_out_side
);

  function automatic int read_cycle(int read);
    return int'(READ_CYCLE[read*8+:8]);
  endfunction

  // Deepest cycle the rules look at
  function automatic int last_cycle();
    int last;
    last = SIDE_OUT_CYCLE > AHEAD_IN ? SIDE_OUT_CYCLE : AHEAD_IN;
    if (AHEAD_OUT && AHEAD_OUT_CYCLE > last) begin
      last = AHEAD_OUT_CYCLE;
    end
    for (int read = 0; read < N_READS; read++) begin
      if (read_cycle(read) > last) begin
        last = read_cycle(read);
      end
    end
    return last;
  endfunction

  localparam int LAST = last_cycle();

  // Module and bank of every packet, by cycles since it went ahead, and
  // whether its vector came in AHEAD_IN cycles after it
  ahead_t                   expected_r [1:LAST];
  ahead_t                   expected   [0:LAST];
  logic     [LAST:AHEAD_IN+1] entered_r;
  logic     [LAST:AHEAD_IN]  entered;
  logic     [N_READS-1:0]   read_rule;
  logic                     entry_rule;
  logic                     ahead_rule;
  logic                     side_rule;

  always_comb begin
    expected[0] = i_ahead;
    for (int cycle = 1; cycle <= LAST; cycle++) begin
      expected[cycle] = expected_r[cycle];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int cycle = 1; cycle <= LAST; cycle++) begin
      expected_r[cycle] <= i_rst_n ? expected[cycle-1] : '0;
    end
  end

  assign entered = {entered_r[LAST:AHEAD_IN+1], i_side.valid};

  always_ff @(posedge i_clk) begin
    for (int cycle = AHEAD_IN + 1; cycle <= LAST; cycle++) begin
      entered_r[cycle] <= i_rst_n && entered[cycle-1];
    end
  end

  // Packet at the unit input, AHEAD_IN cycles after its module
  assign entry_rule = !i_side.valid || (expected[AHEAD_IN].valid &&
      i_side.module_id == expected[AHEAD_IN].module_id && i_side.bank == expected[AHEAD_IN].bank &&
      (!i_side.bypass || expected[AHEAD_IN].bypass));

  // Each overlay read in the cycle of its packet uses the module and bank
  // that went ahead. A read after the vector came in is made only for a
  // vector, while a module can go ahead of a packet dropped before the unit.
  // At egress no read is enabled for a packet that went ahead as bypassed.
  for (genvar read = 0; read < N_READS; read++) begin : g_read
    ahead_t packet;
    logic   present;

    assign packet = expected[read_cycle(read)];
    assign present = packet.valid && (read_cycle(read) < AHEAD_IN || entered[read_cycle(read)]);
    assign read_rule[read] = (!i_read_en[read] || (packet.valid && !(EGRESS && packet.bypass))) && (!present ||
        (i_read_module[read] == packet.module_id && i_read_bank[read] == packet.bank));
  end

  // The module goes ahead of the next unit, and the packet leaves with its
  // own bank, bypassed only if it went ahead as bypassed
  assign ahead_rule = !AHEAD_OUT || (i_out_ahead.valid == expected[AHEAD_OUT_CYCLE].valid &&
      (!i_out_ahead.valid || (i_out_ahead.module_id == expected[AHEAD_OUT_CYCLE].module_id &&
                              i_out_ahead.bank == expected[AHEAD_OUT_CYCLE].bank &&
                              i_out_ahead.bypass == expected[AHEAD_OUT_CYCLE].bypass)));
  assign side_rule = !i_out_valid || (expected[SIDE_OUT_CYCLE].valid &&
      i_out_side.module_id == expected[SIDE_OUT_CYCLE].module_id &&
      i_out_side.bank == expected[SIDE_OUT_CYCLE].bank &&
      (!i_out_side.bypass || expected[SIDE_OUT_CYCLE].bypass));

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Start from reset, then take packets as the unit before guarantees them
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (entry_rule);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      for (int read = 0; read < N_READS; read++) begin
        assert (read_rule[read]);
      end
      assert (ahead_rule);
      assert (side_rule);
    end
  end
`else
  a_entry_follows_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_rule);
  for (genvar read = 0; read < N_READS; read++) begin : g_read_check
    a_read_own_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_rule[read]);
  end
  a_ahead_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_rule);
  a_side_keeps_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_rule);
`endif

endmodule
