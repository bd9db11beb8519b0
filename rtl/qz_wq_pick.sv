// Write-queue command picks

module qz_wq_pick
  import qz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entries
    input logic                      i_alloc_valid,
    input logic       [WQ_IDX_W-1:0] i_alloc_idx,
    input dram_addr_t [WQ_DEPTH-1:0] i_entry_addr,
    input logic       [WQ_DEPTH-1:0] i_valid,
    input logic       [WQ_DEPTH-1:0] i_issued,
    input logic       [WQ_DEPTH-1:0] i_complete,
    input logic       [WQ_DEPTH-1:0] i_busy,
    input logic       [WQ_DEPTH-1:0] i_needs_rmw,
    input logic       [WQ_DEPTH-1:0] i_row_hit,
    input logic       [WQ_DEPTH-1:0] i_aged,
    input logic       [WQ_DEPTH-1:0] i_fwd_pend,
    input logic       [WQ_DEPTH-1:0] i_blk_hit,
    input logic                      i_wr_cand_busy,

    // Bank table and direction
    input bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    input logic        [NUM_BANK_IDX-1:0] i_can_act,
    input logic        [NUM_BANK_IDX-1:0] i_can_pre,
    input logic        [NUM_BANK_IDX-1:0] i_can_rd,
    input logic        [NUM_BANK_IDX-1:0] i_can_wr,
    input logic        [NUM_BANK_IDX-1:0] i_bank_has_hit,
    input logic                           i_write_mode,

    // Candidates and takes
    output col_cand_t                o_wr_col_cand,
    input  logic                     i_wr_col_take,
    output col_cand_t                o_rmw_col_cand,
    input  logic                     i_rmw_col_take,
    output row_cand_t                o_wq_row_cand,
    input  logic                     i_wq_row_take,
    output logic                     o_wr_cand_valid,
    output logic      [WQ_IDX_W-1:0] o_wr_cand_idx,
    output logic      [WQ_IDX_W-1:0] o_rmw_cand_idx
);

  localparam int DEPTH = WQ_DEPTH;
  localparam int PICK_WR = 0;
  localparam int PICK_RMW = 1;
  localparam int PICK_ROW = 2;
  localparam int PICKS = 3;

  typedef logic [WQ_IDX_W-1:0] slot_t;

  // Index of a one-hot slot vector
  function automatic slot_t encode(input logic [DEPTH-1:0] vec);
    encode = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (vec[i]) encode |= slot_t'(i);
    end
  endfunction

  bank_idx_t [DEPTH-1:0]            bank;
  logic      [DEPTH-1:0]            bank_open;
  logic      [DEPTH-1:0]            hit_eff;
  logic      [DEPTH-1:0]            row_need;
  logic      [PICKS-1:0][DEPTH-1:0] pick_req;
  logic      [PICKS-1:0][DEPTH-1:0] pick_grant;
  slot_t                            wr_pick;
  slot_t                            rmw_pick;
  slot_t                            row_pick;
  col_cand_t                        wr_cand_r;
  col_cand_t                        wr_cand_nxt;
  col_cand_t                        rmw_cand_r;
  col_cand_t                        rmw_cand_nxt;
  row_cand_t                        row_cand_r;
  row_cand_t                        row_cand_nxt;
  logic      [DEPTH-1:0]            wr_sel_r;
  logic      [DEPTH-1:0]            wr_sel_nxt;
  logic      [DEPTH-1:0]            rmw_sel_r;
  logic      [DEPTH-1:0]            rmw_sel_nxt;
  logic      [DEPTH-1:0]            row_sel_r;
  logic      [DEPTH-1:0]            row_sel_nxt;

  // Derive the bank conditions of each entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      bank[e]      = {i_entry_addr[e].rank, i_entry_addr[e].bg, i_entry_addr[e].bank};
      bank_open[e] = i_bank_state[bank[e]].open;
      hit_eff[e]   = i_row_hit[e] && bank_open[e];
      row_need[e]  = i_valid[e] && !i_issued[e] && !hit_eff[e] && (i_complete[e] || i_needs_rmw[e]);
    end
  end

  // Eligibility of each pick; the registered candidate sits out one pick
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      pick_req[PICK_WR][e] = i_valid[e] && !i_issued[e] && i_complete[e] && !i_busy[e]
          && hit_eff[e] && i_can_wr[bank[e]] && !i_blk_hit[e] && !wr_sel_r[e];
      pick_req[PICK_RMW][e] = i_needs_rmw[e] && hit_eff[e] && i_can_rd[bank[e]] && !i_blk_hit[e]
          && !rmw_sel_r[e];
      pick_req[PICK_ROW][e] = row_need[e] && (i_needs_rmw[e] || i_write_mode)
          && (bank_open[e] ? i_can_pre[bank[e]] && (!i_bank_has_hit[bank[e]]
              || i_aged[e] || i_fwd_pend[e]) : i_can_act[bank[e]])
          && !row_sel_r[e];
    end
  end

  qz_age_matrix #(
      .ENTRIES(DEPTH),
      .PICKS  (PICKS)
  ) u_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_idx  (i_alloc_idx),
      .i_req        (pick_req),
      .o_grant      (pick_grant)
  );

  assign wr_pick  = encode(pick_grant[PICK_WR]);
  assign rmw_pick = encode(pick_grant[PICK_RMW]);
  assign row_pick = encode(pick_grant[PICK_ROW]);

  // Register the picks. The pick after a column command often finds nothing,
  // because that command still blocks every bank in the cycle of the pick; an
  // untaken candidate is then kept, so it can go a cycle later.
  always_comb begin
    wr_cand_nxt  = '0;
    rmw_cand_nxt = '0;
    row_cand_nxt = '0;
    wr_sel_nxt   = '0;
    rmw_sel_nxt  = '0;
    row_sel_nxt  = '0;
    if (o_wr_col_cand.valid && !i_wr_col_take) begin
      wr_cand_nxt = wr_cand_r;
      wr_sel_nxt  = wr_sel_r;
    end
    if (o_rmw_col_cand.valid && !i_rmw_col_take) begin
      rmw_cand_nxt = rmw_cand_r;
      rmw_sel_nxt  = rmw_sel_r;
    end
    if (o_wq_row_cand.valid && !i_wq_row_take) begin
      row_cand_nxt = row_cand_r;
      row_sel_nxt  = row_sel_r;
    end
    if (|pick_grant[PICK_WR]) begin
      wr_cand_nxt.valid = 1'b1;
      wr_cand_nxt.idx   = wr_pick;
      wr_cand_nxt.addr  = i_entry_addr[wr_pick];
      wr_sel_nxt        = pick_grant[PICK_WR];
    end
    if (|pick_grant[PICK_RMW]) begin
      rmw_cand_nxt.valid = 1'b1;
      rmw_cand_nxt.idx   = rmw_pick;
      rmw_cand_nxt.addr  = i_entry_addr[rmw_pick];
      rmw_sel_nxt        = pick_grant[PICK_RMW];
    end
    if (|pick_grant[PICK_ROW]) begin
      row_cand_nxt.valid = 1'b1;
      row_cand_nxt.cmd   = bank_open[row_pick] ? ROW_PRE : ROW_ACT;
      row_cand_nxt.idx   = row_pick;
      row_cand_nxt.addr  = i_entry_addr[row_pick];
      row_sel_nxt        = pick_grant[PICK_ROW];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_cand_r  <= '0;
      rmw_cand_r <= '0;
      row_cand_r <= '0;
      wr_sel_r   <= '0;
      rmw_sel_r  <= '0;
      row_sel_r  <= '0;
    end else begin
      wr_cand_r  <= wr_cand_nxt;
      rmw_cand_r <= rmw_cand_nxt;
      row_cand_r <= row_cand_nxt;
      wr_sel_r   <= wr_sel_nxt;
      rmw_sel_r  <= rmw_sel_nxt;
      row_sel_r  <= row_sel_nxt;
    end
  end

  // Hold back a candidate that changed since its pick, and give its urgency now
  // The bank state is looked up with the address held in the candidate, which
  // is the entry's own address while the entry is live. This keeps the
  // per-entry bank lookups off the path into the scheduler. The entry flags
  // are read through a one-hot copy of the index, because a binary index
  // fans out to every entry and made the candidate checks the longest part
  // of the path from the queues through the scheduler's row slot.
  logic wr_cand_open;
  logic rmw_cand_open;
  logic row_cand_open;
  logic row_cand_hit;
  logic wr_cand_ready;
  logic rmw_cand_ready;
  logic row_cand_ready;

  assign wr_cand_open = i_bank_state[{
    wr_cand_r.addr.rank, wr_cand_r.addr.bg, wr_cand_r.addr.bank
  }].open;
  assign rmw_cand_open = i_bank_state[{
    rmw_cand_r.addr.rank, rmw_cand_r.addr.bg, rmw_cand_r.addr.bank
  }].open;
  assign row_cand_open = i_bank_state[{
    row_cand_r.addr.rank, row_cand_r.addr.bg, row_cand_r.addr.bank
  }].open;
  assign row_cand_hit = |(row_sel_r & i_row_hit) && row_cand_open;

  // Check the candidate entries
  assign wr_cand_ready = |(wr_sel_r & i_valid & ~i_issued & i_row_hit & ~i_blk_hit);
  assign rmw_cand_ready = |(rmw_sel_r & i_needs_rmw & i_row_hit & ~i_blk_hit);
  assign row_cand_ready = |(row_sel_r & i_valid & ~i_issued & (i_complete | i_needs_rmw)
      & ({DEPTH{i_write_mode}} | i_needs_rmw));

  always_comb begin
    o_wr_col_cand = wr_cand_r;
    o_wr_col_cand.valid = wr_cand_ready && !i_wr_cand_busy && wr_cand_open;
    o_wr_col_cand.urgent = |(wr_sel_r & i_aged);
    o_rmw_col_cand = rmw_cand_r;
    o_rmw_col_cand.valid = rmw_cand_ready && rmw_cand_open;
    o_rmw_col_cand.urgent = |(rmw_sel_r & i_fwd_pend);
    o_wq_row_cand = row_cand_r;
    o_wq_row_cand.urgent = |(row_sel_r & (i_aged | i_fwd_pend));
    o_wq_row_cand.valid = row_cand_ready && !row_cand_hit
        && (row_cand_r.cmd == ROW_PRE) == row_cand_open;
  end

  assign o_wr_cand_valid = wr_cand_r.valid;
  assign o_wr_cand_idx   = wr_cand_r.idx;
  assign o_rmw_cand_idx  = rmw_cand_r.idx;

`ifndef SYNTHESIS
  // Candidates
  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_sel_r == (wr_cand_r.valid ? DEPTH'(1) << wr_cand_r.idx : '0)
          && rmw_sel_r == (rmw_cand_r.valid ? DEPTH'(1) << rmw_cand_r.idx : '0)
          && row_sel_r == (row_cand_r.valid ? DEPTH'(1) << row_cand_r.idx : '0))
  else $error("one-hot copy of a candidate index differs from the index");

  a_wr_cand_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_cand_r.valid |-> i_wr_cand_busy == i_busy[wr_cand_r.idx])
  else $error("busy check of the write candidate differs from the busy marks");

  a_wr_cand_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_cand_r.valid && i_valid[wr_cand_r.idx] |-> wr_cand_r.addr == i_entry_addr[wr_cand_r.idx])
  else $error("write candidate address differs from its entry");

  a_rmw_cand_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rmw_cand_r.valid && i_valid[rmw_cand_r.idx] |-> rmw_cand_r.addr == i_entry_addr[rmw_cand_r.idx])
  else $error("RMW candidate address differs from its entry");

  a_row_cand_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_cand_r.valid && i_valid[row_cand_r.idx] |-> row_cand_r.addr == i_entry_addr[row_cand_r.idx])
  else $error("row candidate address differs from its entry");
`endif

endmodule
