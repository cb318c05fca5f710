// Buffer admission checker binding

bind mns_buffer mns_buffer_admission_check u_admission_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_admit_valid   (i_admit_valid),
    .i_admit_cells   (i_admit_cells),
    .i_admit_result  (o_admit_result),
    .i_bank_count    (bank_count),
    .i_write_want    (write_want),
    .i_write_bank    (write_bank),
    .i_bank_take     (bank_take),
    .i_take_count    (take_count),
    .i_end_return    (end_return),
    .i_header_return (header_return),
    .i_free_valid    (free_valid),
    .i_free_bank     (free_cell.cell_id.bank),
    .i_free_cells    (o_free_cells),
    .i_reserved_cells(o_reserved_cells),
    .i_held_cells    (o_held_cells)
);
