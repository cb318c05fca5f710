// Landing slot checker binding

bind mns_landing mns_landing_slot_check #(
    .N_OUTPUTS(N_OUTPUTS)
) u_slot_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_header_valid  (i_header_valid),
    .i_header_release(i_header_release),
    .i_header_side   (i_header_side),
    .i_slot_free     (o_slot_free),
    .i_fetch_valid   (fetch_valid),
    .i_fetch_output  (fetch_output),
    .i_fetch_slot    (next_slot[fetch_output]),
    .i_header_push   (header_push),
    .i_end_valid     (end_valid)
`ifdef FORMAL,
    .i_land_valid    (land_valid_r),
    .i_land_egress   (land_egress_r),
    .i_landed        (landed_r),
    .i_ring          (ring_r),
    .i_fetch_valid_r (fetch_valid_r),
    .i_fetch_output_r(fetch_output_r),
    .i_slot_free_r   (slot_free_r)
`endif
);
