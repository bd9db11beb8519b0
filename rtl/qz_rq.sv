// Read queue

module qz_rq
  import qz_pkg::*;
#(
    parameter int SKID_DEPTH = 2,
    parameter int NUM_RANKS  = 2
) (
    input logic       i_clk,
    input logic       i_rst_n,
    // Only the starvation cap is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t i_sched_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Line reads from the front end
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  rd_line_t i_rd_line,

    // Lookup in the write queue
    output logic                      o_lookup_valid,
    output dram_addr_t                o_lookup_addr,
    input  logic                      i_lookup_hit,
    input  logic       [WQ_IDX_W-1:0] i_lookup_slot,

    // Forwards from the write queue
    input  logic       [WQ_DEPTH-1:0] i_fwd_ok,
    output logic                      o_fwd_req_valid,
    input  logic                      i_fwd_req_ready,
    output logic       [WQ_IDX_W-1:0] o_fwd_req_slot,
    output logic       [   TAG_W-1:0] o_fwd_req_tag,
    input  logic                      i_fwd_ret_valid,
    input  logic       [   TAG_W-1:0] i_fwd_ret_tag,
    input  logic                      i_fwd_ret_poison,
    input  line_data_t                i_fwd_ret_data,

    // Bank table and row commands
    input bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    input logic        [NUM_BANK_IDX-1:0] i_can_act,
    input logic        [NUM_BANK_IDX-1:0] i_can_pre,
    input logic        [NUM_BANK_IDX-1:0] i_can_rd,
    input logic        [NUM_BANK_IDX-1:0] i_bank_has_hit,
    input logic                           i_row_bcast_valid,
    input row_issue_t                     i_row_bcast,

    // Candidates and takes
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
    output logic [   NUM_RANKS-1:0] o_rank_pending,

    // Decoded lines and the read return
    input  logic      i_dec_valid,
    // Error location fields are for the error log
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_line_t i_dec_line,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_ret_valid,
    output rd_ret_t   o_ret,

    // Isolations and drain mode
    input  logic        i_iso_busy,
    output logic        o_iso_req_valid,
    input  logic        i_iso_req_ready,
    input  logic        i_iso_req_refused,
    output iso_req_t    o_iso_req,
    input  line_bcast_t i_iso_done,
    input  hard_bit_t   i_iso_bit,
    input  line_bcast_t i_wr_issue,
    input  mark_set_t   i_mark_set,
    input  line_bcast_t i_blk,
    input  logic        i_drain
);

  localparam int DEPTH = RQ_DEPTH;
  localparam int IDX_W = RQ_IDX_W;
  localparam int SKID_W = TAG_W + 1 + LINE_BITS;
  localparam int HELD_W = $clog2(SKID_DEPTH + 1);
  localparam logic [HELD_W-1:0] SKID_FULL = HELD_W'(SKID_DEPTH);
  localparam int PICK_COL = 0;
  localparam int PICK_ROW = 1;
  localparam int PICK_FWD = 2;
  localparam int PICKS = 3;
  // A read waits at most twice after uncorrectable pairs and unreleased
  // verified corrections together
  localparam int WAITS_W = 2;
  localparam logic [WAITS_W-1:0] MAX_WAITS = 2'd2;

  typedef logic [IDX_W-1:0] tag_t;
  typedef logic [WQ_IDX_W-1:0] slot_t;
  typedef logic [CAP_W-1:0] wait_t;

  // Index of a one-hot entry vector
  function automatic tag_t encode(input logic [DEPTH-1:0] vec);
    encode = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (vec[i]) encode |= tag_t'(i);
    end
  endfunction

  // Entry state
  logic       [      DEPTH-1:0]            valid_r;
  logic       [      DEPTH-1:0]            valid_nxt;
  logic       [      DEPTH-1:0]            fwd_r;
  logic       [      DEPTH-1:0]            fwd_nxt;
  logic       [      DEPTH-1:0]            fwd_sent_r;
  logic       [      DEPTH-1:0]            fwd_sent_nxt;
  logic       [      DEPTH-1:0]            pending_r;
  logic       [      DEPTH-1:0]            pending_nxt;
  logic       [      DEPTH-1:0]            retried_r;
  logic       [      DEPTH-1:0]            retried_nxt;
  logic       [      DEPTH-1:0]            waiting_r;
  logic       [      DEPTH-1:0]            waiting_nxt;
  logic       [      DEPTH-1:0]            verified_r;
  logic       [      DEPTH-1:0]            verified_nxt;
  logic       [      DEPTH-1:0]            blk_hit_r;
  logic       [      DEPTH-1:0]            release_hit;
  logic       [      DEPTH-1:0]            line_hit;
  logic       [      DEPTH-1:0]            wr_issue_hit;
  logic       [    WAITS_W-1:0]            waits_r            [DEPTH];
  logic       [    WAITS_W-1:0]            waits_nxt          [DEPTH];
  wait_t                                   wait_r             [DEPTH];
  wait_t                                   wait_nxt           [DEPTH];
  slot_t                                   fwd_slot_r         [DEPTH];
  dram_addr_t [      DEPTH-1:0]            addr_r;

  // Per-entry conditions
  bank_idx_t  [      DEPTH-1:0]            bank;
  logic       [      DEPTH-1:0]            bank_open;
  logic       [      DEPTH-1:0]            row_hit;
  logic       [      DEPTH-1:0]            hit_eff;
  logic       [      DEPTH-1:0]            urgent;
  logic       [      DEPTH-1:0]            urgent_r;
  logic       [      DEPTH-1:0]            hit_pending;

  // Insertion
  logic                                    insert;
  tag_t                                    insert_tag;

  // Picks and candidates
  logic       [      PICKS-1:0][DEPTH-1:0] pick_req;
  logic       [      PICKS-1:0][DEPTH-1:0] pick_grant;
  tag_t                                    fwd_pick;
  logic                                    col_valid;
  tag_t                                    col_idx;
  dram_addr_t                              col_addr;
  logic                                    col_urgent;
  logic       [      DEPTH-1:0]            col_sel_r;
  logic                                    row_valid;
  tag_t                                    row_idx;
  dram_addr_t                              row_addr;
  logic                                    row_urgent;
  logic                                    row_pre;
  logic       [      DEPTH-1:0]            row_sel_r;

  // Forward requests and their skid buffer
  logic                                    req_valid_r;
  slot_t                                   req_slot_r;
  tag_t                                    req_tag_r;
  logic                                    req_free;
  logic                                    fwd_load;
  logic       [     HELD_W-1:0]            held_r;
  logic                                    skid_full;
  logic                                    skid_valid;
  logic       [     SKID_W-1:0]            skid_head;
  logic                                    skid_pop;
  tag_t                                    skid_tag;
  logic                                    skid_poison;
  line_data_t                              skid_data;

  // Read return
  logic                                    dec_host;
  tag_t                                    dec_tag;
  logic                                    dec_bad;
  logic                                    dec_retry;
  logic                                    dec_uncorr;
  logic                                    dec_pair;
  logic                                    dec_verified;
  logic                                    dec_at_max;
  logic                                    dec_normal_corr;
  logic                                    dec_provisional;
  hard_bit_t                               dec_bit;
  logic                                    dec_bit_match;
  logic                                    dec_recheck;
  logic                                    dec_recheck_wait;
  logic                                    dec_pair_ask;
  logic                                    dec_pair_wait;
  logic                                    dec_counted;
  logic                                    dec_wait;
  logic                                    dec_again;
  logic                                    dec_again_verified;
  logic                                    dec_refused;
  logic                                    dec_ask;
  logic                                    dec_deliver;
  logic                                    ret_valid_nxt;
  rd_ret_t                                 ret_nxt;
  logic                                    ret_valid_r;
  rd_ret_t                                 ret_r;

  // Isolation requests
  logic                                    iso_req_free;
  iso_req_t                                iso_line;
  logic                                    iso_load;

  // Status
  logic       [QUEUE_CNT_W-1:0]            dram_pending_r;
  logic                                    starved_r;

  // The reorder buffer hands out a tag only when its slot is free
  assign o_rd_ready     = i_rst_n;
  assign insert         = i_rd_valid && o_rd_ready;
  assign insert_tag     = i_rd_line.tag;
  assign o_lookup_valid = insert;
  assign o_lookup_addr  = i_rd_line.addr;

  // Derive per-entry conditions
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      bank[e]        = {addr_r[e].rank, addr_r[e].bg, addr_r[e].bank};
      bank_open[e]   = i_bank_state[bank[e]].open;
      hit_eff[e]     = row_hit[e] && bank_open[e];
      hit_pending[e] = pending_r[e] && hit_eff[e];
    end
  end

  qz_blk_hit #(
      .ENTRIES(DEPTH)
  ) u_blk_hit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_entry_addr (addr_r),
      .i_alloc_valid(insert),
      .i_alloc_idx  (insert_tag),
      .i_alloc_addr (i_rd_line.addr),
      .i_blk        (i_blk),
      .o_blk_hit    (blk_hit_r)
  );

  qz_row_hit #(
      .ENTRIES(DEPTH)
  ) u_row_hit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_entry_addr     (addr_r),
      .i_alloc_valid    (insert),
      .i_alloc_idx      (insert_tag),
      .i_alloc_addr     (i_rd_line.addr),
      .i_bank_state     (i_bank_state),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast      (i_row_bcast),
      .o_row_hit        (row_hit)
  );

  // Eligibility of each pick; the registered candidate sits out one pick
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      pick_req[PICK_COL][e] = hit_pending[e] && i_can_rd[bank[e]] && !blk_hit_r[e] && !i_drain
          && !col_sel_r[e];
      pick_req[PICK_ROW][e] = pending_r[e] && !hit_eff[e] && !i_drain
          && (bank_open[e] ? i_can_pre[bank[e]] && (!i_bank_has_hit[bank[e]] || urgent[e])
              : i_can_act[bank[e]])
          && !row_sel_r[e];
      pick_req[PICK_FWD][e] = valid_r[e] && fwd_r[e] && !fwd_sent_r[e] && i_fwd_ok[fwd_slot_r[e]];
    end
  end

  qz_age_matrix #(
      .ENTRIES(DEPTH),
      .PICKS  (PICKS)
  ) u_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(insert),
      .i_alloc_idx  (insert_tag),
      .i_req        (pick_req),
      .o_grant      (pick_grant)
  );

  assign fwd_pick = encode(pick_grant[PICK_FWD]);

  // Register the DRAM picks and check them again in the next cycle
  qz_queue_cand #(
      .ENTRIES(DEPTH),
      .ROW    (1'b0),
      .HOT_IDX(1'b1)
  ) u_col_cand (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant          (pick_grant[PICK_COL]),
      .i_any            (|pick_req[PICK_COL]),
      .i_entry_addr     (addr_r),
      .i_entry_open     (bank_open),
      .i_entry_live     (pending_r),
      .i_ready          (pending_r & row_hit & ~blk_hit_r),
      .i_urgent         (urgent),
      .i_row_hit        (row_hit),
      .i_enable         (!i_drain),
      .i_bank_state     (i_bank_state),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast      (i_row_bcast),
      .i_take           (i_rd_col_take),
      .o_valid          (col_valid),
      .o_idx            (col_idx),
      .o_addr           (col_addr),
      .o_urgent         (col_urgent),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_open_at_pick   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_sel            (col_sel_r)
  );

  qz_queue_cand #(
      .ENTRIES(DEPTH),
      .ROW    (1'b1),
      .HOT_IDX(1'b1)
  ) u_row_cand (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant          (pick_grant[PICK_ROW]),
      .i_any            (|pick_req[PICK_ROW]),
      .i_entry_addr     (addr_r),
      .i_entry_open     (bank_open),
      .i_entry_live     (pending_r),
      .i_ready          (pending_r),
      .i_urgent         (urgent),
      .i_row_hit        (row_hit),
      .i_enable         (!i_drain),
      .i_bank_state     (i_bank_state),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast      (i_row_bcast),
      .i_take           (i_rd_row_take),
      .o_valid          (row_valid),
      .o_idx            (row_idx),
      .o_addr           (row_addr),
      .o_urgent         (row_urgent),
      .o_open_at_pick   (row_pre),
      .o_sel            (row_sel_r)
  );

  always_comb begin
    o_rd_col_cand        = '0;
    o_rd_col_cand.valid  = col_valid;
    o_rd_col_cand.idx    = col_idx;
    o_rd_col_cand.addr   = col_addr;
    o_rd_col_cand.urgent = col_urgent;
    o_rd_row_cand        = '0;
    o_rd_row_cand.valid  = row_valid;
    o_rd_row_cand.cmd    = row_pre ? ROW_PRE : ROW_ACT;
    o_rd_row_cand.idx    = row_idx;
    o_rd_row_cand.addr   = row_addr;
    o_rd_row_cand.urgent = row_urgent;
  end

  // Treat a forwarded line that holds the poison signature as poison, as the
  // decoder does for the same line read from DRAM
  logic fwd_ret_poison;

  assign fwd_ret_poison = i_fwd_ret_poison || i_fwd_ret_data == qz_ecc_pkg::ECC_POISON_WORDS;

  // Load a forward request only with a skid place held for its line
  assign req_free = !req_valid_r || i_fwd_req_ready;
  assign fwd_load = req_free && (|pick_grant[PICK_FWD]) && (held_r != SKID_FULL || skid_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      held_r      <= '0;
    end else begin
      if (req_free) begin
        req_valid_r <= fwd_load;
      end
      held_r <= held_r + HELD_W'(fwd_load) - HELD_W'(skid_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_load) begin
      req_slot_r <= fwd_slot_r[fwd_pick];
      req_tag_r  <= fwd_pick;
    end
  end

  assign o_fwd_req_valid = req_valid_r;
  assign o_fwd_req_slot  = req_slot_r;
  assign o_fwd_req_tag   = req_tag_r;

  qz_fe_fifo #(
      .WIDTH(SKID_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_fwd_ret_valid),
      .i_data ({i_fwd_ret_tag, fwd_ret_poison, i_fwd_ret_data}),
      .o_full (skid_full),
      .i_pop  (skid_pop),
      .o_valid(skid_valid),
      .o_data (skid_head)
  );

  assign {skid_tag, skid_poison, skid_data} = skid_head;

  // Retry a first uncorrectable line
  assign dec_host = i_dec_valid && i_dec_line.src == SRC_HOST;
  assign dec_tag = i_dec_line.idx;
  assign dec_uncorr = i_dec_line.verdict == VERDICT_UNCORR;
  assign dec_bad = dec_uncorr || i_dec_line.verdict == VERDICT_POISON;
  assign dec_retry = dec_host && dec_uncorr && !retried_r[dec_tag];
  assign dec_pair = dec_host && dec_uncorr && retried_r[dec_tag];
  assign dec_verified = verified_r[dec_tag];
  assign dec_at_max = waits_r[dec_tag] == MAX_WAITS;

  // Hold a first provisional correction until an isolation of its line ends.
  // A verified correction away from the entry's hard bit is new and waits
  // again, and so does a pair while an isolation runs or the register is busy;
  // these waits count, and a third returns poison instead.
  assign dec_normal_corr = dec_host && i_dec_line.verdict == VERDICT_CORRECTED
      && !i_dec_line.erasure;
  assign dec_bit = '{beat: i_dec_line.err_beat, column: i_dec_line.err_syndrome};
  assign dec_provisional = dec_normal_corr && !dec_verified;
  assign dec_recheck = dec_normal_corr && dec_verified && !dec_bit_match;
  assign dec_recheck_wait = dec_recheck && !dec_at_max;
  assign dec_pair_ask = dec_pair && !dec_verified;
  assign dec_pair_wait = dec_pair_ask && !dec_at_max && (i_iso_busy || !iso_req_free);
  assign dec_counted = dec_recheck_wait || dec_pair_wait;
  assign dec_wait = dec_provisional || dec_counted;
  assign dec_ask = dec_provisional || dec_recheck_wait || dec_pair_ask;
  assign dec_deliver = dec_host && !dec_retry && !dec_wait;

  // Load the request register only when it is free; a refused read still
  // waits. A free register may take any host line's address, valid or not.
  assign iso_load = dec_ask && iso_req_free;
  assign iso_line = '{addr: addr_r[dec_tag], src: ISO_SRC_HOST, uncorr: dec_uncorr};
  assign dec_refused = !iso_req_free;

  // Forget the hard bit of entries whose line a WR rewrites or a block names
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      wr_issue_hit[e] = i_wr_issue.valid && addr_r[e] == i_wr_issue.addr;
    end
  end

  // Release waiting entries on their own line's end, a mark of their rank, or
  // any end once refused; a wait that starts in the cycle of such an event
  // would miss it, so the entry is read again at once
  qz_iso_wait #(
      .ENTRIES(DEPTH)
  ) u_iso_wait (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_entry_addr    (addr_r),
      .i_waiting       (waiting_r),
      .i_leave         ('0),
      .i_wait          (dec_wait),
      .i_wait_idx      (dec_tag),
      .i_wait_refused  (dec_refused),
      .i_req_load      (iso_load),
      .i_req_valid     (o_iso_req_valid),
      .i_req_ready     (i_iso_req_ready),
      .i_req_refused   (i_iso_req_refused),
      .i_iso_busy      (i_iso_busy),
      .i_iso_done      (i_iso_done),
      .i_iso_bit       (i_iso_bit),
      .i_mark_set      (i_mark_set),
      .i_forget        (blk_hit_r | wr_issue_hit),
      .i_wait_bit      (dec_bit),
      .o_release       (release_hit),
      .o_line_hit      (line_hit),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_refused       (),
      .o_owner         (),
      .o_owner_valid   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_again         (dec_again),
      .o_again_verified(dec_again_verified),
      .o_wait_bit_match(dec_bit_match)
  );

  qz_iso_req_reg u_iso_req (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (iso_load),
      .i_capture(dec_host),
      .i_req    (iso_line),
      .o_free   (iso_req_free),
      .o_valid  (o_iso_req_valid),
      .i_ready  (i_iso_req_ready),
      .o_req    (o_iso_req)
  );

  // Return the rest, with poison when still bad

  // DRAM lines have the return port; forwards fill the cycles between them.
  // A host line that is read again or waits still holds the port for its
  // cycle, which keeps the entry lookups of the verdict off the forward load.
  assign skid_pop      = skid_valid && !dec_host;
  assign ret_valid_nxt = dec_deliver || skid_pop;

  always_comb begin
    if (dec_host) begin
      ret_nxt.tag    = dec_tag;
      ret_nxt.poison = dec_bad || dec_recheck;
      ret_nxt.data   = i_dec_line.data;
    end else begin
      ret_nxt.tag    = skid_tag;
      ret_nxt.poison = skid_poison;
      ret_nxt.data   = skid_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= ret_valid_nxt;
    end
  end

  // Load the return line on an early enable. The verdict only decides
  // whether it is valid.
  always_ff @(posedge i_clk) begin
    if (dec_host || skid_valid) begin
      ret_r <= ret_nxt;
    end
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret       = ret_r;

  // Next entry state
  always_comb begin
    valid_nxt    = valid_r;
    fwd_nxt      = fwd_r;
    fwd_sent_nxt = fwd_sent_r;
    pending_nxt  = pending_r;
    retried_nxt  = retried_r;
    waiting_nxt  = waiting_r;
    verified_nxt = verified_r;
    for (int e = 0; e < DEPTH; e++) begin
      waits_nxt[e] = waits_r[e];
      wait_nxt[e]  = wait_r[e];
      if (valid_r[e] && !(&wait_r[e])) begin
        wait_nxt[e] = wait_r[e] + 1'b1;
      end
    end

    // Free an entry as its line goes out
    if (ret_valid_nxt) begin
      valid_nxt[ret_nxt.tag] = 1'b0;
    end

    if (insert) begin
      valid_nxt[insert_tag]    = 1'b1;
      fwd_nxt[insert_tag]      = i_lookup_hit;
      fwd_sent_nxt[insert_tag] = 1'b0;
      pending_nxt[insert_tag]  = !i_lookup_hit;
      retried_nxt[insert_tag]  = 1'b0;
      waiting_nxt[insert_tag]  = 1'b0;
      verified_nxt[insert_tag] = 1'b0;
      waits_nxt[insert_tag]    = '0;
      wait_nxt[insert_tag]     = '0;
    end

    if (i_rd_col_take) begin
      pending_nxt &= ~col_sel_r;
    end

    if (dec_retry) begin
      pending_nxt[dec_tag] = 1'b1;
      retried_nxt[dec_tag] = 1'b1;
    end

    // Make released entries first reads, and verify those of the ending line
    pending_nxt |= release_hit;
    retried_nxt &= ~release_hit;
    verified_nxt |= release_hit & line_hit;
    waiting_nxt &= ~release_hit;

    if (dec_wait) begin
      if (dec_counted) begin
        waits_nxt[dec_tag] = waits_r[dec_tag] + 1'b1;
      end
      // A new wait forgets an earlier verification, because only an end of
      // its line within this wait may release a correction
      verified_nxt[dec_tag] = dec_again && dec_again_verified;
      if (dec_again) begin
        pending_nxt[dec_tag] = 1'b1;
        retried_nxt[dec_tag] = 1'b0;
      end else begin
        waiting_nxt[dec_tag] = 1'b1;
      end
    end

    if (fwd_load) begin
      fwd_sent_nxt[fwd_pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      fwd_r      <= '0;
      fwd_sent_r <= '0;
      pending_r  <= '0;
      retried_r  <= '0;
      waiting_r  <= '0;
      verified_r <= '0;
      for (int e = 0; e < DEPTH; e++) begin
        wait_r[e]  <= '0;
        waits_r[e] <= '0;
      end
    end else begin
      valid_r    <= valid_nxt;
      fwd_r      <= fwd_nxt;
      fwd_sent_r <= fwd_sent_nxt;
      pending_r  <= pending_nxt;
      retried_r  <= retried_nxt;
      waiting_r  <= waiting_nxt;
      verified_r <= verified_nxt;
      wait_r     <= wait_nxt;
      waits_r    <= waits_nxt;
    end
  end

  // Register each entry's urgency from its next wait count, which keeps the
  // comparison with the cap off the picks. STARVE_CAP is locked while
  // CTRL.ENABLE is 1, and a write while it is 0 takes effect one cycle later
  // than a comparison with the current wait would give.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      urgent_r <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        urgent_r[e] <= wait_nxt[e] > i_sched_cfg.starve_cap;
      end
    end
  end

  assign urgent = urgent_r;

  // Address and forward slot are written on insertion
  always_ff @(posedge i_clk) begin
    if (insert) begin
      addr_r[insert_tag]     <= i_rd_line.addr;
      fwd_slot_r[insert_tag] <= i_lookup_slot;
    end
  end

  // Count DRAM-bound entries; waiting ones are not DRAM-bound
  logic [QUEUE_CNT_W-1:0] released;
  logic [QUEUE_CNT_W-1:0] pending_base;
  logic [QUEUE_CNT_W-1:0] pending_up;
  logic [QUEUE_CNT_W-1:0] pending_down;
  logic [QUEUE_CNT_W-1:0] pending_nxt_count;
  logic                   dec_reread;
  logic                   step_up;
  logic                   step_down;

  always_comb begin
    released = '0;
    for (int e = 0; e < DEPTH; e++) begin
      released += QUEUE_CNT_W'(release_hit[e]);
    end
  end

  // Sum the early terms apart from the verdict and the take
  assign pending_base = dram_pending_r + QUEUE_CNT_W'(insert && !i_lookup_hit) + released;
  assign dec_reread   = dec_retry || dec_again;

  // Step the sum by one either way
  always_comb begin
    logic carry_up;
    logic borrow;
    carry_up = 1'b1;
    borrow   = 1'b1;
    for (int i = 0; i < QUEUE_CNT_W; i++) begin
      pending_up[i]   = pending_base[i] ^ carry_up;
      pending_down[i] = pending_base[i] ^ borrow;
      carry_up        = carry_up && pending_base[i];
      borrow          = borrow && !pending_base[i];
    end
  end

  // Select the count by the verdict and the take last, because both arrive
  // late. The steps are bit logic and the select is an AND-OR, which leaves
  // synthesis no adder to share under the select with both signals inside it.
  assign step_up = dec_reread && !i_rd_col_take;
  assign step_down = !dec_reread && i_rd_col_take;
  assign pending_nxt_count = {QUEUE_CNT_W{step_up}} & pending_up
      | {QUEUE_CNT_W{step_down}} & pending_down
      | {QUEUE_CNT_W{!step_up && !step_down}} & pending_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dram_pending_r <= '0;
      starved_r      <= 1'b0;
    end else begin
      dram_pending_r <= pending_nxt_count;
      starved_r      <= |(pending_r & urgent);
    end
  end

  // Count the entries of each rank from insert to return; the verdict decides
  // a DRAM line's return late
  logic [RANK_W-1:0] skid_rank;

  assign skid_rank = addr_r[skid_tag].rank;

  qz_rank_count #(
      .NUM_RANKS(NUM_RANKS),
      .ENTRIES  (DEPTH)
  ) u_rank_count (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_insert     (insert),
      .i_insert_rank(i_rd_line.addr.rank),
      .i_free       (skid_pop),
      .i_free_rank  (skid_rank),
      .i_late_free  (dec_deliver),
      .i_late_rank  (i_dec_line.rank),
      .i_entry_valid(valid_r),
      .i_entry_addr (addr_r),
      .o_pending    (o_rank_pending)
  );
  assign o_dram_pending = dram_pending_r;
  assign o_starved      = starved_r;
  assign o_empty        = !(|valid_r) && !ret_valid_r;

  qz_bank_hits #(
      .ENTRIES(DEPTH)
  ) u_bank_hits (
      .i_hit  (hit_pending),
      .i_bank (bank),
      .o_any  (o_hit_any),
      .o_multi(o_hit_multi)
  );

`ifndef SYNTHESIS
  // Handshakes
  a_insert_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert |-> !valid_r[insert_tag])
  else $error("read inserted into a busy slot");

  a_fwd_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fwd_req_valid && !i_fwd_req_ready |=> o_fwd_req_valid
          && $stable(
      o_fwd_req_slot
  ) && $stable(
      o_fwd_req_tag
  ))
  else $error("forward request changed before it was accepted");

  a_col_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_col_take |-> o_rd_col_cand.valid)
  else $error("RD take without a pending candidate");

  a_row_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_row_take |-> o_rd_row_cand.valid)
  else $error("row take without a candidate");

  // Skid buffer
  a_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_ret_valid |-> !skid_full)
  else $error("forward return into a full skid buffer");

  a_skid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= SKID_FULL)
  else $error("more forwards in flight than skid places");

  a_fwd_req_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fwd_req_valid |-> valid_r[o_fwd_req_tag] && fwd_r[o_fwd_req_tag]
          && o_fwd_req_slot == fwd_slot_r[o_fwd_req_tag])
  else $error("forward request for another entry's slot");

  // Returns reach entries that wait for them
  a_fwd_ret_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_ret_valid |-> valid_r[i_fwd_ret_tag] && fwd_r[i_fwd_ret_tag]
          && fwd_sent_r[i_fwd_ret_tag])
  else $error("forward return for an entry that did not request it");

  a_dec_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_host |-> valid_r[dec_tag] && !fwd_r[dec_tag] && !pending_r[dec_tag]
          && !waiting_r[dec_tag])
  else $error("DRAM line for an entry with no read out");

  a_ret_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_valid_nxt |-> valid_r[ret_nxt.tag])
  else $error("line returned for a free entry");

  a_pending_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(dram_pending_r) == $countones(
      pending_r
  ))
  else $error("DRAM-bound count differs from the pending entries");

  a_pending_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & ~valid_r) == '0)
  else $error("pending flag on a free entry");

  // Waiting reads and isolation requests
  a_waiting_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (waiting_r & ~(valid_r & ~pending_r & ~fwd_r)) == '0)
  else $error("waiting flag on a free, pending or forwarded entry");

  a_waits_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_host |-> waits_r[dec_tag] <= MAX_WAITS)
  else $error("read waited more than twice after pairs and verified corrections");

  // Follow, apart from the design, whether the isolation of an entry's line
  // has ended since the entry last started to wait, and the hard bit of that
  // end until a WR or a block of the line. The block counts from the cycle
  // after it appears, as for the column picks.
  logic        [DEPTH-1:0] own_end_r;
  hard_bit_t               own_bit_r  [DEPTH];
  line_bcast_t             blk_prev_r;

  always_ff @(posedge i_clk) begin
    blk_prev_r <= i_rst_n ? i_blk : '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (!i_rst_n || (insert && int'(insert_tag) == e)) begin
        own_end_r[e] <= 1'b0;
        own_bit_r[e] <= '0;
      end else if (dec_wait && int'(dec_tag) == e) begin
        own_end_r[e] <= i_iso_done.valid && i_iso_done.addr == addr_r[e];
        own_bit_r[e] <= i_iso_done.valid && i_iso_done.addr == addr_r[e] ? i_iso_bit : '0;
      end else if (waiting_r[e] && i_iso_done.valid && i_iso_done.addr == addr_r[e]) begin
        own_end_r[e] <= 1'b1;
        own_bit_r[e] <= i_iso_bit;
      end else if (i_wr_issue.valid && i_wr_issue.addr == addr_r[e]
          || blk_prev_r.valid && blk_prev_r.addr == addr_r[e]) begin
        own_bit_r[e] <= '0;
      end
    end
  end

  logic own_bit_kept;

  assign own_bit_kept = own_bit_r[dec_tag].column != '0 && own_bit_r[dec_tag] == dec_bit
      && !(i_wr_issue.valid && i_wr_issue.addr == addr_r[dec_tag])
      && !(blk_prev_r.valid && blk_prev_r.addr == addr_r[dec_tag]);

  a_release_at_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_deliver && i_dec_line.verdict == VERDICT_CORRECTED && !i_dec_line.erasure
          && !ret_nxt.poison |-> own_end_r[dec_tag] && own_bit_kept)
  else $error("verified correction released at another bit than its isolation's");

  a_recheck_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_host && i_dec_line.verdict == VERDICT_CORRECTED && !i_dec_line.erasure
          && verified_r[dec_tag] && !own_bit_kept |-> dec_wait || ret_nxt.poison && dec_deliver)
  else $error("unreleased verified correction neither waits nor returns poison");

  a_verified_pair_poison :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_pair && verified_r[dec_tag] |-> dec_deliver && ret_nxt.poison && !iso_load)
  else $error("verified uncorrectable pair waited or requested an isolation");

  a_pair_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_pair && !verified_r[dec_tag] && iso_req_free |-> iso_load && iso_line.uncorr)
  else $error("unverified uncorrectable pair sent no request");

  a_pair_poison_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_pair && !verified_r[dec_tag] && dec_deliver |-> !i_iso_busy && iso_load
          || waits_r[dec_tag] == MAX_WAITS)
  else $error("uncorrectable pair returned poison while an isolation could still mend it");

  a_no_release_provisional :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_deliver && i_dec_line.verdict == VERDICT_CORRECTED && !i_dec_line.erasure
          |-> own_end_r[dec_tag])
  else $error("correction released without an isolation of its line in its wait");

  a_dec_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_host |-> i_dec_line.rank == addr_r[dec_tag].rank)
  else $error("decoded line of another rank than its entry");


  a_blk_no_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_blk.valid
  ) && i_blk.valid && $stable(
      i_blk.addr
  ) && o_rd_col_cand.valid |-> o_rd_col_cand.addr != i_blk.addr)
  else $error("RD candidate on a blocked line");

  a_drain_no_dram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain |-> !o_rd_col_cand.valid && !o_rd_row_cand.valid)
  else $error("DRAM-bound candidate in drain mode");
`endif

endmodule
