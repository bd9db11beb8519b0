// Reorder buffer checker binding

bind qz_rob qz_rob_ids_check #(
    .AXI_ID_W(AXI_ID_W),
    .META_W  (META_W)
) u_rob_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc_valid(i_alloc_valid),
    .i_alloc_id   (i_alloc_id),
    .i_alloc_meta (i_alloc_meta),
    .i_err_valid  (i_err_valid),
    .i_err_ready  (o_err_ready),
    .i_err_id     (i_err_id),
    .i_err_meta   (i_err_meta),
    .i_line_valid (o_line_valid),
    .i_line_id    (o_line_id),
    .i_line_meta  (o_line_meta),
    .i_line_decerr(o_line_decerr),
    .i_line_pop   (i_line_pop)
);
