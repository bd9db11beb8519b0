// Recovery engine request and line-block checker

module qz_recovery_check
  import qz_pkg::*;
#(
    parameter int LIVE_MAX = 5
) (
    // Only the fields that the checks read are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_drain,
    input logic        i_rmw_req_valid,
    input iso_req_t    i_rmw_req,
    input logic        i_rmw_req_ready,
    input logic        i_host_req_valid,
    input iso_req_t    i_host_req,
    input logic        i_host_req_ready,
    input logic        i_scrub_req_valid,
    input iso_req_t    i_scrub_req,
    input logic        i_scrub_req_ready,
    input aux_col_t    i_rec_col,
    input logic        i_rec_col_take,
    input line_bcast_t i_blk,
    input line_bcast_t i_iso_done,
    input mark_set_t   i_mark_set
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int COUNT_W = $clog2(LIVE_MAX + 1);

  // Lines queued or running, oldest first, as the specification orders them
  dram_addr_t [LIVE_MAX-1:0] live_r, live_nxt;
  logic [COUNT_W-1:0] count_r, count_nxt;
  logic marked_r;
  logic checking_r;

  logic [2:0] take;
  dram_addr_t [2:0] take_addr;
  logic [2:0] take_new;
  logic done_bad;
  logic two_new;

  // Requests taken in this cycle, highest priority first
  always_comb begin
    take[0] = i_rmw_req_valid && i_rmw_req_ready;
    take[1] = i_host_req_valid && i_host_req_ready;
    take[2] = i_scrub_req_valid && i_scrub_req_ready && !i_drain;
    take_addr[0] = i_rmw_req.addr;
    take_addr[1] = i_host_req.addr;
    take_addr[2] = i_scrub_req.addr;
  end

  // Release the head, then queue each taken line that is neither live nor
  // taken by a higher port in this cycle; a line in its release cycle no
  // longer merges
  always_comb begin
    live_nxt = live_r;
    count_nxt = count_r;
    done_bad = 1'b0;
    take_new = '0;

    if (i_iso_done.valid) begin
      done_bad = count_r == '0 || i_iso_done.addr != live_r[0];
      if (count_r != '0) begin
        for (int k = 0; k < LIVE_MAX - 1; k++) live_nxt[k] = live_r[k+1];
        count_nxt = count_r - 1'b1;
      end
    end

    for (int p = 0; p < 3; p++) begin
      if (take[p]) begin
        take_new[p] = 1'b1;
        for (int k = 0; k < LIVE_MAX; k++) begin
          if (k < int'(count_nxt) && live_nxt[k] == take_addr[p]) take_new[p] = 1'b0;
        end
        for (int q = 0; q < p; q++) begin
          if (take[q] && take_addr[q] == take_addr[p]) take_new[p] = 1'b0;
        end
        if (take_new[p] && int'(count_nxt) < LIVE_MAX) begin
          live_nxt[count_nxt] = take_addr[p];
          count_nxt = count_nxt + 1'b1;
        end
      end
    end

    two_new = (take_new[0] && take_new[1]) || (take_new[0] && take_new[2]) || (take_new[1] && take_new[2]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      count_r <= '0;
      marked_r <= 1'b0;
      checking_r <= 1'b0;
    end else begin
      live_r <= live_nxt;
      count_r <= count_nxt;
      if (i_iso_done.valid) marked_r <= 1'b0;
      else if (i_mark_set.valid) marked_r <= 1'b1;
      checking_r <= 1'b1;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && checking_r) begin
      assert (!done_bad);
      assert (!two_new);
      assert (!i_iso_done.valid || !i_blk.valid);
      assert (!i_blk.valid || (count_r != '0 && i_blk.addr == live_r[0]));
      assert (!(i_rec_col.valid && i_rec_col_take) || (i_blk.valid && i_blk.addr == i_rec_col.addr));
      assert (!i_mark_set.valid || (!marked_r && i_blk.valid));
    end
  end
`else
  a_done_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !done_bad)
  else $error("isolation of line %h ended out of order or twice", i_iso_done.addr);

  a_one_new_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !two_new)
  else $error("two new isolation lines taken in one cycle");

  a_done_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iso_done.valid |-> !i_blk.valid)
  else $error("line block still high in the release cycle");

  a_blk_running_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking_r && i_blk.valid |-> count_r != '0 && i_blk.addr == live_r[0])
  else $error("line block on %h, not the running isolation", i_blk.addr);

  a_blk_covers_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_col.valid && i_rec_col_take |-> i_blk.valid && i_blk.addr == i_rec_col.addr)
  else $error("recovery column command on %h outside its line block", i_rec_col.addr);

  a_one_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking_r && i_mark_set.valid |-> !marked_r && i_blk.valid)
  else $error("second device mark in one isolation, or a mark outside one");
`endif

endmodule
