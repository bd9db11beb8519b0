// Write queue checker binding

bind qz_wq qz_wq_check u_wq_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wr_valid     (i_wr_valid),
    .i_wr_ready     (o_wr_ready),
    .i_wr_line      (i_wr_line),
    .i_lookup_valid (i_lookup_valid),
    .i_lookup_addr  (i_lookup_addr),
    .i_lookup_hit   (o_lookup_hit),
    .i_bank_state   (i_bank_state),
    .i_wr_col_cand  (o_wr_col_cand),
    .i_wr_col_take  (i_wr_col_take),
    .i_rmw_col_cand (o_rmw_col_cand),
    .i_rmw_col_take (i_rmw_col_take),
    .i_wq_row_cand  (o_wq_row_cand),
    .i_wr_data_valid(o_wr_data_valid),
    .i_wr_data      (o_wr_data),
    .i_dec_valid    (i_dec_valid),
    .i_dec_line     (i_dec_line),
    .i_empty        (o_empty)
);
