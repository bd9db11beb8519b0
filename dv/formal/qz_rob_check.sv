// Reorder buffer per-ID order checker

module qz_rob_check #(
    parameter int AXI_ID_W = 6,
    parameter int META_W   = 8,
    parameter int DEPTH    = 256
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [AXI_ID_W-1:0] i_track_id,
    input logic                i_alloc_valid,
    input logic [AXI_ID_W-1:0] i_alloc_id,
    input logic [  META_W-1:0] i_alloc_meta,
    input logic                i_err_valid,
    input logic                i_err_ready,
    input logic [AXI_ID_W-1:0] i_err_id,
    input logic [  META_W-1:0] i_err_meta,
    input logic                i_line_valid,
    input logic [AXI_ID_W-1:0] i_line_id,
    input logic [  META_W-1:0] i_line_meta,
    input logic                i_line_decerr,
    input logic                i_line_pop
);

  localparam int PTR_W = $clog2(DEPTH);

  // Lines of the tracked ID in request order, with their DECERR flag
  logic [DEPTH-1:0][META_W:0] order_r;
  logic [PTR_W-1:0] head_r, tail_r;
  logic [PTR_W:0] count_r;
  logic checking_r;

  logic push_alloc, push_err, pop;
  logic bad_extra, bad_order, bad_full;
  logic [PTR_W:0] count_nxt;

  always_comb begin
    push_alloc = i_alloc_valid && i_alloc_id == i_track_id;
    push_err = i_err_valid && i_err_ready && i_err_id == i_track_id;
    pop = i_line_valid && i_line_pop && i_line_id == i_track_id;
    bad_extra = pop && count_r == '0;
    bad_order = pop && count_r != '0 && order_r[head_r] != {i_line_decerr, i_line_meta};
    bad_full = int'(count_r) + int'(push_alloc) + int'(push_err) > DEPTH;
    count_nxt = count_r + push_alloc + push_err - (pop && count_r != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      checking_r <= 1'b0;
    end else begin
      checking_r <= 1'b1;
      if (push_alloc) order_r[tail_r] <= {1'b0, i_alloc_meta};
      if (push_err) order_r[tail_r+PTR_W'(push_alloc)] <= {1'b1, i_err_meta};
      tail_r <= tail_r + PTR_W'(push_alloc) + PTR_W'(push_err);
      if (pop && count_r != '0) head_r <= head_r + 1'b1;
      count_r <= count_nxt;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && checking_r) begin
      assert (!bad_extra);
      assert (!bad_order);
      cover (pop && count_r > 1);
    end
  end
`else
  a_no_extra_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_extra)
  else $error("line of ID %0d returned with none outstanding", i_track_id);

  a_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_order)
  else $error("line of ID %0d out of request order", i_track_id);

  a_tracker_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_full)
  else $error("more than %0d lines of ID %0d outstanding for the checker", DEPTH, i_track_id);
`endif

endmodule
