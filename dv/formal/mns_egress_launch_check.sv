// Egress launch checker

module mns_egress_launch_check
  import mns_pkg::*;
  import mns_egress_pkg::*;
#(
    parameter int N_OUTPUTS = 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_enq_valid,
    input enq_t                     i_enq,
    input logic                     i_read_valid,
    input cell_t                    i_read_cell,
    input module_id_t               i_read_module,
    input logic                     i_read_ready,
    input ahead_t                   i_ahead,
    input hv_side_t                 i_side,
    input logic     [N_OUTPUTS-1:0] i_slot_free,
    // Issue FIFOs with a packet, and the one the launch takes next
    input logic     [N_OUTPUTS-1:0] i_issue_valid,
    input logic                     i_load,
    input logic     [(N_OUTPUTS > 1 ? $clog2(N_OUTPUTS) : 1)-1:0] i_select_output
`ifdef FORMAL
    ,
    // Issue and launch state of every output, read by the proof only
    input logic                                   i_deq_valid  [N_OUTPUTS],
    input module_id_t                             i_deq_queue  [N_OUTPUTS],
    input entry_t                                 i_deq_entry  [N_OUTPUTS],
    input logic [$clog2(LANDING_SLOTS/N_OUTPUTS+1)-1:0] i_free [N_OUTPUTS],
    input logic [$clog2(LANDING_SLOTS/N_OUTPUTS)-1:0]   i_ring [N_OUTPUTS],
    input logic [$bits(issue_t)-1:0]              i_fifo_data  [N_OUTPUTS][ISSUE_FIFO_DEPTH],
    input logic [$clog2(ISSUE_FIFO_DEPTH)-1:0]    i_fifo_read  [N_OUTPUTS],
    input logic [$clog2(ISSUE_FIFO_DEPTH)-1:0]    i_fifo_write [N_OUTPUTS],
    input logic [$clog2(ISSUE_FIFO_DEPTH+1)-1:0]  i_fifo_count [N_OUTPUTS],
    input logic                                   i_fifo_full  [N_OUTPUTS],
    input logic                                   i_fifo_empty [N_OUTPUTS],
    input logic                                   i_cand_valid,
    input issue_t                                 i_cand,
    input logic [(N_OUTPUTS > 1 ? $clog2(N_OUTPUTS) : 1)-1:0] i_cand_output,
    input logic                                   i_k_valid,
    input logic                                   i_k_maint,
    input logic                                   i_k_bypass,
    input issue_t                                 i_k,
    input logic [(N_OUTPUTS > 1 ? $clog2(N_OUTPUTS) : 1)-1:0] i_k_output,
    input logic                                   i_s1_valid,
    input issue_t                                 i_s1,
    input logic [(N_OUTPUTS > 1 ? $clog2(N_OUTPUTS) : 1)-1:0] i_s1_output,
    input logic                                   i_s1_bypass,
    input logic [(N_OUTPUTS > 1 ? $clog2(N_OUTPUTS) : 1)-1:0] i_launch_pointer
`endif
);

  localparam int OUTPUT_SLOTS = LANDING_SLOTS / N_OUTPUTS;
  localparam int RING_W = $clog2(OUTPUT_SLOTS);
  localparam int HELD_W = $clog2(OUTPUT_SLOTS + 1);
  localparam int LAUNCH_DELAY = 3;
  localparam module_id_t OPERATOR_ID = MODULE_W'(OPERATOR_MODULE);

  typedef logic [RING_W-1:0] ring_t;
  typedef logic [HELD_W-1:0] held_t;

  // Packet at a taken read, followed to its sideband
  typedef struct packed {
    logic          valid;
    logic          bypass;
    module_id_t    module_id;
    logic          bank;
    port_t         out_port;
    landing_slot_t slot;
  } launch_t;

  // Descriptor of each first header cell, from its enqueue to its launch
  logic       [N_CELLS-1:0] live_r;
  module_id_t               module_r   [N_CELLS];
  logic                     bank_r     [N_CELLS];
  port_t                    port_r     [N_CELLS];

  // Slots of each output, launched and not yet freed, and the ring position of the next launch
  held_t                    held_r     [N_OUTPUTS];
  ring_t                    launch_ring_r [N_OUTPUTS];

  logic                     launch;
  launch_t                  launched;
  launch_t                  delay_r    [1:LAUNCH_DELAY];
  logic                     launch_rule;
  logic                     launch_ahead_rule;
  logic                     ahead_rule;
  logic                     side_rule;
  logic                     slot_rule;
  logic                     enq_rule;
  logic       [N_OUTPUTS-1:0] free_rule;
  logic                     select_rule;
  int                       turn_r;
  int                       turn;

  function automatic landing_slot_t slot_of(input int out, input ring_t ring);
    return LANDING_SLOT_W'(out * OUTPUT_SLOTS) + LANDING_SLOT_W'(ring);
  endfunction

  assign launch = i_read_valid && i_read_ready;

  // Capture the packet at its launch
  always_comb begin
    launched = '0;
    launched.valid = launch;
    launched.module_id = module_r[i_read_cell];
    launched.bank = bank_r[i_read_cell];
    launched.out_port = port_r[i_read_cell];
    for (int out = 0; out < N_OUTPUTS; out++) begin
      if (32'(port_r[i_read_cell]) == out) begin
        launched.slot = slot_of(out, launch_ring_r[out]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (launch) begin
        live_r[i_read_cell] <= 1'b0;
      end
      if (i_enq_valid) begin
        live_r[i_enq.header_cell[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enq_valid) begin
      module_r[i_enq.header_cell[0]] <= i_enq.module_id;
      bank_r[i_enq.header_cell[0]]   <= i_enq.bank;
      port_r[i_enq.header_cell[0]]   <= i_enq.port;
    end
  end

  // The bypass bit joins the packet from its ahead record, one cycle after the read
  always_ff @(posedge i_clk) begin
    delay_r[1] <= i_rst_n ? launched : '0;
    delay_r[2] <= '0;
    if (i_rst_n) begin
      delay_r[2]        <= delay_r[1];
      delay_r[2].bypass <= i_ahead.bypass;
    end
    for (int cycle = 3; cycle <= LAUNCH_DELAY; cycle++) begin
      delay_r[cycle] <= i_rst_n ? delay_r[cycle-1] : '0;
    end
  end

  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_output
    logic launch_here;

    assign launch_here = launch && 32'(port_r[i_read_cell]) == out;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r[out]        <= '0;
        launch_ring_r[out] <= '0;
      end else begin
        held_r[out] <= held_r[out] + held_t'(launch_here) - held_t'(i_slot_free[out]);
        if (launch_here) begin
          launch_ring_r[out] <= launch_ring_r[out] + 1'b1;
        end
      end
    end

    // The landing frees only a slot that a launch holds
    assign free_rule[out] = !i_slot_free[out] || held_r[out] != '0;
  end

  // A descriptor comes in for a first cell that no packet holds, on an output that exists
  assign enq_rule = !i_enq_valid || (!live_r[i_enq.header_cell[0]] &&
      i_enq.module_id < QUEUE_LIMIT && 32'(i_enq.port) < N_OUTPUTS);

  // A launch reads the header cell 0 of a queued packet, charged to its own
  // module, and sends that module and the bank of its descriptor ahead in
  // the next cycle
  assign launch_rule = !launch || (live_r[i_read_cell] && i_read_module == module_r[i_read_cell]);
  assign launch_ahead_rule = !delay_r[1].valid || (i_ahead.valid &&
      i_ahead.module_id == delay_r[1].module_id && i_ahead.bank == delay_r[1].bank);

  // Anything else ahead is a maintenance slot of the operator module on bank 0
  assign ahead_rule = !i_ahead.valid || delay_r[1].valid || (i_ahead.module_id == OPERATOR_ID &&
      !i_ahead.bank && !i_ahead.bypass);

  // The sideband follows two cycles after the ahead record with the same
  // module, bank and output, dropped or passed through exactly when it went
  // ahead as bypassed
  assign side_rule = i_side.valid == delay_r[LAUNCH_DELAY].valid && (!i_side.valid ||
      (i_side.module_id == delay_r[LAUNCH_DELAY].module_id &&
       i_side.bank == delay_r[LAUNCH_DELAY].bank &&
       i_side.egress_desc.out_port == delay_r[LAUNCH_DELAY].out_port &&
       (i_side.bypass || i_side.drop) == delay_r[LAUNCH_DELAY].bypass &&
       !(i_side.bypass && i_side.drop)));

  // Each launch of an output takes the next slot of its ring, while fewer
  // than all slots of the output are held
  always_comb begin
    slot_rule = 1'b1;
    for (int out = 0; out < N_OUTPUTS; out++) begin
      if (launch && 32'(port_r[i_read_cell]) == out && 32'(held_r[out]) >= OUTPUT_SLOTS) begin
        slot_rule = 1'b0;
      end
    end
    if (i_side.valid && i_side.egress_desc.slot != delay_r[LAUNCH_DELAY].slot) begin
      slot_rule = 1'b0;
    end
  end

  // The launch takes the issue FIFOs round robin, from the output after the last one taken
  always_comb begin
    turn = turn_r;
    for (int step = N_OUTPUTS - 1; step >= 0; step--) begin
      if (i_issue_valid[(turn_r+step)%N_OUTPUTS]) begin
        turn = (turn_r + step) % N_OUTPUTS;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 0;
    end else if (i_load) begin
      turn_r <= (32'(i_select_output) + 1) % N_OUTPUTS;
    end
  end

  assign select_rule = !i_load || (i_issue_valid[i_select_output] && 32'(i_select_output) == turn);

`ifdef FORMAL
  localparam int DEPTH = ISSUE_FIFO_DEPTH;
  localparam int FIFO_PTR_W = $clog2(DEPTH);

  logic               started_r = 1'b0;
  logic [N_CELLS-1:0] queued_r;
  issue_t             fifo_entry [N_OUTPUTS][DEPTH];
  logic               fifo_used  [N_OUTPUTS][DEPTH];
  logic               cand_here  [N_OUTPUTS];
  logic [N_OUTPUTS-1:0] deq_rule;
  logic               count_rule;
  logic               issue_rule;
  logic               cell_rule;
  logic               launched_rule;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Packets enqueued and not yet issued, in place of the queues that the proof cuts out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      for (int out = 0; out < N_OUTPUTS; out++) begin
        if (i_deq_valid[out]) begin
          queued_r[i_deq_entry[out].first_cell] <= 1'b0;
        end
      end
      if (i_enq_valid) begin
        queued_r[i_enq.header_cell[0]] <= 1'b1;
      end
    end
  end

  // The queues of an output issue one of its queued packets with its own
  // entry, the rule of the egress_queues proof
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_deq
    assign deq_rule[out] = !i_deq_valid[out] || (queued_r[i_deq_entry[out].first_cell] &&
        32'(port_r[i_deq_entry[out].first_cell]) == out &&
        i_deq_queue[out] == module_r[i_deq_entry[out].first_cell] &&
        i_deq_entry[out].bank == bank_r[i_deq_entry[out].first_cell]);
  end

  always_comb begin
    for (int out = 0; out < N_OUTPUTS; out++) begin
      cand_here[out] = i_cand_valid && 32'(i_cand_output) == out;
      for (int index = 0; index < DEPTH; index++) begin
        fifo_entry[out][index] = issue_t'(i_fifo_data[out][FIFO_PTR_W'(32'(i_fifo_read[out]) + index)]);
        fifo_used[out][index]  = index < 32'(i_fifo_count[out]);
      end
    end
  end

  // Tie the issued packets of each output to its ring and free count, and
  // the launch pointer to the checker's turn
  always_comb begin
    count_rule = 32'(i_launch_pointer) == turn_r && (!i_cand_valid || 32'(i_cand_output) < N_OUTPUTS);
    for (int out = 0; out < N_OUTPUTS; out++) begin
      int pending;
      pending = 32'(cand_here[out]) + 32'(i_fifo_count[out]);
      if (!(32'(i_fifo_count[out]) <= DEPTH && i_fifo_full[out] == (32'(i_fifo_count[out]) == DEPTH) &&
          i_fifo_empty[out] == (i_fifo_count[out] == '0) &&
          i_fifo_write[out] == FIFO_PTR_W'(32'(i_fifo_read[out]) + 32'(i_fifo_count[out])) &&
          32'(i_free[out]) + 32'(held_r[out]) + pending == OUTPUT_SLOTS &&
          i_ring[out] == RING_W'(32'(launch_ring_r[out]) + pending))) begin
        count_rule = 1'b0;
      end
    end
  end

  // Each issued packet holds the next slot of its output, a live first cell
  // of its own and its descriptor
  always_comb begin
    issue_rule = !i_cand_valid || (i_cand.slot == slot_of(32'(i_cand_output),
        launch_ring_r[i_cand_output]) &&
        live_r[i_cand.entry.first_cell] && !queued_r[i_cand.entry.first_cell] &&
        i_cand.module_id == module_r[i_cand.entry.first_cell] &&
        i_cand.entry.bank == bank_r[i_cand.entry.first_cell] &&
        port_r[i_cand.entry.first_cell] == port_t'(i_cand_output));
    for (int out = 0; out < N_OUTPUTS; out++) begin
      for (int index = 0; index < DEPTH; index++) begin
        if (fifo_used[out][index] && !(fifo_entry[out][index].slot ==
            slot_of(out, RING_W'(32'(launch_ring_r[out]) + 32'(cand_here[out]) + index)) &&
            live_r[fifo_entry[out][index].entry.first_cell] &&
            !queued_r[fifo_entry[out][index].entry.first_cell] &&
            fifo_entry[out][index].module_id == module_r[fifo_entry[out][index].entry.first_cell] &&
            fifo_entry[out][index].entry.bank == bank_r[fifo_entry[out][index].entry.first_cell] &&
            32'(port_r[fifo_entry[out][index].entry.first_cell]) == out)) begin
          issue_rule = 1'b0;
        end
      end
    end
  end

  // A live cell is queued or issued once, never both, and names an output that exists
  always_comb begin
    cell_rule = 1'b1;
    for (int row = 0; row < N_CELLS; row++) begin
      int issued;
      issued = 32'(i_cand_valid && 32'(i_cand.entry.first_cell) == row);
      for (int out = 0; out < N_OUTPUTS; out++) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (fifo_used[out][index] && 32'(fifo_entry[out][index].entry.first_cell) == row) begin
            issued = issued + 1;
          end
        end
      end
      if (issued > 1 || live_r[row] != (queued_r[row] || issued != 0) ||
          (queued_r[row] && issued != 0) || (live_r[row] && 32'(port_r[row]) >= N_OUTPUTS)) begin
        cell_rule = 1'b0;
      end
    end
  end

  // The packets launched one, two and three cycles ago, and the ahead
  // record of the one before
  assign launched_rule = i_k_valid == delay_r[1].valid && (!i_k_valid ||
      (port_t'(i_k_output) == delay_r[1].out_port && i_k.module_id == delay_r[1].module_id &&
       i_k.entry.bank == delay_r[1].bank && i_k.slot == delay_r[1].slot &&
       32'(delay_r[1].out_port) < N_OUTPUTS)) &&
      i_s1_valid == delay_r[2].valid && (!i_s1_valid ||
      (port_t'(i_s1_output) == delay_r[2].out_port && i_s1.module_id == delay_r[2].module_id &&
       i_s1.entry.bank == delay_r[2].bank && i_s1.slot == delay_r[2].slot &&
       i_s1_bypass == delay_r[2].bypass && 32'(delay_r[2].out_port) < N_OUTPUTS)) &&
      (!delay_r[3].valid || 32'(delay_r[3].out_port) < N_OUTPUTS) &&
      !(i_k_valid && i_k_maint) && i_ahead.valid == (i_k_valid || i_k_maint) &&
      (!i_k_valid || (i_ahead.module_id == i_k.module_id && i_ahead.bank == i_k.entry.bank &&
       i_ahead.bypass == i_k_bypass)) &&
      (!i_k_maint || (i_ahead.module_id == OPERATOR_ID && !i_ahead.bank && !i_ahead.bypass));

  // Start from reset, then take descriptors, frees and issues as the neighbours guarantee them
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (enq_rule);
      assume (&free_rule);
      assume (&deq_rule);
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assert (launch_rule);
      assert (launch_ahead_rule);
      assert (ahead_rule);
      assert (side_rule);
      assert (slot_rule);
      assert (select_rule);
`ifndef MNS_FORMAL_PROPERTIES_ONLY
      assert (count_rule);
      assert (issue_rule);
      assert (cell_rule);
      assert (launched_rule);
`endif
    end
  end
`else
  a_enq_cell_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_rule);
  for (genvar out = 0; out < N_OUTPUTS; out++) begin : g_free_check
    a_free_of_held_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_rule[out]);
  end
  a_launch_own_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_rule);
  a_launch_own_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_ahead_rule);
  a_ahead_launch_or_maint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_rule);
  a_side_follows_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_rule);
  a_slot_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_rule);
  a_launch_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_rule);
`endif

endmodule
