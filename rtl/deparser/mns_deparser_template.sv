// Push template builder

module mns_deparser_template
  import mns_pkg::*;
  import mns_deparser_pkg::*;
(
    input  logic                                i_clk,
    // Cycle 0, the vector's arrival, the push length is used by the editor
    /* verilator lint_off UNUSEDSIGNAL */
    input  program_t                            i_program,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [CONTAINER_BYTES-1:0][7:0] i_container_bytes,
    input  logic     [   N_CONTAINERS-1:0]      i_container_valid,
    // Cycle 2, the frame length after pop and push
    input  len_t                                i_frame_len,
    // Cycle 5
    output logic     [ TEMPLATE_BYTES-1:0][7:0] o_template
);

  localparam int PLACE_W = TEMPLATE_OFFSET_W + 1;
  localparam int TEMPLATE_W = TEMPLATE_BYTES * 8;
  localparam int IPV4_WORDS = IPV4_MIN_LEN / 2;
  localparam int SUM_W = 20;

  typedef logic [MAX_CONTAINER_BYTES-1:0][7:0] field_bytes_t;
  typedef logic [MAX_CONTAINER_BYTES-1:0] field_mask_t;

  // Cycle 1 registers
  field_bytes_t [         N_FIELDS-1:0]                        field_value_r;
  field_mask_t  [         N_FIELDS-1:0]                        field_mask_r;
  logic         [         N_FIELDS-1:0][TEMPLATE_OFFSET_W-1:0] field_offset_r;
  logic         [   TEMPLATE_BYTES-1:0][                  7:0] base_c1_r;
  logic                                                        ipv4_enable_c1_r;
  logic         [TEMPLATE_OFFSET_W-1:0]                        ipv4_offset_c1_r;
  logic                                                        udp_enable_c1_r;
  logic         [TEMPLATE_OFFSET_W-1:0]                        udp_offset_c1_r;

  // Cycle 2 registers
  logic         [   TEMPLATE_BYTES-1:0][                  7:0] overlay_c2_r;
  logic                                                        ipv4_enable_c2_r;
  logic         [TEMPLATE_OFFSET_W-1:0]                        ipv4_offset_c2_r;
  logic                                                        udp_enable_c2_r;
  logic         [TEMPLATE_OFFSET_W-1:0]                        udp_offset_c2_r;

  // Cycle 3 and 4 registers
  logic         [   TEMPLATE_BYTES-1:0][                  7:0] lengths_c3_r;
  logic                                                        ipv4_enable_c3_r;
  logic         [TEMPLATE_OFFSET_W-1:0]                        ipv4_offset_c3_r;
  logic         [   TEMPLATE_BYTES-1:0][                  7:0] lengths_c4_r;
  logic                                                        ipv4_enable_c4_r;
  logic         [TEMPLATE_OFFSET_W-1:0]                        ipv4_offset_c4_r;
  logic         [            SUM_W-1:0]                        ipv4_sum_c4_r;
  logic         [   TEMPLATE_BYTES-1:0][                  7:0] template_c5_r;

  field_bytes_t [     N_CONTAINERS-1:0]                        source_bytes;
  field_mask_t  [     N_CONTAINERS-1:0]                        source_mask;
  field_bytes_t [         N_FIELDS-1:0]                        field_value;
  field_mask_t  [         N_FIELDS-1:0]                        field_mask;
  logic         [         N_FIELDS-1:0][       TEMPLATE_W-1:0] placed_value;
  logic         [         N_FIELDS-1:0][   TEMPLATE_BYTES-1:0] placed_mask;
  logic         [   TEMPLATE_BYTES-1:0][                  7:0] overlay;
  logic         [   TEMPLATE_BYTES-1:0][                  7:0] lengths;
  logic         [                 15:0]                        ipv4_total_len;
  logic         [                 15:0]                        udp_len;
  // Only the first bytes of the shifted template are summed
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       TEMPLATE_W-1:0]                        shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     IPV4_MIN_LEN-1:0][                  7:0] ipv4_bytes;
  logic         [            SUM_W-1:0]                        ipv4_sum;
  logic         [            SUM_W-1:0]                        fold_once;
  logic         [                 16:0]                        fold_twice;
  logic         [                 15:0]                        ipv4_checksum;
  logic         [   TEMPLATE_BYTES-1:0][                  7:0] with_checksum;

  // Fetch each field's source container
  always_comb begin
    for (int container = 0; container < N_CONTAINERS; container++) begin
      source_bytes[container] = '0;
      source_mask[container]  = field_mask_t'((1 << container_width(container)) - 1);
      for (int index = 0; index < container_width(container); index++) begin
        source_bytes[container][index] = i_container_bytes[container_base(container)+index];
      end
    end
    for (int field = 0; field < N_FIELDS; field++) begin
      container_id_t                         source;
      logic          [CONTAINER_INDEX_W-1:0] slot;
      source = i_program.field[field].source;
      slot = CONTAINER_INDEX_W'(source);
      field_value[field] = '0;
      field_mask[field] = '0;
      if (source < container_id_t'(N_CONTAINERS) && i_program.field[field].enable &&
          i_container_valid[slot]) begin
        field_value[field] = source_bytes[slot];
        field_mask[field]  = source_mask[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    field_value_r <= field_value;
    field_mask_r  <= field_mask;
    for (int field = 0; field < N_FIELDS; field++) begin
      field_offset_r[field] <= i_program.field[field].offset;
    end
    base_c1_r        <= i_program.template_bytes;
    ipv4_enable_c1_r <= i_program.ipv4_enable;
    ipv4_offset_c1_r <= i_program.ipv4_offset;
    udp_enable_c1_r  <= i_program.udp_enable;
    udp_offset_c1_r  <= i_program.udp_offset;
  end

  // Shift each field to its offset, bytes past the template fall off
  always_comb begin
    for (int field = 0; field < N_FIELDS; field++) begin
      placed_value[field] = TEMPLATE_W'(field_value_r[field]) << {field_offset_r[field], 3'b000};
      placed_mask[field]  = TEMPLATE_BYTES'(field_mask_r[field]) << field_offset_r[field];
    end
  end

  // Lay the fields over the template, the higher field wins
  always_comb begin
    overlay = base_c1_r;
    for (int field = 0; field < N_FIELDS; field++) begin
      for (int position = 0; position < TEMPLATE_BYTES; position++) begin
        if (placed_mask[field][position]) begin
          overlay[position] = placed_value[field][8*position+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    overlay_c2_r     <= overlay;
    ipv4_enable_c2_r <= ipv4_enable_c1_r;
    ipv4_offset_c2_r <= ipv4_offset_c1_r;
    udp_enable_c2_r  <= udp_enable_c1_r;
    udp_offset_c2_r  <= udp_offset_c1_r;
  end

  // Fill the pushed length fields from the new frame length
  assign ipv4_total_len = 16'(i_frame_len) - 16'(ipv4_offset_c2_r);
  assign udp_len = 16'(i_frame_len) - 16'(udp_offset_c2_r);

  always_comb begin
    lengths = overlay_c2_r;
    for (int position = 0; position < TEMPLATE_BYTES - 1; position++) begin
      if (ipv4_enable_c2_r &&
          PLACE_W'(ipv4_offset_c2_r) + PLACE_W'(IPV4_TOTAL_LEN_OFFSET) == PLACE_W'(position)) begin
        lengths[position]   = ipv4_total_len[15:8];
        lengths[position+1] = ipv4_total_len[7:0];
      end
    end
    for (int position = 0; position < TEMPLATE_BYTES - 1; position++) begin
      if (udp_enable_c2_r &&
          PLACE_W'(udp_offset_c2_r) + PLACE_W'(UDP_LEN_OFFSET) == PLACE_W'(position)) begin
        lengths[position]   = udp_len[15:8];
        lengths[position+1] = udp_len[7:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lengths_c3_r     <= lengths;
    ipv4_enable_c3_r <= ipv4_enable_c2_r;
    ipv4_offset_c3_r <= ipv4_offset_c2_r;
  end

  // Sum the pushed IPv4 header without its checksum field
  always_comb begin
    shifted = lengths_c3_r >> {ipv4_offset_c3_r, 3'b000};
    ipv4_bytes = shifted[IPV4_MIN_LEN*8-1:0];
    ipv4_sum = '0;
    for (int word = 0; word < IPV4_WORDS; word++) begin
      if (word != IPV4_CHECKSUM_OFFSET / 2) begin
        ipv4_sum = ipv4_sum + SUM_W'({ipv4_bytes[2*word], ipv4_bytes[2*word+1]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lengths_c4_r     <= lengths_c3_r;
    ipv4_enable_c4_r <= ipv4_enable_c3_r;
    ipv4_offset_c4_r <= ipv4_offset_c3_r;
    ipv4_sum_c4_r    <= ipv4_sum;
  end

  // Fold, complement and place the checksum
  assign fold_once = SUM_W'(ipv4_sum_c4_r[15:0]) + SUM_W'(ipv4_sum_c4_r[SUM_W-1:16]);
  assign fold_twice = 17'(fold_once[15:0]) + 17'(fold_once[SUM_W-1:16]);
  assign ipv4_checksum = ~(fold_twice[15:0] + 16'(fold_twice[16]));

  always_comb begin
    with_checksum = lengths_c4_r;
    for (int position = 0; position < TEMPLATE_BYTES - 1; position++) begin
      if (ipv4_enable_c4_r &&
          PLACE_W'(ipv4_offset_c4_r) + PLACE_W'(IPV4_CHECKSUM_OFFSET) == PLACE_W'(position)) begin
        with_checksum[position]   = ipv4_checksum[15:8];
        with_checksum[position+1] = ipv4_checksum[7:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    template_c5_r <= with_checksum;
  end

  assign o_template = template_c5_r;

endmodule
