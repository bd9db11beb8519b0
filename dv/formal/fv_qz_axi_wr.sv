// Write channel proof harness

module fv_qz_axi_wr
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH  = 1,
    parameter int AXI_DATA_W = 256,
    parameter int AXI_ID_W   = 2,
    parameter int OUT_MAX    = 3,
    localparam int SUBCH_W   = (NUM_SUBCH > 1) ? $clog2(NUM_SUBCH) : 1,
    localparam int STRB_W    = AXI_DATA_W / 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_axi_awvalid,
    input logic      [ AXI_ID_W-1:0] i_axi_awid,
    input axi_addr_t                 i_axi_awaddr,
    input logic      [AXI_LEN_W-1:0] i_axi_awlen,
    input logic      [          2:0] i_axi_awsize,
    input logic      [          1:0] i_axi_awburst,
    input logic      [          0:0] i_axi_awuser,
    input logic                      i_axi_wvalid,
    input logic     [AXI_DATA_W-1:0] i_axi_wdata,
    input logic     [    STRB_W-1:0] i_axi_wstrb,
    input logic                      i_axi_bready,
    input logic      [  SUBCH_W-1:0] i_map_subch,
    input dram_addr_t                i_map_addr,
    input logic                      i_map_decerr,
    input logic                      i_map_persistent,
    input logic      [NUM_SUBCH-1:0] i_wr_ready
);

  localparam int LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;

  logic i_accept;
  logic i_axi_wlast;
  logic o_axi_awready;
  logic o_axi_wready;
  logic o_axi_bvalid;
  logic [AXI_ID_W-1:0] o_axi_bid;
  logic [1:0] o_axi_bresp;
  logic [LINE_ADDR_W-1:0] o_map_line_addr;
  logic [NUM_SUBCH-1:0] o_wr_valid;
  wr_line_t [NUM_SUBCH-1:0] o_wr_line;
  logic o_wr_idle;
  logic o_persist_line;

  logic init_r = 1'b1;
  logic [OUT_MAX-1:0][AXI_LEN_W-1:0] len_r;
  logic [1:0] w_head_r;
  logic [1:0] w_bursts_r;
  logic [AXI_LEN_W-1:0] beat_r;
  logic [2:0] out_r;
  logic aw, w, b;

  qz_axi_wr #(
      .NUM_SUBCH (NUM_SUBCH),
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_dut (
      .*
  );

  qz_axi_wr_check #(
      .AXI_ID_W(AXI_ID_W),
      .DEPTH   (4)
  ) u_check (
      .i_clk,
      .i_rst_n,
      .i_axi_awvalid,
      .i_axi_awready(o_axi_awready),
      .i_axi_awid,
      .i_axi_wvalid,
      .i_axi_wready (o_axi_wready),
      .i_axi_wlast,
      .i_axi_bvalid (o_axi_bvalid),
      .i_axi_bready,
      .i_axi_bid    (o_axi_bid)
  );

  // W beats follow the accepted AWs in order, with wlast on the last beat
  always_comb begin
    i_accept = 1'b1;
    aw = i_axi_awvalid && o_axi_awready;
    w = i_axi_wvalid && o_axi_wready;
    b = o_axi_bvalid && i_axi_bready;
    i_axi_wlast = w_bursts_r != '0 && beat_r == len_r[w_head_r];
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      w_head_r <= '0;
      w_bursts_r <= '0;
      beat_r <= '0;
      out_r <= '0;
    end else begin
      if (aw) len_r[(w_head_r + w_bursts_r) % OUT_MAX] <= i_axi_awlen;
      if (w && i_axi_wlast) begin
        w_head_r <= (w_head_r + 1'b1) % OUT_MAX;
        beat_r <= '0;
      end else if (w) begin
        beat_r <= beat_r + 1'b1;
      end
      w_bursts_r <= w_bursts_r + aw - (w && i_axi_wlast);
      out_r <= out_r + aw - b;
    end
  end

  // Start in reset; at most OUT_MAX writes out, short full-width bursts of a
  // legal type, W only for an accepted AW, and a map that answers subchannel 0
  always_comb begin
    if (init_r) assume (!i_rst_n);
    else assume (i_rst_n);
    assume (!i_axi_awvalid || (int'(out_r) < OUT_MAX && int'(w_bursts_r) < OUT_MAX));
    assume (i_axi_awlen < 4 && i_axi_awsize == 3'd5 && i_axi_awburst != 2'b11);
    assume (!i_axi_wvalid || w_bursts_r != '0);
    assume (i_map_subch == '0);
  end

endmodule
