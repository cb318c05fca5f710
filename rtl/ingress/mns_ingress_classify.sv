// First-word classification

module mns_ingress_classify
  import mns_pkg::*;
  import mns_ingress_pkg::*;
#(
    parameter int N_PORTS = 1,
    localparam int PORT_INDEX_W = N_PORTS > 1 ? $clog2(N_PORTS) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Init done, and the head of the word of cycle 0 a cycle early
    input  logic                        i_enable,
    input  rx_head_t                    i_next_head,
    // First word, cycle 0
    input  logic                        i_first,
    input  logic     [      WORD_W-1:0] i_data,
    input  logic     [WORD_COUNT_W-1:0] i_bytes,
    input  logic     [PORT_INDEX_W-1:0] i_port,
    // VLAN map read, data in cycle 1
    output logic                        o_vlan_rd_en,
    output logic     [       VID_W-1:0] o_vlan_vid,
    input  map_row_t                    i_vlan_row,
    input  logic                        i_vlan_double,
    // Tables
    input  vni_row_t [ VNI_ENTRIES-1:0] i_vni_map,
    input  map_row_t [     N_PORTS-1:0] i_port_default,
    input  logic                        i_reserved_on,
    input  logic     [            15:0] i_reserved_port,
    // Result, cycle 1
    output class_t                      o_class
);

  localparam module_id_t OPERATOR_ID = module_id_t'(OPERATOR_MODULE);

  logic       [            15:0]      ethertype_outer;
  logic       [            15:0]      ethertype_inner;
  logic       [            15:0]      ethertype_last;
  logic                               tag_outer;
  logic                               tag_inner;
  logic       [            15:0]      l3_type;
  logic       [             7:0]      l3_version_ihl;
  logic       [             7:0]      l3_byte6;
  logic       [             7:0]      l3_byte7;
  logic       [             7:0]      l3_byte9;
  logic       [             3:0]      ihl;
  logic                               ipv4_udp;
  logic                               ipv6_udp;
  logic       [  L4_INDEX_W-1:0]      l4_index;
  logic       [    N_L4_POS-1:0]      l4_select;
  logic       [            15:0]      dst_port;
  logic       [       VNI_W-1:0]      vni;
  logic                               udp_fits;
  logic                               tunnel_fits;

  logic                               head_start_r;
  logic       [WORD_COUNT_W-1:0]      head_bytes_r;
  logic       [RX_TAG_BYTES-1:0][7:0] head_tag_r;
  logic       [RX_TAG_BYTES-1:0][7:0] head_tag;

  logic                               first_r;
  logic                               tagged_r;
  logic                               udp_r;
  logic                               tunnel_fits_r;
  logic       [            15:0]      dst_port_r;
  logic       [       VNI_W-1:0]      vni_r;
  logic       [PORT_INDEX_W-1:0]      port_r;

  logic                               tunnel;
  logic       [ VNI_ENTRIES-1:0]      vni_hit;
  logic       [ VNI_ENTRIES-1:0]      vni_first_hit;
  module_id_t                         vni_module;
  map_row_t                           port_default;

  // Byte i of the first word
  function automatic logic [7:0] header_byte(input logic [WORD_W-1:0] data, input int position);
    return data[8*position+:8];
  endfunction

  function automatic logic [15:0] header_half(input logic [WORD_W-1:0] data, input int position);
    return {header_byte(data, position), header_byte(data, position + 1)};
  endfunction

  function automatic logic is_tpid(input logic [15:0] ethertype);
    return ethertype == TPID_CTAG || ethertype == TPID_STAG;
  endfunction

  // Count VLAN tags
  assign ethertype_outer = header_half(i_data, 12);
  assign ethertype_inner = header_half(i_data, 12 + VLAN_TAG_BYTES);
  assign ethertype_last = header_half(i_data, 12 + 2 * VLAN_TAG_BYTES);
  assign tag_outer = is_tpid(ethertype_outer);
  assign tag_inner = tag_outer && is_tpid(ethertype_inner);

  // Register the head of the next word. The VLAN map is a macro, and no
  // input may reach its pins without a flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_start_r <= 1'b0;
    end else begin
      head_start_r <= i_next_head.valid && i_next_head.start;
    end
  end

  always_ff @(posedge i_clk) begin
    head_bytes_r <= i_next_head.bytes;
    head_tag_r   <= i_next_head.tag;
  end

  // Zero the tag bytes past the word's count, as for the word itself
  for (genvar index = 0; index < RX_TAG_BYTES; index++) begin : g_head_keep
    assign head_tag[index] =
        WORD_COUNT_W'(RX_TAG_POS + index) < head_bytes_r ? head_tag_r[index] : 8'h00;
  end

  // Read the VLAN map with the outer VID
  assign o_vlan_rd_en = i_enable && head_start_r && is_tpid({head_tag[0], head_tag[1]});
  assign o_vlan_vid   = {head_tag[2][3:0], head_tag[3]};

  // Select the network header fields
  always_comb begin
    if (tag_inner) begin
      l3_type        = ethertype_last;
      l3_version_ihl = header_byte(i_data, ETH_HEADER_BYTES + 2 * VLAN_TAG_BYTES);
      l3_byte6       = header_byte(i_data, ETH_HEADER_BYTES + 2 * VLAN_TAG_BYTES + 6);
      l3_byte7       = header_byte(i_data, ETH_HEADER_BYTES + 2 * VLAN_TAG_BYTES + 7);
      l3_byte9       = header_byte(i_data, ETH_HEADER_BYTES + 2 * VLAN_TAG_BYTES + 9);
    end else if (tag_outer) begin
      l3_type        = ethertype_inner;
      l3_version_ihl = header_byte(i_data, ETH_HEADER_BYTES + VLAN_TAG_BYTES);
      l3_byte6       = header_byte(i_data, ETH_HEADER_BYTES + VLAN_TAG_BYTES + 6);
      l3_byte7       = header_byte(i_data, ETH_HEADER_BYTES + VLAN_TAG_BYTES + 7);
      l3_byte9       = header_byte(i_data, ETH_HEADER_BYTES + VLAN_TAG_BYTES + 9);
    end else begin
      l3_type        = ethertype_outer;
      l3_version_ihl = header_byte(i_data, ETH_HEADER_BYTES);
      l3_byte6       = header_byte(i_data, ETH_HEADER_BYTES + 6);
      l3_byte7       = header_byte(i_data, ETH_HEADER_BYTES + 7);
      l3_byte9       = header_byte(i_data, ETH_HEADER_BYTES + 9);
    end
  end

  // Find UDP, IPv4 only in the first fragment
  assign ihl = l3_version_ihl[3:0];
  assign ipv4_udp = l3_type == ETHERTYPE_IPV4 && l3_version_ihl[7:4] == 4'd4 &&
      ihl >= 4'(IPV4_MIN_IHL) && l3_byte9 == PROTO_UDP && {l3_byte6[4:0], l3_byte7} == '0;
  assign ipv6_udp = l3_type == ETHERTYPE_IPV6 && l3_version_ihl[7:4] == 4'd6 &&
      l3_byte6 == PROTO_UDP;

  // Locate the UDP header, 4-byte steps from the shortest IPv4 position
  always_comb begin
    if (l3_type == ETHERTYPE_IPV6) begin
      l4_index = L4_INDEX_W'(IPV6_HEADER_WORDS - IPV4_MIN_IHL);
    end else begin
      l4_index = ihl - L4_INDEX_W'(IPV4_MIN_IHL);
    end
    l4_index = l4_index + L4_INDEX_W'(tag_outer) + L4_INDEX_W'(tag_inner);
  end

  for (genvar position = 0; position < N_L4_POS; position++) begin : g_l4_select
    assign l4_select[position] = l4_index == L4_INDEX_W'(position);
  end

  // Pick the destination port and VNI at the UDP position
  always_comb begin
    dst_port    = '0;
    vni         = '0;
    udp_fits    = 1'b0;
    tunnel_fits = 1'b0;
    for (int position = 0; position < N_L4_POS; position++) begin
      if (l4_select[position]) begin
        dst_port = dst_port | header_half(i_data, L4_FIRST_POS + 4 * position + 2);
        vni = vni | {
            header_byte(i_data, L4_FIRST_POS + 4 * position + UDP_HEADER_BYTES + TUNNEL_VNI_OFFSET),
                header_byte(i_data, L4_FIRST_POS + 4 * position + UDP_HEADER_BYTES +
                            TUNNEL_VNI_OFFSET + 1), header_byte(
                i_data, L4_FIRST_POS + 4 * position + UDP_HEADER_BYTES + TUNNEL_VNI_OFFSET + 2)};
        udp_fits = udp_fits ||
            i_bytes >= WORD_COUNT_W'(L4_FIRST_POS + 4 * position + UDP_HEADER_BYTES);
        tunnel_fits = tunnel_fits || i_bytes >= WORD_COUNT_W'(
            L4_FIRST_POS + 4 * position + UDP_HEADER_BYTES + TUNNEL_HEADER_BYTES);
      end
    end
  end

  // Cycle 1 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else begin
      first_r <= i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    tagged_r      <= tag_outer;
    udp_r         <= (ipv4_udp || ipv6_udp) && udp_fits;
    tunnel_fits_r <= tunnel_fits;
    dst_port_r    <= dst_port;
    vni_r         <= vni;
    port_r        <= i_port;
  end

  // Match the VNI map, lowest entry first
  assign tunnel = udp_r && tunnel_fits_r &&
      (dst_port_r == UDP_PORT_VXLAN || dst_port_r == UDP_PORT_GENEVE);

  for (genvar entry = 0; entry < VNI_ENTRIES; entry++) begin : g_vni
    assign vni_hit[entry] = tunnel && i_vni_map[entry].valid && i_vni_map[entry].vni == vni_r;
  end

  always_comb begin
    vni_first_hit = '0;
    vni_module    = '0;
    for (int entry = VNI_ENTRIES - 1; entry >= 0; entry--) begin
      if (vni_hit[entry]) begin
        vni_first_hit = '0;
        vni_first_hit[entry] = 1'b1;
      end
    end
    for (int entry = 0; entry < VNI_ENTRIES; entry++) begin
      vni_module = vni_module | (vni_first_hit[entry] ? i_vni_map[entry].module_id : '0);
    end
  end

  // Choose VNI, VLAN, port default, in that order
  assign port_default = i_port_default[port_r];

  always_comb begin
    o_class              = '0;
    o_class.module_id    = OPERATOR_ID;
    o_class.reason       = DROP_UNCLASSIFIED;
    o_class.reserved_hit = udp_r && i_reserved_on && dst_port_r == i_reserved_port;
    if (|vni_hit) begin
      o_class.module_id = vni_module;
      o_class.reason    = DROP_NONE;
    end else if (tagged_r && i_vlan_double) begin
      o_class.reason = DROP_ECC;
    end else if (tagged_r && i_vlan_row.valid) begin
      o_class.module_id = i_vlan_row.module_id;
      o_class.reason    = DROP_NONE;
    end else if (port_default.valid) begin
      o_class.module_id = port_default.module_id;
      o_class.reason    = DROP_NONE;
    end
  end

`ifndef SYNTHESIS
  a_vlan_read_on_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vlan_rd_en |-> i_first);
  a_vlan_read_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vlan_rd_en == (i_first && tag_outer) &&
      (!o_vlan_rd_en || o_vlan_vid == {i_data[8*ETH_HEADER_BYTES+:4], header_byte(
      i_data, ETH_HEADER_BYTES + 1
  )}));
  a_module_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_r |-> o_class.module_id <= OPERATOR_ID);
`endif

endmodule
