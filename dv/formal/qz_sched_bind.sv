// Scheduler and refresh checker bindings

bind qz_sched qz_sched_check #(
    .NUM_RANKS(NUM_RANKS)
) u_sched_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_timing     (i_timing),
    .i_start_mode (i_start_mode),
    .i_awake_ranks(i_awake_ranks),
    .i_row_issue  (o_row_issue),
    .i_col_issue  (o_col_issue)
);

bind qz_refresh qz_refresh_check u_refresh_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_enable   (i_enable),
    .i_refi     (i_refi),
    .i_postpone (i_postpone),
    .i_take     (i_take),
    .i_req_valid(o_req_valid),
    .i_req_cmd  (o_req_cmd)
);
