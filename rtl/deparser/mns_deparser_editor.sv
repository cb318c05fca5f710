// Pop and push editor

module mns_deparser_editor
  import mns_pkg::*;
  import mns_deparser_pkg::*;
(
    input  logic                                       i_clk,
    // Cycle 3, the written-back window and the bytes to pop
    input  logic          [    WINDOW_BYTES-1:0][ 7:0] i_window,
    input  checksum_tag_t [    WINDOW_BYTES-1:0]       i_tag,
    input  offset_t                                    i_pop,
    // Cycle 5, the template and the bytes to push
    input  logic          [  TEMPLATE_BYTES-1:0][ 7:0] i_template,
    input  logic          [      PUSH_LEN_W-1:0]       i_push,
    // Cycle 6, the checksums and the edited header
    input  logic          [   N_PARSE_STEPS-1:0][15:0] i_checksum,
    input  logic          [   N_PARSE_STEPS-1:0]       i_insert,
    output logic          [HEADER_MAX_BYTES-1:0][ 7:0] o_header
);

  localparam int POP_LEVELS = OFFSET_W;
  localparam int PUSH_LEVELS = PUSH_LEN_W;

  logic          [    WINDOW_BYTES-1:0][7:0] popped;
  checksum_tag_t [    WINDOW_BYTES-1:0]      popped_tag;
  logic          [    WINDOW_BYTES-1:0][7:0] popped_c4_r;
  checksum_tag_t [    WINDOW_BYTES-1:0]      popped_tag_c4_r;
  logic          [    WINDOW_BYTES-1:0][7:0] popped_c5_r;
  checksum_tag_t [    WINDOW_BYTES-1:0]      popped_tag_c5_r;

  logic          [HEADER_MAX_BYTES-1:0][7:0] pushed;
  checksum_tag_t [HEADER_MAX_BYTES-1:0]      pushed_tag;
  logic          [HEADER_MAX_BYTES-1:0][7:0] pushed_c6_r;
  checksum_tag_t [HEADER_MAX_BYTES-1:0]      pushed_tag_c6_r;

  // Drop the leading bytes, one shift level per bit of the count
  always_comb begin
    logic          [WINDOW_BYTES-1:0][7:0] data;
    checksum_tag_t [WINDOW_BYTES-1:0]      tags;
    data = i_window;
    tags = i_tag;
    for (int level = 0; level < POP_LEVELS; level++) begin
      if (i_pop[level]) begin
        for (int position = 0; position < WINDOW_BYTES; position++) begin
          if (position + (1 << level) < WINDOW_BYTES) begin
            data[position] = data[position+(1<<level)];
            tags[position] = tags[position+(1<<level)];
          end else begin
            data[position] = '0;
            tags[position] = '0;
          end
        end
      end
    end
    popped = data;
    popped_tag = tags;
  end

  always_ff @(posedge i_clk) begin
    popped_c4_r     <= popped;
    popped_tag_c4_r <= popped_tag;
    popped_c5_r     <= popped_c4_r;
    popped_tag_c5_r <= popped_tag_c4_r;
  end

  // Move the frame behind the template
  always_comb begin
    logic          [HEADER_MAX_BYTES-1:0][7:0] data;
    checksum_tag_t [HEADER_MAX_BYTES-1:0]      tags;
    data = '0;
    tags = '0;
    for (int position = 0; position < WINDOW_BYTES; position++) begin
      data[position] = popped_c5_r[position];
      tags[position] = popped_tag_c5_r[position];
    end
    for (int level = PUSH_LEVELS - 1; level >= 0; level--) begin
      if (i_push[level]) begin
        for (int position = HEADER_MAX_BYTES - 1; position >= 0; position--) begin
          if (position >= (1 << level)) begin
            data[position] = data[position-(1<<level)];
            tags[position] = tags[position-(1<<level)];
          end else begin
            data[position] = '0;
            tags[position] = '0;
          end
        end
      end
    end
    for (int position = 0; position < TEMPLATE_BYTES; position++) begin
      if (PUSH_LEN_W'(position) < i_push) begin
        data[position] = i_template[position];
        tags[position] = '0;
      end
    end
    pushed = data;
    pushed_tag = tags;
  end

  always_ff @(posedge i_clk) begin
    pushed_c6_r     <= pushed;
    pushed_tag_c6_r <= pushed_tag;
  end

  // Place the updated checksums
  always_comb begin
    for (int position = 0; position < HEADER_MAX_BYTES; position++) begin
      checksum_tag_t tag;
      tag = pushed_tag_c6_r[position];
      o_header[position] = pushed_c6_r[position];
      if (tag.valid && i_insert[tag.header]) begin
        o_header[position] = tag.high ? i_checksum[tag.header][15:8] : i_checksum[tag.header][7:0];
      end
    end
  end

endmodule
