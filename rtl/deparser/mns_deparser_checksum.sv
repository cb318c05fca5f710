// IPv4 and L4 checksum update

module mns_deparser_checksum
  import mns_pkg::*;
  import mns_deparser_pkg::*;
(
    input  logic                                    i_clk,
    // Cycle 1, the header cache answer, container offsets unused here
    /* verilator lint_off UNUSEDSIGNAL */
    input  parse_record_t                           i_record,
    /* verilator lint_on UNUSEDSIGNAL */
    // Cycle 3, the window before and after write-back
    input  logic          [ WINDOW_BYTES-1:0][ 7:0] i_old,
    input  logic          [ WINDOW_BYTES-1:0][ 7:0] i_new,
    output checksum_tag_t [ WINDOW_BYTES-1:0]       o_tag,
    // Cycle 6
    output logic          [N_PARSE_STEPS-1:0][15:0] o_checksum,
    output logic          [N_PARSE_STEPS-1:0]       o_insert
);

  localparam int HEADER_W = $clog2(N_PARSE_STEPS);
  localparam int POSITION_W = OFFSET_W + 2;
  localparam int DELTA_W = 17;
  localparam int L4_TERMS = 7 + 3 * N_PARSE_STEPS;

  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  typedef logic [HEADER_W-1:0] header_index_t;
  typedef logic [WINDOW_WORDS:0] word_select_t;
  typedef logic [WINDOW_WORDS:0][PREFIX_W-1:0] prefix_t;
  typedef logic [TOTAL_W-1:0] total_t;

  // Ones' complement sum as a carry-save pair
  typedef struct packed {
    logic [15:0] sum;
    logic [15:0] carry;
  } pair_t;

  // Header geometry
  typedef struct packed {
    logic                  ipv4_ok;
    logic                  l4_ok;
    logic                  ip_ok;
    logic                  tcp;
    logic                  udp;
    logic                  ip_before;
    header_index_t         ip_index;
    logic [POSITION_W-1:0] check_position;
    word_index_t           start_word;
    word_index_t           end_word;
    word_index_t           check_word;
    word_index_t           address_start_word;
    word_index_t           address_end_word;
  } geometry_t;

  geometry_t     [N_PARSE_STEPS-1:0]                    geometry;
  geometry_t     [N_PARSE_STEPS-1:0]                    geometry_c2_r;
  geometry_t     [N_PARSE_STEPS-1:0]                    geometry_c3_r;
  geometry_t     [N_PARSE_STEPS-1:0]                    geometry_c4_r;

  checksum_tag_t [ WINDOW_BYTES-1:0]                    tag;
  logic          [ WINDOW_WORDS-1:0]                    check_mask;
  checksum_tag_t [ WINDOW_BYTES-1:0]                    tag_c3_r;
  logic          [ WINDOW_WORDS-1:0]                    check_mask_c3_r;

  logic          [ WINDOW_WORDS-1:0][             15:0] old_word;
  logic          [ WINDOW_WORDS-1:0][             15:0] new_word;
  logic          [ WINDOW_WORDS-1:0][             15:0] sum_input;
  logic          [ WINDOW_WORDS-1:0][      DELTA_W-1:0] delta_input;
  logic          [ WINDOW_WORDS-1:0]                    changed;
  logic          [N_PARSE_STEPS-1:0][             15:0] old_check;
  logic          [ WINDOW_WORDS-1:0]                    changed_c4_r;
  logic          [N_PARSE_STEPS-1:0][             15:0] old_check_c4_r;

  logic          [   WINDOW_WORDS:0][     PREFIX_W-1:0] sum_prefix;
  logic          [   WINDOW_WORDS:0][     PREFIX_W-1:0] delta_prefix;

  logic          [N_PARSE_STEPS-1:0]                    recompute;
  logic          [N_PARSE_STEPS-1:0]                    active;
  logic          [N_PARSE_STEPS-1:0]                    next_valid;
  header_index_t [N_PARSE_STEPS-1:0]                    next_index;
  word_index_t   [N_PARSE_STEPS-1:0]                    region_end;
  logic          [N_PARSE_STEPS-1:0][N_PARSE_STEPS-1:0] inner_ipv4;
  logic          [N_PARSE_STEPS-1:0]                    own_pseudo;
  logic          [N_PARSE_STEPS-1:0]                    next_pseudo;
  header_index_t [N_PARSE_STEPS-1:0]                    next_ip_index;
  word_index_t   [N_PARSE_STEPS-1:0]                    low_word;
  word_index_t   [N_PARSE_STEPS-1:0]                    high_word;

  geometry_t     [N_PARSE_STEPS-1:0]                    geometry_c5_r;
  logic          [N_PARSE_STEPS-1:0]                    recompute_c5_r;
  logic          [N_PARSE_STEPS-1:0]                    active_c5_r;
  word_select_t  [N_PARSE_STEPS-1:0]                    start_select_c5_r;
  word_select_t  [N_PARSE_STEPS-1:0]                    end_select_c5_r;
  word_select_t  [N_PARSE_STEPS-1:0]                    low_select_c5_r;
  word_select_t  [N_PARSE_STEPS-1:0]                    high_select_c5_r;
  logic          [N_PARSE_STEPS-1:0][N_PARSE_STEPS-1:0] inner_ipv4_c5_r;
  logic          [N_PARSE_STEPS-1:0]                    own_pseudo_c5_r;
  logic          [N_PARSE_STEPS-1:0]                    next_pseudo_c5_r;
  header_index_t [N_PARSE_STEPS-1:0]                    next_ip_index_c5_r;
  logic          [N_PARSE_STEPS-1:0][             15:0] old_check_c5_r;

  logic          [N_PARSE_STEPS-1:0][     PREFIX_W-1:0] sum_start;
  logic          [N_PARSE_STEPS-1:0][     PREFIX_W-1:0] sum_end;
  logic          [N_PARSE_STEPS-1:0][     PREFIX_W-1:0] delta_low;
  logic          [N_PARSE_STEPS-1:0][     PREFIX_W-1:0] delta_high;
  pair_t         [N_PARSE_STEPS-1:0]                    total;

  pair_t         [N_PARSE_STEPS-1:0]                    total_c6_r;
  logic          [N_PARSE_STEPS-1:0]                    recompute_c6_r;
  logic          [N_PARSE_STEPS-1:0]                    active_c6_r;
  logic          [N_PARSE_STEPS-1:0]                    l4_ok_c6_r;
  logic          [N_PARSE_STEPS-1:0]                    udp_c6_r;
  logic          [N_PARSE_STEPS-1:0][             15:0] old_check_c6_r;

  // 2^32 - 1 is a multiple of 0xFFFF, so this is minus value in ones' complement
  function automatic total_t negate(logic [PREFIX_W-1:0] value);
    return ~total_t'(value);
  endfunction

  function automatic total_t widen(logic [PREFIX_W-1:0] value);
    return total_t'(value);
  endfunction

  function automatic total_t negate_word(logic [15:0] value);
    logic [15:0] complement;
    complement = ~value;
    return total_t'(complement);
  endfunction

  // Add two ones' complement words, the carry out of the top wraps to bit 0
  function automatic logic [15:0] add_around(pair_t value);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = 17'(value.sum) + 17'(value.carry);
    plus_one = value.sum + value.carry + 16'd1;
    return plain[16] ? plus_one : plain[15:0];
  endfunction

  function automatic word_index_t clip_word(logic [POSITION_W-1:0] position);
    word_index_t index;
    if (position >= POSITION_W'(WINDOW_BYTES)) begin
      index = word_index_t'(WINDOW_WORDS);
    end else begin
      index = word_index_t'(position >> 1);
    end
    return index;
  endfunction

  function automatic word_select_t decode_word(word_index_t index);
    return word_select_t'(1) << index;
  endfunction

  function automatic logic [PREFIX_W-1:0] read_prefix(prefix_t prefix, word_select_t select);
    logic [PREFIX_W-1:0] value;
    value = '0;
    for (int word = 0; word <= WINDOW_WORDS; word++) begin
      value = value | ({PREFIX_W{select[word]}} & prefix[word]);
    end
    return value;
  endfunction

  // Measure every parsed header
  always_comb begin
    logic                           ip_seen;
    header_index_t                  ip_last;
    logic          [POSITION_W-1:0] start;
    logic          [POSITION_W-1:0] finish;
    logic                           even;
    ip_seen = 1'b0;
    ip_last = '0;
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      header_kind_t kind;
      logic         valid;
      kind = i_record.header_kind[header];
      valid = i_record.header_valid[header];
      start = POSITION_W'(i_record.header_start[header]);
      finish = start + POSITION_W'(i_record.header_len[header]);
      even = !start[0];

      geometry[header].tcp = kind == HDR_TCP;
      geometry[header].udp = kind == HDR_UDP;
      geometry[header].ipv4_ok = valid && kind == HDR_IPV4 && even &&
          i_record.header_len[header] >= HEADER_SPAN_W'(IPV4_MIN_LEN) &&
          !i_record.header_len[header][0] && finish <= POSITION_W'(WINDOW_BYTES);
      geometry[header].ip_ok = valid && (kind == HDR_IPV4 || kind == HDR_IPV6) && even;
      geometry[header].ip_before = ip_seen;
      geometry[header].ip_index = ip_last;

      case (kind)
        HDR_TCP: geometry[header].check_position = start + POSITION_W'(TCP_CHECKSUM_OFFSET);
        HDR_UDP: geometry[header].check_position = start + POSITION_W'(UDP_CHECKSUM_OFFSET);
        default: geometry[header].check_position = start + POSITION_W'(IPV4_CHECKSUM_OFFSET);
      endcase
      geometry[header].l4_ok = valid && (kind == HDR_TCP || kind == HDR_UDP) && even &&
          geometry[header].check_position + POSITION_W'(2) <= POSITION_W'(WINDOW_BYTES);

      geometry[header].start_word = word_index_t'(start >> 1);
      geometry[header].end_word = clip_word(finish);
      geometry[header].check_word = word_index_t'(geometry[header].check_position >> 1);
      if (kind == HDR_IPV6) begin
        geometry[header].address_start_word = clip_word(start + POSITION_W'(IPV6_ADDR_OFFSET));
        geometry[header].address_end_word   = clip_word(start + POSITION_W'(IPV6_ADDR_END));
      end else begin
        geometry[header].address_start_word = clip_word(start + POSITION_W'(IPV4_ADDR_OFFSET));
        geometry[header].address_end_word   = clip_word(start + POSITION_W'(IPV4_ADDR_END));
      end

      if (valid && (kind == HDR_IPV4 || kind == HDR_IPV6)) begin
        ip_seen = 1'b1;
        ip_last = header_index_t'(header);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    geometry_c2_r <= geometry;
  end

  // Tag the checksum field bytes and words
  always_comb begin
    tag = '0;
    check_mask = '0;
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      if (geometry_c2_r[header].ipv4_ok || geometry_c2_r[header].l4_ok) begin
        for (int position = 0; position < WINDOW_BYTES; position += 2) begin
          if (geometry_c2_r[header].check_position == POSITION_W'(position)) begin
            tag[position].valid = 1'b1;
            tag[position].header = header_index_t'(header);
            tag[position].high = 1'b1;
            tag[position+1].valid = 1'b1;
            tag[position+1].header = header_index_t'(header);
            tag[position+1].high = 1'b0;
            check_mask[position/2] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_c3_r        <= tag;
    check_mask_c3_r <= check_mask;
    geometry_c3_r   <= geometry_c2_r;
  end

  assign o_tag = tag_c3_r;

  // Form the scan inputs, checksum fields excluded
  always_comb begin
    for (int word = 0; word < WINDOW_WORDS; word++) begin
      old_word[word] = {i_old[2*word], i_old[2*word+1]};
      new_word[word] = {i_new[2*word], i_new[2*word+1]};
      changed[word] = old_word[word] != new_word[word];
      sum_input[word] = check_mask_c3_r[word] ? '0 : new_word[word];
      delta_input[word] = check_mask_c3_r[word] ? '0 :
          {1'b0, new_word[word]} + {1'b0, ~old_word[word]};
    end
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      old_check[header] = old_word[geometry_c3_r[header].check_word[WORD_INDEX_W-2:0]];
    end
  end

  mns_deparser_prefix #(
      .IN_W(16)
  ) u_sum_prefix (
      .i_clk   (i_clk),
      .i_word  (sum_input),
      .o_prefix(sum_prefix)
  );

  mns_deparser_prefix #(
      .IN_W(DELTA_W)
  ) u_delta_prefix (
      .i_clk   (i_clk),
      .i_word  (delta_input),
      .o_prefix(delta_prefix)
  );

  always_ff @(posedge i_clk) begin
    changed_c4_r   <= changed;
    old_check_c4_r <= old_check;
    geometry_c4_r  <= geometry_c3_r;
  end

  // Decide which checksums change and which regions they sum
  always_comb begin
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      logic touched;
      touched = 1'b0;
      for (int word = 0; word < WINDOW_WORDS; word++) begin
        if (word_index_t'(word) >= geometry_c4_r[header].start_word &&
            word_index_t'(word) < geometry_c4_r[header].end_word && changed_c4_r[word]) begin
          touched = 1'b1;
        end
      end
      recompute[header] = geometry_c4_r[header].ipv4_ok && touched;
      active[header] = geometry_c4_r[header].l4_ok &&
          (geometry_c4_r[header].tcp || old_check_c4_r[header] != '0);
    end

    // An inner L4 checksum with a correct update cancels the changes it covers
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      next_valid[header] = 1'b0;
      next_index[header] = '0;
      for (int inner = N_PARSE_STEPS - 1; inner > header; inner--) begin
        if (active[inner]) begin
          next_valid[header] = 1'b1;
          next_index[header] = header_index_t'(inner);
        end
      end
      region_end[header] = next_valid[header] ?
          geometry_c4_r[next_index[header]].start_word : word_index_t'(WINDOW_WORDS);
      if (geometry_c4_r[header].tcp || geometry_c4_r[header].udp) begin
        low_word[header]  = geometry_c4_r[header].start_word;
        high_word[header] = region_end[header];
      end else begin
        low_word[header]  = geometry_c4_r[header].address_start_word;
        high_word[header] = geometry_c4_r[header].address_end_word;
      end
      for (int inner = 0; inner < N_PARSE_STEPS; inner++) begin
        inner_ipv4[header][inner] = recompute[inner] && inner > header &&
            (!next_valid[header] || header_index_t'(inner) < next_index[header]);
      end
      own_pseudo[header] = geometry_c4_r[header].ip_before &&
          geometry_c4_r[geometry_c4_r[header].ip_index].ip_ok;
      next_ip_index[header] = geometry_c4_r[next_index[header]].ip_index;
      next_pseudo[header] = next_valid[header] &&
          geometry_c4_r[next_index[header]].ip_before &&
          geometry_c4_r[next_ip_index[header]].ip_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    geometry_c5_r  <= geometry_c4_r;
    recompute_c5_r <= recompute;
    active_c5_r    <= active;
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      start_select_c5_r[header] <= decode_word(geometry_c4_r[header].start_word);
      end_select_c5_r[header]   <= decode_word(geometry_c4_r[header].end_word);
      low_select_c5_r[header]   <= decode_word(low_word[header]);
      high_select_c5_r[header]  <= decode_word(high_word[header]);
    end
    inner_ipv4_c5_r    <= inner_ipv4;
    own_pseudo_c5_r    <= own_pseudo;
    next_pseudo_c5_r   <= next_pseudo;
    next_ip_index_c5_r <= next_ip_index;
    old_check_c5_r     <= old_check_c4_r;
  end

  // Read the prefix arrays at the region edges. A TCP or UDP header reads
  // the delta prefix at its own region, an IP header at its addresses. The
  // selects are registered one-hot, because a binary index bit would drive
  // over a thousand mux inputs through a long buffer chain.
  for (genvar header = 0; header < N_PARSE_STEPS; header++) begin : g_read
    assign sum_start[header]  = read_prefix(sum_prefix, start_select_c5_r[header]);
    assign sum_end[header]    = read_prefix(sum_prefix, end_select_c5_r[header]);
    assign delta_low[header]  = read_prefix(delta_prefix, low_select_c5_r[header]);
    assign delta_high[header] = read_prefix(delta_prefix, high_select_c5_r[header]);
  end

  // Sum each checksum's terms in ones' complement. The sum stays in
  // carry-save form, with each carry out of the top bit wrapped to bit 0, so
  // this cycle has no carry chain and the pair stays congruent modulo
  // 0xFFFF. The pair is zero only when every term is zero.
  always_comb begin
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      total_t terms[L4_TERMS];
      total_t carry;
      logic [15:0] halves[4];
      logic [15:0] half_carry;
      int count;
      int next;
      header_index_t ip;
      header_index_t next_ip;
      ip = geometry_c5_r[header].ip_index;
      next_ip = next_ip_index_c5_r[header];
      terms = '{default: '0};
      if (geometry_c5_r[header].l4_ok) begin
        terms[0] = negate_word(old_check_c5_r[header]);
        terms[1] = widen(delta_high[header]);
        terms[2] = negate(delta_low[header]);
        if (own_pseudo_c5_r[header]) begin
          terms[3] = widen(delta_high[ip]);
          terms[4] = negate(delta_low[ip]);
        end
        if (next_pseudo_c5_r[header]) begin
          terms[5] = negate(delta_high[next_ip]);
          terms[6] = widen(delta_low[next_ip]);
        end

        // Change of each inner IPv4 checksum field from its original value
        for (int inner = 0; inner < N_PARSE_STEPS; inner++) begin
          if (inner_ipv4_c5_r[header][inner]) begin
            terms[7+3*inner]   = negate(sum_end[inner]);
            terms[7+3*inner+1] = widen(sum_start[inner]);
            terms[7+3*inner+2] = negate_word(old_check_c5_r[inner]);
          end
        end
      end else begin
        terms[0] = widen(sum_end[header]);
        terms[1] = negate(sum_start[header]);
      end

      // Compress three terms to two until two are left
      count = L4_TERMS;
      while (count > 2) begin
        next = 0;
        for (int group = 0; group < count / 3; group++) begin
          carry = (terms[3*group] & terms[3*group+1]) | (terms[3*group] & terms[3*group+2]) |
              (terms[3*group+1] & terms[3*group+2]);
          terms[next] = terms[3*group] ^ terms[3*group+1] ^ terms[3*group+2];
          terms[next+1] = {carry[TOTAL_W-2:0], carry[TOTAL_W-1]};
          next = next + 2;
        end
        for (int rest = 3 * (count / 3); rest < count; rest++) begin
          terms[next] = terms[rest];
          next = next + 1;
        end
        count = next;
      end

      // Fold the two words to 16 bits, since 2^16 is 1 modulo 0xFFFF
      halves[0] = terms[0][15:0];
      halves[1] = terms[0][31:16];
      halves[2] = terms[1][15:0];
      halves[3] = terms[1][31:16];
      half_carry = (halves[0] & halves[1]) | (halves[0] & halves[2]) | (halves[1] & halves[2]);
      halves[0] = halves[0] ^ halves[1] ^ halves[2];
      halves[1] = {half_carry[14:0], half_carry[15]};
      half_carry = (halves[0] & halves[1]) | (halves[0] & halves[3]) | (halves[1] & halves[3]);
      total[header].sum = halves[0] ^ halves[1] ^ halves[3];
      total[header].carry = {half_carry[14:0], half_carry[15]};
    end
  end

  always_ff @(posedge i_clk) begin
    total_c6_r     <= total;
    recompute_c6_r <= recompute_c5_r;
    active_c6_r    <= active_c5_r;
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      l4_ok_c6_r[header] <= geometry_c5_r[header].l4_ok;
      udp_c6_r[header]   <= geometry_c5_r[header].udp;
    end
    old_check_c6_r <= old_check_c5_r;
  end

  // Fold and complement, a computed UDP zero is sent as all ones
  always_comb begin
    for (int header = 0; header < N_PARSE_STEPS; header++) begin
      logic [15:0] result;
      result = ~add_around(total_c6_r[header]);
      if (l4_ok_c6_r[header] && !active_c6_r[header]) begin
        result = old_check_c6_r[header];
      end else if (udp_c6_r[header] && result == '0) begin
        result = '1;
      end
      o_checksum[header] = result;
      o_insert[header]   = recompute_c6_r[header] || l4_ok_c6_r[header];
    end
  end

endmodule
