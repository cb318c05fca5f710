// Container extraction

module mns_parser_extract
  import mns_pkg::*;
(
    input  logic [    WINDOW_W-1:0]               i_window,
    input  logic [N_CONTAINERS-1:0][OFFSET_W-1:0] i_offset,
    input  logic [N_CONTAINERS-1:0]               i_extracted,
    output hv_t                                   o_hv
);

  // Bytes from a window position, first byte most significant
  function automatic logic [63:0] window_bytes(logic [WINDOW_W-1:0] window, offset_t offset,
                                               int count);
    logic    [63:0] value;
    offset_t        pos;
    value = '0;
    for (int index = 0; index < count; index++) begin
      pos   = offset + offset_t'(index);
      value = {value[55:0], window[8*pos+:8]};
    end
    return value;
  endfunction

  always_comb begin
    o_hv = '0;

    for (int index = 0; index < N_H; index++) begin
      if (i_extracted[FIRST_H+index]) begin
        o_hv.h[index] = window_bytes(i_window, i_offset[FIRST_H+index], 2) [15:0];
      end
    end

    for (int index = 0; index < N_W; index++) begin
      if (i_extracted[FIRST_W+index]) begin
        o_hv.w[index] = window_bytes(i_window, i_offset[FIRST_W+index], 4) [31:0];
      end
    end

    for (int index = 0; index < N_D; index++) begin
      if (i_extracted[FIRST_D+index]) begin
        o_hv.d[index] = window_bytes(i_window, i_offset[FIRST_D+index], 8);
      end
    end
  end

endmodule
