// Recovery engine request and line-block checker

module qz_recovery_check
  import qz_pkg::*;
#(
    parameter int QUEUE_DEPTH = 4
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
    input logic        i_rmw_req_refused,
    input logic        i_host_req_refused,
    input logic        i_scrub_req_refused,
    input aux_col_t    i_rec_col,
    input logic        i_rec_col_take,
    input line_bcast_t i_blk,
    input line_bcast_t i_iso_done,
    input hard_bit_t   i_iso_bit,
    input mark_set_t   i_mark_set,
    input subch_events_t i_events
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Queued lines, oldest first, and the running isolation from its block
  dram_addr_t [QUEUE_DEPTH-1:0] queue_r, queue_nxt;
  logic [COUNT_W-1:0] count_r, count_nxt;
  logic run_valid_r, run_valid_nxt;
  dram_addr_t run_addr_r, run_addr_nxt;
  logic blk_prev_r;
  logic marked_r;
  logic checking_r;

  logic [2:0] take;
  dram_addr_t [2:0] take_addr;
  logic [2:0] take_uncorr;
  logic [2:0] refused;
  logic [2:0] match;
  logic [2:0] take_new;
  logic [2:0] dropped;
  logic start, start_bad, done_bad, blk_bad, two_new, refused_bad;
  logic hard_early, hard_bit_bad;

  // New lines that find one entry free, read only by the proof's covers
  /* verilator lint_off UNUSEDSIGNAL */
  logic last_refused, last_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requests taken in this cycle, highest priority first
  always_comb begin
    take[0] = i_rmw_req_valid && i_rmw_req_ready;
    take[1] = i_host_req_valid && i_host_req_ready;
    take[2] = i_scrub_req_valid && i_scrub_req_ready;
    take_addr[0] = i_rmw_req.addr;
    take_addr[1] = i_host_req.addr;
    take_addr[2] = i_scrub_req.addr;
    take_uncorr[0] = i_rmw_req.uncorr;
    take_uncorr[1] = i_host_req.uncorr;
    take_uncorr[2] = i_scrub_req.uncorr;
    refused[0] = i_rmw_req_refused;
    refused[1] = i_host_req_refused;
    refused[2] = i_scrub_req_refused;
  end

  // Release the running line, start the oldest queued one when its block
  // rises, then queue each taken line that matches neither the queue before
  // this cycle nor a running line that is not released in this cycle. Host
  // and scrub lines are dropped in drain, any line when the queue is full,
  // and a line without uncorr when only the last entry is free.
  always_comb begin
    queue_nxt = queue_r;
    count_nxt = count_r;
    run_valid_nxt = run_valid_r;
    run_addr_nxt = run_addr_r;
    take_new = '0;
    dropped = '0;
    match = '0;
    last_refused = 1'b0;
    last_taken = 1'b0;

    done_bad = i_iso_done.valid && !(run_valid_r && i_iso_done.addr == run_addr_r);
    if (i_iso_done.valid) run_valid_nxt = 1'b0;

    start = i_blk.valid && !blk_prev_r;
    start_bad = start && (count_r == '0 || i_blk.addr != queue_r[0]);
    if (start && count_r != '0) begin
      run_valid_nxt = 1'b1;
      run_addr_nxt = queue_r[0];
      for (int k = 0; k < QUEUE_DEPTH - 1; k++) queue_nxt[k] = queue_r[k+1];
      count_nxt = count_r - 1'b1;
    end
    blk_bad = i_blk.valid && !start && !(run_valid_r && i_blk.addr == run_addr_r);

    for (int p = 0; p < 3; p++) begin
      match[p] = run_valid_nxt && take_addr[p] == run_addr_nxt;
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (k < int'(count_r) && queue_r[k] == take_addr[p]) match[p] = 1'b1;
      end
    end
    for (int p = 0; p < 3; p++) begin
      if (take[p] && !match[p]) begin
        take_new[p] = 1'b1;
        if (int'(count_nxt) == QUEUE_DEPTH - 1 && !(i_drain && p != 0)) begin
          last_refused = !take_uncorr[p];
          last_taken = take_uncorr[p];
        end
        if ((int'(count_nxt) < QUEUE_DEPTH - 1 || (int'(count_nxt) == QUEUE_DEPTH - 1 && take_uncorr[p])) &&
            !(i_drain && p != 0)) begin
          queue_nxt[count_nxt] = take_addr[p];
          count_nxt = count_nxt + 1'b1;
        end else begin
          dropped[p] = 1'b1;
        end
      end
    end

    two_new = (take_new[0] && take_new[1]) || (take_new[0] && take_new[2]) || (take_new[1] && take_new[2]);
    refused_bad = refused != dropped;

    // The hard-fault event steps with the end of its isolation, and a nonzero
    // column comes only with a hard single-bit result
    hard_early = i_events.hard_bit && !i_iso_done.valid;
    hard_bit_bad = i_iso_done.valid && i_iso_bit.column != '0 && !i_events.hard_bit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
      count_r <= '0;
      run_valid_r <= 1'b0;
      run_addr_r <= '0;
      blk_prev_r <= 1'b0;
      marked_r <= 1'b0;
      checking_r <= 1'b0;
    end else begin
      queue_r <= queue_nxt;
      count_r <= count_nxt;
      run_valid_r <= run_valid_nxt;
      run_addr_r <= run_addr_nxt;
      blk_prev_r <= i_blk.valid;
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
      assert (!refused_bad);
      assert (!hard_early);
      assert (!hard_bit_bad);
      assert (!i_iso_done.valid || !i_blk.valid);
      assert (!start_bad);
      assert (!blk_bad);
      assert (!(i_rec_col.valid && i_rec_col_take) || (i_blk.valid && i_blk.addr == i_rec_col.addr));
      assert (!i_mark_set.valid || (!marked_r && i_blk.valid));
      cover (i_iso_done.valid);
      cover (last_refused);
      cover (last_taken);
    end
  end
`else
  a_done_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !done_bad)
  else $error("isolation of line %h ended without running", i_iso_done.addr);

  a_one_new_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !two_new)
  else $error("two new isolation lines taken in one cycle");

  a_refused_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !refused_bad)
  else $error("refused %b with lines dropped %b", refused, dropped);

  a_hard_event_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hard_early)
  else $error("hard-fault event outside the release cycle");

  a_hard_event_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hard_bit_bad)
  else $error("hard-bit column %h at a release without the hard-fault event", i_iso_bit.column);

  a_done_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iso_done.valid |-> !i_blk.valid)
  else $error("line block still high in the release cycle");

  a_start_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !start_bad)
  else $error("isolation of line %h started out of request order", i_blk.addr);

  a_blk_running_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !blk_bad)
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
