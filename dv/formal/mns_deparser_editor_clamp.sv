// Editor with its push length clamped

module mns_deparser_editor_clamp
  import mns_pkg::*;
  import mns_deparser_pkg::*;
(
    input  logic                                       i_clk,
    input  logic          [    WINDOW_BYTES-1:0][ 7:0] i_window,
    input  checksum_tag_t [    WINDOW_BYTES-1:0]       i_tag,
    input  offset_t                                    i_pop,
    input  logic          [  TEMPLATE_BYTES-1:0][ 7:0] i_template,
    input  logic          [      PUSH_LEN_W-1:0]       i_push,
    input  logic          [   N_PARSE_STEPS-1:0][15:0] i_checksum,
    input  logic          [   N_PARSE_STEPS-1:0]       i_insert,
    output logic          [HEADER_MAX_BYTES-1:0][ 7:0] o_header
);

  logic [PUSH_LEN_W-1:0] push;

  // Clamp the push length as the deparser does, which deparser_push proves
  assign push = i_push > PUSH_LEN_W'(TEMPLATE_BYTES) ? PUSH_LEN_W'(TEMPLATE_BYTES) : i_push;

  // Take the original or the mutant, as the equivalence script defines
  `MNS_EDITOR u_editor (
      .i_clk     (i_clk),
      .i_window  (i_window),
      .i_tag     (i_tag),
      .i_pop     (i_pop),
      .i_template(i_template),
      .i_push    (push),
      .i_checksum(i_checksum),
      .i_insert  (i_insert),
      .o_header  (o_header)
  );

endmodule
