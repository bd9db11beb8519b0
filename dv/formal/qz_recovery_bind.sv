// Recovery engine checker binding

bind qz_recovery qz_recovery_check u_recovery_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_drain          (i_drain),
    .i_rmw_req_valid  (i_rmw_req_valid),
    .i_rmw_req        (i_rmw_req),
    .i_rmw_req_ready  (o_rmw_req_ready),
    .i_host_req_valid (i_host_req_valid),
    .i_host_req       (i_host_req),
    .i_host_req_ready (o_host_req_ready),
    .i_scrub_req_valid(i_scrub_req_valid),
    .i_scrub_req      (i_scrub_req),
    .i_scrub_req_ready(o_scrub_req_ready),
    .i_rmw_req_refused  (o_rmw_req_refused),
    .i_host_req_refused (o_host_req_refused),
    .i_scrub_req_refused(o_scrub_req_refused),
    .i_rec_col        (o_rec_col),
    .i_rec_col_take   (i_rec_col_take),
    .i_blk            (o_blk),
    .i_iso_done       (o_iso_done),
    .i_iso_bit        (o_iso_bit),
    .i_mark_set       (o_mark_set),
    .i_events         (o_events)
);
