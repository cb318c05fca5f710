// Deficit weighted round robin for one output

module mns_egress_dwrr
  import mns_pkg::*;
  import mns_egress_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_quantum_wr,
    input  module_id_t                 i_quantum_queue,
    input  quantum_t                   i_quantum,
    input  logic        [N_QUEUES-1:0] i_head_valid,
    input  entry_t      [N_QUEUES-1:0] i_head_entry,
    input  logic        [N_QUEUES-1:0] i_credit_ok,
    input  logic                       i_issue_ready,
    input  logic                       i_land_valid,
    input  module_id_t                 i_land_queue,
    input  correction_t                i_land_correction,
    output logic                       o_deq_valid,
    output module_id_t                 o_deq_queue
);

  localparam int SUM_W = DEFICIT_W + 1;

  typedef logic signed [SUM_W-1:0] sum_t;

  quantum_t                  quantum_r       [N_QUEUES];
  deficit_t                  deficit_r       [N_QUEUES];
  deficit_t                  deficit_nxt     [N_QUEUES];
  module_id_t                current_r;
  module_id_t                current_nxt;

  // Per queue compares
  logic       [N_QUEUES-1:0] eligible;
  logic       [N_QUEUES-1:0] current_hot;
  logic       [N_QUEUES-1:0] later;
  logic       [N_QUEUES-1:0] positive;
  logic       [N_QUEUES-1:0] stay_ok;
  logic       [N_QUEUES-1:0] arrive_ok;
  sum_t                      stay_left       [N_QUEUES];
  sum_t                      arrive_sum      [N_QUEUES];
  sum_t                      arrive_left     [N_QUEUES];
  deficit_t                  arrive_value    [N_QUEUES];

  // Next queue
  logic       [N_QUEUES-1:0] later_eligible;
  logic       [N_QUEUES-1:0] seen_later;
  logic       [N_QUEUES-1:0] seen_any;
  logic       [N_QUEUES-1:0] first_later;
  logic       [N_QUEUES-1:0] first_any;
  logic                      any_later;
  logic                      any_eligible;
  logic       [N_QUEUES-1:0] next_hot;
  module_id_t                next_queue;

  // Decision
  logic                      stay;
  logic                      advance;
  logic                      move;
  logic                      arrive_issue;
  logic       [N_QUEUES-1:0] take_stay;
  logic       [N_QUEUES-1:0] take_zero;
  logic       [N_QUEUES-1:0] take_next;

  // Landing correction
  logic       [N_QUEUES-1:0] land_hit;
  deficit_t                  land_correction;

  // Compare every queue's deficit and quantum with its head packet
  always_comb begin
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      eligible[queue] = i_head_valid[queue] && i_credit_ok[queue];
      current_hot[queue] = current_r == MODULE_W'(queue);
      later[queue] = MODULE_W'(queue) > current_r;
      positive[queue] = deficit_r[queue] > 0;
      stay_left[queue] = SUM_W'(deficit_r[queue]) - sum_t'({1'b0, i_head_entry[queue].length});
      stay_ok[queue] = !stay_left[queue][SUM_W-1];
      arrive_sum[queue] = SUM_W'(deficit_r[queue]) + sum_t'({1'b0, quantum_r[queue]});
      arrive_left[queue] = arrive_sum[queue] - sum_t'({1'b0, i_head_entry[queue].length});
      arrive_ok[queue] = !arrive_left[queue][SUM_W-1];
      arrive_value[queue] = DEFICIT_W'(arrive_ok[queue] ? arrive_left[queue] : arrive_sum[queue]);
    end
  end

  // Bit q is set if any of bits 0 to q is set
  function automatic logic [N_QUEUES-1:0] prefix_or(logic [N_QUEUES-1:0] bits);
    logic [N_QUEUES-1:0] seen;
    seen = bits;
    for (int step = 1; step < N_QUEUES; step = step * 2) begin
      seen = seen | (seen << step);
    end
    return seen;
  endfunction

  // Find the next eligible queue after the current one, the current one last
  assign later_eligible = eligible & later;
  assign seen_later = prefix_or(later_eligible);
  assign seen_any = prefix_or(eligible);
  assign first_later = later_eligible & ~(seen_later << 1);
  assign first_any = eligible & ~(seen_any << 1);
  assign any_later = seen_later[N_QUEUES-1];
  assign any_eligible = seen_any[N_QUEUES-1];
  assign next_hot = any_later ? first_later : first_any;

  always_comb begin
    next_queue = '0;
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      next_queue = next_queue | (next_hot[queue] ? MODULE_W'(queue) : '0);
    end
  end

  // Serve the current queue, or move on and add the quantum. A current queue
  // that is not eligible keeps a debt, so a module that pushed bytes cannot
  // shed it by running empty.
  assign stay = |(current_hot & eligible & stay_ok);
  assign advance = i_issue_ready && !stay;
  assign move = advance && any_eligible;
  assign arrive_issue = |(next_hot & arrive_ok);

  assign o_deq_valid = i_issue_ready && (stay || arrive_issue);
  assign o_deq_queue = move ? next_queue : current_r;
  assign current_nxt = move ? next_queue : current_r;

  // Select each queue's update with its own bits, so that no decision signal
  // fans out to every deficit bit
  assign take_stay = i_issue_ready ? current_hot & eligible & stay_ok : '0;
  assign take_zero = i_issue_ready ? current_hot & ~eligible & positive : '0;
  assign take_next = advance ? next_hot : '0;

  // Subtract the landing correction from every candidate before the
  // decision, because the decision leaves no time for an add after it.
  // Each candidate takes its correction through its own mux, so that
  // synthesis cannot share one subtractor behind the decision.
  always_comb begin
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      land_hit[queue] = i_land_valid && i_land_queue == MODULE_W'(queue);
    end
  end

  assign land_correction = DEFICIT_W'(i_land_correction);

  for (genvar queue = 0; queue < N_QUEUES; queue++) begin : g_queue
    deficit_t keep_value;
    deficit_t stay_value;
    deficit_t zero_value;
    deficit_t next_value;

    assign keep_value = land_hit[queue] ? deficit_r[queue] - land_correction : deficit_r[queue];
    assign stay_value = land_hit[queue] ? DEFICIT_W'(stay_left[queue]) - land_correction :
        DEFICIT_W'(stay_left[queue]);
    assign zero_value = land_hit[queue] ? '0 - land_correction : '0;
    assign next_value = land_hit[queue] ? arrive_value[queue] - land_correction :
        arrive_value[queue];

    always_comb begin
      if (take_stay[queue]) begin
        deficit_nxt[queue] = stay_value;
      end else if (take_zero[queue]) begin
        deficit_nxt[queue] = zero_value;
      end else if (take_next[queue]) begin
        deficit_nxt[queue] = next_value;
      end else begin
        deficit_nxt[queue] = keep_value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r <= '0;
      for (int queue = 0; queue < N_QUEUES; queue++) begin
        deficit_r[queue] <= '0;
      end
    end else begin
      current_r <= current_nxt;
      deficit_r <= deficit_nxt;
    end
  end

  // Quanta from the configuration bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < N_QUEUES; queue++) begin
        quantum_r[queue] <= QUANTUM_RESET;
      end
    end else if (i_quantum_wr) begin
      quantum_r[module_index_t'(i_quantum_queue)] <= i_quantum;
    end
  end

`ifndef SYNTHESIS
  a_current_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) current_r < QUEUE_LIMIT);
  a_next_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(next_hot));
  a_deq_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_deq_valid |-> eligible[module_index_t'(o_deq_queue)]);
  a_deq_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_deq_valid |-> i_issue_ready);
  a_quantum_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quantum_wr |-> i_quantum_queue < QUEUE_LIMIT);
  a_land_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land_valid |-> i_land_queue < QUEUE_LIMIT);
  a_deficit_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      move |-> arrive_sum[module_index_t'(next_queue)][SUM_W-1] == arrive_sum[module_index_t'(next_queue)][SUM_W-2]);
`endif

endmodule
