// Management decoder checker binding

bind mns_cfg_decoder mns_cfg_decoder_check u_decoder_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_mgmt_tvalid  (i_mgmt_tvalid),
    .i_mgmt_tready  (o_mgmt_tready),
    .i_mgmt_tdata   (i_mgmt_tdata),
    .i_mgmt_tlast   (i_mgmt_tlast),
    .i_mgmt_tuser   (i_mgmt_tuser),
    .i_record_valid (o_record_valid),
    .i_record_header(o_record_header),
    .i_record_data  (o_record_data),
    .i_record_take  (i_record_take),
    .i_error        (o_error),
    .i_error_count  (o_error_count),
    .i_error_header (o_error_header),
    .i_error_cause  (o_error_cause),
    .i_busy         (o_busy)
`ifdef FORMAL,
    .i_in_valid     (in_valid_r),
    .i_in_data      (in_data_r),
    .i_in_last      (in_last_r),
    .i_in_start     (in_start_r),
    .i_state        (state_r),
    .i_header       (header_r),
    .i_words_left   (words_left_r),
    .i_word_index   (word_index_r),
    .i_buffer       (buffer_r),
    .i_offered      (record_valid_r)
`endif
);
