// Write response order checker

module qz_axi_wr_check #(
    parameter int AXI_ID_W = 6,
    parameter int DEPTH    = 64
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_axi_awvalid,
    input logic                i_axi_awready,
    input logic [AXI_ID_W-1:0] i_axi_awid,
    input logic                i_axi_wvalid,
    input logic                i_axi_wready,
    input logic                i_axi_wlast,
    input logic                i_axi_bvalid,
    input logic                i_axi_bready,
    input logic [AXI_ID_W-1:0] i_axi_bid
);

  localparam int PTR_W = $clog2(DEPTH);

  // IDs of the accepted AWs without a B, oldest first, and the bursts among
  // them whose last W beat was taken
  logic [DEPTH-1:0][AXI_ID_W-1:0] ids_r;
  logic [PTR_W-1:0] head_r, tail_r;
  logic [PTR_W:0] count_r, count_nxt;
  logic [PTR_W:0] w_done_r, w_done_nxt;
  logic bvalid_r;
  logic [AXI_ID_W-1:0] bid_r;
  logic checking_r;

  logic aw, w_last, b;
  logic bad_extra, bad_order, bad_early, bad_drop, bad_room;

  always_comb begin
    aw = i_axi_awvalid && i_axi_awready;
    w_last = i_axi_wvalid && i_axi_wready && i_axi_wlast;
    b = i_axi_bvalid && i_axi_bready;
    bad_extra = b && count_r == '0;
    bad_order = b && count_r != '0 && i_axi_bid != ids_r[head_r];
    bad_early = b && w_done_r == '0;
    bad_drop = bvalid_r && !(i_axi_bvalid && i_axi_bid == bid_r);
    bad_room = aw && int'(count_r) == DEPTH;
    count_nxt = count_r + (PTR_W+1)'(aw) - (PTR_W+1)'(b && count_r != '0);
    w_done_nxt = w_done_r + (PTR_W+1)'(w_last) - (PTR_W+1)'(b && w_done_r != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      w_done_r <= '0;
      bvalid_r <= 1'b0;
      bid_r <= '0;
      checking_r <= 1'b0;
    end else begin
      checking_r <= 1'b1;
      if (aw) begin
        ids_r[tail_r] <= i_axi_awid;
        tail_r <= tail_r + 1'b1;
      end
      if (b && count_r != '0) head_r <= head_r + 1'b1;
      count_r <= count_nxt;
      w_done_r <= w_done_nxt;
      bvalid_r <= i_axi_bvalid && !i_axi_bready;
      bid_r <= i_axi_bid;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && checking_r) begin
      assert (!bad_extra);
      assert (!bad_order);
      assert (!bad_early);
      assert (!bad_drop);
      cover (b && count_r > 1);
    end
  end
`else
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_extra)
  else $error("B with no write outstanding");

  a_b_aw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_order)
  else $error("B for ID %0d out of AW order", i_axi_bid);

  a_b_after_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_early)
  else $error("B before the last W beat of its write");

  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_drop)
  else $error("B withdrawn or changed before its handshake");

  a_checker_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_room)
  else $error("more than %0d writes outstanding for the checker", DEPTH);
`endif

endmodule
