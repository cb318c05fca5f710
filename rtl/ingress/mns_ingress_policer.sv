// Packet and byte policers

module mns_ingress_policer
  import mns_pkg::*;
  import mns_ingress_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_write,
    input  module_id_t   i_write_module,
    input  policer_row_t i_write_row,
    // Length of the packet checked in the next cycle
    input  len_t         i_next_length,
    // Check, i_apply when every earlier check passed
    input  module_id_t   i_check_module,
    input  len_t         i_check_length,
    input  logic         i_apply,
    output logic         o_pps_pass,
    output logic         o_bps_pass
);

  localparam logic [NEED_W-1:0] ONE_PACKET = NEED_W'(1);
  localparam logic [NEED_W-1:0] TWO_PACKETS = NEED_W'(2);

  logic [NEED_W-1:0] chain_bytes_r;
  logic              consume;

  // Sum with the length checked in this cycle, used when both pass
  always_ff @(posedge i_clk) begin
    chain_bytes_r <= NEED_W'(i_next_length) + NEED_W'(i_check_length);
  end

  assign consume = i_apply && o_pps_pass && o_bps_pass;

  mns_ingress_bucket u_packets (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_write           (i_write),
      .i_write_module    (i_write_module),
      .i_write_cfg       (i_write_row.packets),
      .i_check_module    (i_check_module),
      .i_check_cost      (ONE_PACKET),
      .i_check_cost_chain(TWO_PACKETS),
      .o_pass            (o_pps_pass),
      .i_consume         (consume)
  );

  mns_ingress_bucket u_bytes (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_write           (i_write),
      .i_write_module    (i_write_module),
      .i_write_cfg       (i_write_row.bytes),
      .i_check_module    (i_check_module),
      .i_check_cost      (NEED_W'(i_check_length)),
      .i_check_cost_chain(chain_bytes_r),
      .o_pass            (o_bps_pass),
      .i_consume         (consume)
  );

endmodule
