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

  quantum_t                  quantum_r   [N_QUEUES];
  deficit_t                  deficit_r   [N_QUEUES];
  deficit_t                  deficit_nxt [N_QUEUES];
  deficit_t                  decided     [N_QUEUES];
  module_id_t                current_r;
  module_id_t                current_nxt;

  logic       [N_QUEUES-1:0] eligible;
  logic       [N_QUEUES-1:0] later;
  logic       [N_QUEUES-1:0] stay_ok;
  logic       [N_QUEUES-1:0] arrive_ok;
  sum_t                      stay_left   [N_QUEUES];
  sum_t                      arrive_sum  [N_QUEUES];
  sum_t                      arrive_left [N_QUEUES];
  logic                      any_later;
  module_id_t                first_later;
  module_id_t                first_any;
  module_id_t                next_queue;
  logic                      stay;

  // Compare every queue's deficit with its head packet
  always_comb begin
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      eligible[queue] = i_head_valid[queue] && i_credit_ok[queue];
      later[queue] = MODULE_W'(queue) > current_r;
      stay_left[queue] = SUM_W'(deficit_r[queue]) - sum_t'({1'b0, i_head_entry[queue].length});
      arrive_sum[queue] = SUM_W'(deficit_r[queue]) + sum_t'({1'b0, quantum_r[queue]});
      arrive_left[queue] = arrive_sum[queue] - sum_t'({1'b0, i_head_entry[queue].length});
      stay_ok[queue] = !stay_left[queue][SUM_W-1];
      arrive_ok[queue] = !arrive_left[queue][SUM_W-1];
    end
  end

  // Find the next eligible queue after the current one, the current one last
  always_comb begin
    any_later   = 1'b0;
    first_later = '0;
    first_any   = '0;
    for (int queue = N_QUEUES - 1; queue >= 0; queue--) begin
      if (eligible[queue] && later[queue]) begin
        any_later   = 1'b1;
        first_later = MODULE_W'(queue);
      end
      if (eligible[queue]) begin
        first_any = MODULE_W'(queue);
      end
    end
    next_queue = any_later ? first_later : first_any;
  end

  // Serve the current queue, or move on and add the quantum. A current queue
  // that is not eligible keeps a debt, so a module that pushed bytes cannot
  // shed it by running empty.
  assign stay = eligible[module_index_t'(current_r)] && stay_ok[module_index_t'(current_r)];

  always_comb begin
    decided     = deficit_r;
    current_nxt = current_r;
    o_deq_valid = 1'b0;
    o_deq_queue = current_r;
    if (i_issue_ready) begin
      if (stay) begin
        o_deq_valid = 1'b1;
        decided[module_index_t'(current_r)] = DEFICIT_W'(stay_left[module_index_t'(current_r)]);
      end else begin
        if (!eligible[module_index_t'(current_r)] && deficit_r[module_index_t'(current_r)] > 0) begin
          decided[module_index_t'(current_r)] = '0;
        end
        if (|eligible) begin
          current_nxt = next_queue;
          o_deq_queue = next_queue;
          if (arrive_ok[module_index_t'(next_queue)]) begin
            o_deq_valid = 1'b1;
            decided[module_index_t'(next_queue)] = DEFICIT_W'(arrive_left[module_index_t'(next_queue)]);
          end else begin
            decided[module_index_t'(next_queue)] = DEFICIT_W'(arrive_sum[module_index_t'(next_queue)]);
          end
        end
      end
    end
  end

  // Take the landing correction after the decision
  always_comb begin
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      deficit_nxt[queue] = decided[queue];
      if (i_land_valid && i_land_queue == MODULE_W'(queue)) begin
        deficit_nxt[queue] = decided[queue] - DEFICIT_W'(i_land_correction);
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
      i_issue_ready && !stay && |eligible |->
      arrive_sum[module_index_t'(next_queue)][SUM_W-1] == arrive_sum[module_index_t'(next_queue)][SUM_W-2]);
`endif

endmodule
