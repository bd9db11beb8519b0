// Cover checkers bound to the design

// Every name below that is not a port is a state register of its module.
// Keep this list in step with the design when a name changes.

bind qz_recovery qz_cover_recovery u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_step       (step_r),
    .i_log_valid  (o_log_valid),
    .i_log_rec    (o_log_rec),
    .i_req_valid  ({i_scrub_req_valid, i_host_req_valid, i_rmw_req_valid}),
    .i_req        ({i_scrub_req, i_host_req, i_rmw_req}),
    .i_req_ready  ({o_scrub_req_ready, o_host_req_ready, o_rmw_req_ready}),
    .i_req_refused({o_scrub_req_refused, o_host_req_refused, o_rmw_req_refused}),
    .i_blk        (o_blk),
    .i_iso_done   (o_iso_done)
);

bind qz_rq qz_cover_rewait #(
    .ENTRIES(qz_pkg::RQ_DEPTH),
    .HOST   (1'b1)
) u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_col_cand (o_rd_col_cand),
    .i_col_take (i_rd_col_take),
    .i_dec_valid(i_dec_valid),
    .i_dec_line (i_dec_line),
    .i_iso_done (i_iso_done),
    .i_iso_bit  (i_iso_bit),
    .i_blk      (i_blk),
    .i_wr_issue (i_wr_issue)
);

bind qz_wq qz_cover_rewait #(
    .ENTRIES(qz_pkg::WQ_DEPTH),
    .HOST   (1'b0)
) u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_col_cand (o_rmw_col_cand),
    .i_col_take (i_rmw_col_take),
    .i_dec_valid(i_dec_valid),
    .i_dec_line (i_dec_line),
    .i_iso_done (i_iso_done),
    .i_iso_bit  (i_iso_bit),
    .i_blk      (i_blk),
    .i_wr_issue ('0)
);

bind qz_regs_log qz_cover_log #(
    .LOG_INPUTS(LOG_INPUTS)
) u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_log_valid(i_log_valid),
    .i_log_rec  (i_log_rec)
);

bind qz_adr qz_cover_adr u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_adr_req  (i_adr_req),
    .i_enable   (i_enable),
    .o_enable   (o_enable),
    .i_wq_busy  (!(&i_wq_empty) || !i_fe_wr_idle),
    .i_unstarted(unstarted_r),
    .i_adr      (adr_r),
    .o_drain    (o_drain),
    .o_adr_done (o_adr_done)
);

bind qz_power qz_cover_power #(
    .NUM_RANKS(NUM_RANKS)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_state(state_r)
);

bind qz_sched_arb qz_cover_arb #(
    .NUM_RANKS(NUM_RANKS)
) u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .o_rd_col_take   (o_rd_col_take),
    .o_rmw_col_take  (o_rmw_col_take),
    .o_wr_col_take   (o_wr_col_take),
    .o_rec_col_take  (o_rec_col_take),
    .o_scrub_col_take(o_scrub_col_take),
    .o_rd_row_take   (o_rd_row_take),
    .o_wq_row_take   (o_wq_row_take),
    .o_rh_row_take   (o_rh_row_take),
    .o_rec_row_take  (o_rec_row_take),
    .o_scrub_row_take(o_scrub_row_take),
    .o_ref_take      (o_ref_take),
    .o_pwr_take      (o_pwr_take)
);

bind qz_refresh qz_cover_refresh u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_take   (i_take),
    .o_req_cmd(o_req_cmd),
    .o_forced (o_forced),
    .o_owed   (o_owed)
);

bind qz_rh_mitig qz_cover_mitig u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_mitig_state(mit_state_r),
    .i_sweep_state(sweep_state_r)
);

bind qz_dmc qz_cover_axi #(
    .AXI_DATA_W(AXI_DATA_W)
) u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_axi_awvalid(i_axi_awvalid),
    .o_axi_awready(o_axi_awready),
    .i_axi_awsize (i_axi_awsize),
    .i_axi_awburst(i_axi_awburst),
    .i_axi_wvalid (i_axi_wvalid),
    .o_axi_wready (o_axi_wready),
    .o_axi_bvalid (o_axi_bvalid),
    .i_axi_bready (i_axi_bready),
    .i_axi_arvalid(i_axi_arvalid),
    .o_axi_arready(o_axi_arready),
    .i_axi_arsize (i_axi_arsize),
    .i_axi_arburst(i_axi_arburst),
    .o_axi_rvalid (o_axi_rvalid),
    .i_axi_rready (i_axi_rready)
);

bind qz_dmc qz_cover_top u_cover_top (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_adr_req(i_adr_req)
);
