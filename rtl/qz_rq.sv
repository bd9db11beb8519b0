// Read queue

module qz_rq
  import qz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only the starvation cap is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t i_sched_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Insertion from the front end
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  rd_line_t i_rd_line,

    // Write-queue lookup
    output logic                      o_lookup_valid,
    output dram_addr_t                o_lookup_addr,
    input  logic                      i_lookup_hit,
    input  logic       [WQ_IDX_W-1:0] i_lookup_slot,

    // Forward from the write-data RAM
    input  logic       [WQ_DEPTH-1:0] i_fwd_ok,
    output logic                      o_fwd_req_valid,
    input  logic                      i_fwd_req_ready,
    output logic       [WQ_IDX_W-1:0] o_fwd_req_slot,
    output logic       [   TAG_W-1:0] o_fwd_req_tag,
    input  logic                      i_fwd_ret_valid,
    input  logic       [   TAG_W-1:0] i_fwd_ret_tag,
    input  logic                      i_fwd_ret_poison,
    input  line_data_t                i_fwd_ret_data,

    // Bank state and eligibility
    input bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    input logic        [NUM_BANK_IDX-1:0] i_can_act,
    input logic        [NUM_BANK_IDX-1:0] i_can_pre,
    input logic        [NUM_BANK_IDX-1:0] i_can_rd,
    input logic        [NUM_BANK_IDX-1:0] i_bank_has_hit,
    input logic                           i_row_bcast_valid,
    input row_issue_t                     i_row_bcast,

    // Candidates
    output col_cand_t o_rd_col_cand,
    input  logic      i_rd_col_take,
    output row_cand_t o_rd_row_cand,
    input  logic      i_rd_row_take,

    // Status
    output logic [NUM_BANK_IDX-1:0] o_hit_any,
    output logic [NUM_BANK_IDX-1:0] o_hit_multi,
    output logic [ QUEUE_CNT_W-1:0] o_dram_pending,
    output logic                    o_starved,
    output logic                    o_empty,

    // Decoded lines and read return
    input  logic      i_dec_valid,
    // Error details go to the log from the PHY interface, not from here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_line_t i_dec_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_ret_valid,
    output rd_ret_t   o_ret
);

  localparam int DEPTH = RQ_DEPTH;
  localparam int IDX_W = RQ_IDX_W;
  localparam int SKID_DEPTH = 4;
  localparam int SKID_PTR_W = $clog2(SKID_DEPTH);
  localparam int SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int PICK_COL = 0;
  localparam int PICK_ROW = 1;
  localparam int PICK_FWD = 2;
  localparam int PICKS = 3;

  typedef logic [IDX_W-1:0] idx_t;

  // Entry states
  typedef enum logic [2:0] {
    ST_FREE     = 3'd0,
    ST_WAIT_FWD = 3'd1,
    ST_FWD      = 3'd2,
    ST_DRAM     = 3'd3,
    ST_ISSUED   = 3'd4
  } state_e;

  typedef struct packed {
    logic             poison;
    logic [TAG_W-1:0] tag;
    line_data_t       data;
  } skid_t;

  // Entry storage
  state_e     [      DEPTH-1:0]               state_r;
  dram_addr_t [      DEPTH-1:0]               addr_r;
  logic       [      DEPTH-1:0][WQ_IDX_W-1:0] slot_r;
  logic       [      DEPTH-1:0]               retried_r;
  logic       [      DEPTH-1:0][   CAP_W-1:0] wait_r;
  logic       [      DEPTH-1:0]               urgent;
  logic       [      DEPTH-1:0]               row_hit;
  bank_idx_t  [      DEPTH-1:0]               bank_of;

  // Picks
  logic       [      PICKS-1:0][   DEPTH-1:0] pick_req;
  logic       [      PICKS-1:0][   DEPTH-1:0] pick_grant;
  idx_t                                       col_pick;
  idx_t                                       row_pick;
  idx_t                                       fwd_pick;
  col_cand_t                                  col_cand_r;
  row_cand_t                                  row_cand_r;

  // Forward request and skid buffer
  logic                                       fwd_req_valid_r;
  idx_t                                       fwd_req_tag_r;
  logic       [   WQ_IDX_W-1:0]               fwd_req_slot_r;
  logic                                       fwd_take;
  logic       [ SKID_CNT_W-1:0]               fwd_inflight_r;
  skid_t      [ SKID_DEPTH-1:0]               skid_r;
  logic       [ SKID_PTR_W-1:0]               skid_head_r;
  logic       [ SKID_PTR_W-1:0]               skid_tail_r;
  logic       [ SKID_CNT_W-1:0]               skid_count_r;
  logic                                       skid_push;
  logic                                       skid_pop;
  logic                                       fwd_room;

  // Returns
  logic                                       dec_host;
  logic                                       dec_retry;
  logic                                       dec_deliver;
  logic                                       insert;
  logic       [QUEUE_CNT_W-1:0]               dram_pending_r;
  logic                                       dram_inc;
  logic                                       dram_retry_inc;
  logic                                       dram_dec;

  assign insert = i_rd_valid && o_rd_ready;
  assign o_rd_ready = 1'b1;

  // Look every insertion up in the write queue
  assign o_lookup_valid = insert;
  assign o_lookup_addr = i_rd_line.addr;

  // Route decoded host lines
  assign dec_host = i_dec_valid && i_dec_line.src == SRC_HOST;
  assign dec_retry = dec_host && i_dec_line.verdict == VERDICT_UNCORR
      && !retried_r[idx_t'(i_dec_line.idx)];
  assign dec_deliver = dec_host && !dec_retry;

  // Row-hit bits
  qz_wq_row_hit #(
      .ENTRIES(DEPTH)
  ) u_row_hit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_entry_addr     (addr_r),
      .i_alloc_valid    (insert),
      .i_alloc_idx      (i_rd_line.tag),
      .i_alloc_addr     (i_rd_line.addr),
      .i_bank_state     (i_bank_state),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast      (i_row_bcast),
      .o_row_hit        (row_hit)
  );

  // Age order of entries
  qz_wq_age_matrix #(
      .ENTRIES(DEPTH),
      .PICKS  (PICKS)
  ) u_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(insert),
      .i_alloc_idx  (i_rd_line.tag),
      .i_req        (pick_req),
      .o_grant      (pick_grant)
  );

  // Form the requests of each pick
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      pick_req[PICK_COL][e] = state_r[e] == ST_DRAM && row_hit[e] && i_can_rd[bank_of[e]]
          && !(col_cand_r.valid && col_cand_r.idx == WQ_IDX_W'(e));
      pick_req[PICK_ROW][e] = state_r[e] == ST_DRAM && !row_hit[e]
          && !(row_cand_r.valid && row_cand_r.idx == WQ_IDX_W'(e))
          && (i_bank_state[bank_of[e]].open
              ? (i_can_pre[bank_of[e]] && (!i_bank_has_hit[bank_of[e]] || urgent[e]))
              : i_can_act[bank_of[e]]);
      pick_req[PICK_FWD][e] = state_r[e] == ST_WAIT_FWD && i_fwd_ok[slot_r[e]]
          && !(fwd_req_valid_r && fwd_req_tag_r == idx_t'(e));
    end
  end

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      bank_of[e] = {addr_r[e].rank, addr_r[e].bg, addr_r[e].bank};
      urgent[e]  = wait_r[e] > i_sched_cfg.starve_cap;
    end
  end

  // Encode the grants
  always_comb begin
    col_pick = '0;
    row_pick = '0;
    fwd_pick = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (pick_grant[PICK_COL][e]) col_pick = idx_t'(e);
      if (pick_grant[PICK_ROW][e]) row_pick = idx_t'(e);
      if (pick_grant[PICK_FWD][e]) fwd_pick = idx_t'(e);
    end
  end

  // Register the candidates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_cand_r <= '0;
      row_cand_r <= '0;
    end else begin
      col_cand_r.valid  <= |pick_req[PICK_COL];
      col_cand_r.idx    <= WQ_IDX_W'(col_pick);
      col_cand_r.addr   <= addr_r[col_pick];
      col_cand_r.urgent <= urgent[col_pick];
      row_cand_r.valid  <= |pick_req[PICK_ROW];
      row_cand_r.cmd    <= i_bank_state[bank_of[row_pick]].open ? ROW_PRE : ROW_ACT;
      row_cand_r.idx    <= WQ_IDX_W'(row_pick);
      row_cand_r.addr   <= addr_r[row_pick];
      row_cand_r.urgent <= urgent[row_pick];
    end
  end

  // Drop a candidate whose entry has left the DRAM state
  always_comb begin
    o_rd_col_cand = col_cand_r;
    o_rd_col_cand.valid = col_cand_r.valid && state_r[idx_t'(col_cand_r.idx)] == ST_DRAM;
    o_rd_row_cand = row_cand_r;
    o_rd_row_cand.valid = row_cand_r.valid && state_r[idx_t'(row_cand_r.idx)] == ST_DRAM;
  end

  // Keep room in the skid buffer for every forward in flight
  assign fwd_room = (SKID_CNT_W + 1)'(skid_count_r) + (SKID_CNT_W + 1)'(fwd_inflight_r)
      + (SKID_CNT_W + 1)'(fwd_req_valid_r) < (SKID_CNT_W + 1)'(SKID_DEPTH);
  assign fwd_take = fwd_req_valid_r && i_fwd_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_req_valid_r <= 1'b0;
      fwd_req_tag_r   <= '0;
      fwd_req_slot_r  <= '0;
    end else if (!fwd_req_valid_r || fwd_take) begin
      fwd_req_valid_r <= |pick_req[PICK_FWD] && fwd_room;
      fwd_req_tag_r   <= fwd_pick;
      fwd_req_slot_r  <= slot_r[fwd_pick];
    end
  end

  assign o_fwd_req_valid = fwd_req_valid_r;
  assign o_fwd_req_slot  = fwd_req_slot_r;
  assign o_fwd_req_tag   = fwd_req_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_inflight_r <= '0;
    end else begin
      fwd_inflight_r <= fwd_inflight_r + SKID_CNT_W'(fwd_take) - SKID_CNT_W'(i_fwd_ret_valid);
    end
  end

  // Buffer forwarded lines behind DRAM returns
  assign skid_push = i_fwd_ret_valid;
  assign skid_pop  = skid_count_r != '0 && !dec_deliver;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_head_r  <= '0;
      skid_tail_r  <= '0;
      skid_count_r <= '0;
    end else begin
      if (skid_push) skid_tail_r <= skid_tail_r + 1'b1;
      if (skid_pop) skid_head_r <= skid_head_r + 1'b1;
      skid_count_r <= skid_count_r + SKID_CNT_W'(skid_push) - SKID_CNT_W'(skid_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_push) begin
      skid_r[skid_tail_r].tag    <= i_fwd_ret_tag;
      skid_r[skid_tail_r].poison <= i_fwd_ret_poison;
      skid_r[skid_tail_r].data   <= i_fwd_ret_data;
    end
  end

  // Return DRAM lines first, forwarded lines in the free cycles
  always_comb begin
    o_ret_valid = dec_deliver || skid_pop;
    if (dec_deliver) begin
      o_ret.tag    = TAG_W'(i_dec_line.idx);
      o_ret.poison = i_dec_line.verdict == VERDICT_UNCORR
          || i_dec_line.verdict == VERDICT_POISON;
      o_ret.data   = i_dec_line.data;
    end else begin
      o_ret.tag    = skid_r[skid_head_r].tag;
      o_ret.poison = skid_r[skid_head_r].poison;
      o_ret.data   = skid_r[skid_head_r].data;
    end
  end

  // Advance entry states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= '{default: ST_FREE};
      retried_r <= '0;
      wait_r    <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (state_r[e] == ST_DRAM && wait_r[e] != '1) begin
          wait_r[e] <= wait_r[e] + 1'b1;
        end
      end

      if (insert) begin
        state_r[i_rd_line.tag]   <= i_lookup_hit ? ST_WAIT_FWD : ST_DRAM;
        retried_r[i_rd_line.tag] <= 1'b0;
        wait_r[i_rd_line.tag]    <= '0;
      end

      if (fwd_take) begin
        state_r[fwd_req_tag_r] <= ST_FWD;
      end

      if (i_rd_col_take) begin
        state_r[idx_t'(col_cand_r.idx)] <= ST_ISSUED;
      end

      if (dec_retry) begin
        state_r[idx_t'(i_dec_line.idx)]   <= ST_DRAM;
        retried_r[idx_t'(i_dec_line.idx)] <= 1'b1;
      end

      if (o_ret_valid) begin
        state_r[idx_t'(o_ret.tag)] <= ST_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (insert) begin
      addr_r[i_rd_line.tag] <= i_rd_line.addr;
      slot_r[i_rd_line.tag] <= i_lookup_slot;
    end
  end

  // Count DRAM-bound reads
  assign dram_inc = insert && !i_lookup_hit;
  assign dram_retry_inc = dec_retry;
  assign dram_dec = i_rd_col_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dram_pending_r <= '0;
    end else begin
      dram_pending_r <= dram_pending_r + QUEUE_CNT_W'(dram_inc) + QUEUE_CNT_W'(dram_retry_inc)
          - QUEUE_CNT_W'(dram_dec);
    end
  end

  // Summarize row hits per bank
  logic [DEPTH-1:0] pending_hit;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      pending_hit[e] = state_r[e] == ST_DRAM && row_hit[e];
    end
  end

  qz_wq_bank_hits #(
      .ENTRIES(DEPTH)
  ) u_bank_hits (
      .i_hit  (pending_hit),
      .i_bank (bank_of),
      .o_any  (o_hit_any),
      .o_multi(o_hit_multi)
  );

  // Report status
  always_comb begin
    o_starved = 1'b0;
    o_empty   = 1'b1;
    for (int e = 0; e < DEPTH; e++) begin
      o_starved = o_starved || (state_r[e] == ST_DRAM && urgent[e]);
      o_empty   = o_empty && state_r[e] == ST_FREE;
    end
  end

  assign o_dram_pending = dram_pending_r;

`ifndef SYNTHESIS
  // Insertion only into a free slot
  a_insert_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    insert |-> state_r[i_rd_line.tag] == ST_FREE)
  else $error("read inserted into a busy slot");

  // Takes only of valid candidates
  a_col_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_col_take |-> o_rd_col_cand.valid)
  else $error("column take without a candidate");

  a_row_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_row_take |-> o_rd_row_cand.valid)
  else $error("row take without a candidate");

  // Decoded host lines belong to issued entries
  a_dec_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_host |-> state_r[idx_t'(i_dec_line.idx)] == ST_ISSUED)
  else $error("decoded line for a read that was not issued");

  // Forwarded lines belong to forwarding entries
  a_fwd_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_ret_valid |-> state_r[i_fwd_ret_tag] == ST_FWD)
  else $error("forwarded line for an entry that did not ask");

  // Skid buffer never overflows
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_push |-> skid_count_r < SKID_CNT_W'(SKID_DEPTH) || skid_pop)
  else $error("forward skid buffer overflow");

  a_inflight_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_ret_valid |-> fwd_inflight_r != '0 || fwd_take)
  else $error("forward returned without a request");

  // Forward request held until taken
  a_fwd_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_req_valid_r && !i_fwd_req_ready |=> fwd_req_valid_r && $stable(
      fwd_req_tag_r
  ) && $stable(
      fwd_req_slot_r
  ))
  else $error("forward request dropped before its handshake");

  // DRAM count matches the entries
  a_dram_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> dram_pending_r == '0)
  else $error("DRAM read count left over in an empty queue");
`endif

endmodule
