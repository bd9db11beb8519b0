// Scheduler and refresh checker bindings

// The checker watches the commands in the order the PHY sees them, so it
// takes the row command from row_issue_r and the column command from its
// register of the same pick.
bind qz_sched qz_sched_check #(
    .NUM_RANKS(NUM_RANKS)
) u_sched_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_timing     (i_timing),
    .i_start_mode (i_start_mode),
    .i_awake_ranks(i_awake_ranks),
    .i_row_issue  (row_issue_r),
    .i_col_issue  (col_issue_r)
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
