// Write response order checker binding

bind qz_axi_wr qz_axi_wr_check #(
    .AXI_ID_W(AXI_ID_W),
    .DEPTH   (256)
) u_axi_wr_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_axi_awvalid(i_axi_awvalid),
    .i_axi_awready(o_axi_awready),
    .i_axi_awid   (i_axi_awid),
    .i_axi_wvalid (i_axi_wvalid),
    .i_axi_wready (o_axi_wready),
    .i_axi_wlast  (i_axi_wlast),
    .i_axi_bvalid (o_axi_bvalid),
    .i_axi_bready (i_axi_bready),
    .i_axi_bid    (o_axi_bid)
);
