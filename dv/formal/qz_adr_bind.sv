// ADR checker binding

bind qz_adr qz_adr_check #(
    .NUM_SUBCH   (NUM_SUBCH),
    .DRAIN_SETTLE(DRAIN_SETTLE)
) u_adr_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_adr_req    (i_adr_req),
    .i_stop_accept(o_stop_accept),
    .i_fe_wr_idle (i_fe_wr_idle),
    .i_wq_empty   (i_wq_empty),
    .i_phy_idle(i_phy_idle),
    .i_rec_idle   (i_rec_idle),
    .i_rh_idle    (i_rh_idle),
    .i_sr_done    (i_sr_done),
    .i_awake      (i_awake),
    .i_drain      (o_drain),
    .i_drain_idle (o_drain_idle),
    .i_adr_done   (o_adr_done)
);
