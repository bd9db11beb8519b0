// Write queue

module qz_wq
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic       i_clk,
    input logic       i_rst_n,
    // Only the write-age cap is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t i_sched_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Line writes from the front end
    input  logic     i_wr_valid,
    output logic     o_wr_ready,
    input  wr_line_t i_wr_line,

    // Lookup by the read queue
    input  logic                      i_lookup_valid,
    input  dram_addr_t                i_lookup_addr,
    output logic                      o_lookup_hit,
    output logic       [WQ_IDX_W-1:0] o_lookup_slot,

    // Forwards to the read queue
    output logic       [WQ_DEPTH-1:0] o_fwd_ok,
    input  logic                      i_fwd_req_valid,
    output logic                      o_fwd_req_ready,
    input  logic       [WQ_IDX_W-1:0] i_fwd_req_slot,
    input  logic       [   TAG_W-1:0] i_fwd_req_tag,
    output logic                      o_fwd_ret_valid,
    output logic       [   TAG_W-1:0] o_fwd_ret_tag,
    output logic                      o_fwd_ret_poison,
    output line_data_t                o_fwd_ret_data,

    // Bank table and row commands
    input bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    input logic        [NUM_BANK_IDX-1:0] i_can_act,
    input logic        [NUM_BANK_IDX-1:0] i_can_pre,
    input logic        [NUM_BANK_IDX-1:0] i_can_rd,
    input logic        [NUM_BANK_IDX-1:0] i_can_wr,
    input logic        [NUM_BANK_IDX-1:0] i_bank_has_hit,
    input logic                           i_row_bcast_valid,
    input row_issue_t                     i_row_bcast,
    input logic                           i_write_mode,

    // Candidates and takes
    output col_cand_t o_wr_col_cand,
    input  logic      i_wr_col_take,
    output col_cand_t o_rmw_col_cand,
    input  logic      i_rmw_col_take,
    output row_cand_t o_wq_row_cand,
    input  logic      i_wq_row_take,

    // Write data for the PHY interface
    output logic     o_wr_data_valid,
    output wr_data_t o_wr_data,

    // Stored-poison records
    output logic     o_log_valid,
    output log_rec_t o_log_rec,

    // Decoded lines
    input logic      i_dec_valid,
    // Error location fields are for the error log
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_line_t i_dec_line,
    /* verilator lint_on UNUSEDSIGNAL */

    // Status
    output logic [ QUEUE_CNT_W-1:0] o_count,
    output logic                    o_aged,
    output logic [NUM_BANK_IDX-1:0] o_hit_any,
    output logic [NUM_BANK_IDX-1:0] o_hit_multi,
    output logic                    o_empty,
    output logic [   NUM_RANKS-1:0] o_rank_pending,

    // Isolations
    input  logic        i_iso_busy,
    output logic        o_iso_req_valid,
    input  logic        i_iso_req_ready,
    input  logic        i_iso_req_refused,
    output iso_req_t    o_iso_req,
    input  line_bcast_t i_iso_done,
    input  hard_bit_t   i_iso_bit,
    output line_bcast_t o_wr_issue,
    input  mark_set_t   i_mark_set,
    input  line_bcast_t i_blk
);

  localparam int DEPTH = WQ_DEPTH;
  localparam int IDX_W = WQ_IDX_W;
  // A slot can hold one pending forward per read-queue entry
  localparam int FWD_CNT_W = TAG_W + 1;
  localparam int FILL_DEPTH = 2;
  localparam int FILL_W = IDX_W + 1 + LINE_BITS;
  // An RMW read waits at most twice after unreleased verified corrections
  localparam int CHECKS_W = 2;
  localparam logic [CHECKS_W-1:0] MAX_CHECKS = 2'd2;

  typedef logic [IDX_W-1:0] slot_t;
  typedef logic [FWD_CNT_W-1:0] fwd_cnt_t;
  typedef logic [CAP_W-1:0] wait_t;

  // Lowest set bit of a slot vector, one-hot. The OR of the bits below each
  // position is formed by doubling steps, because a loop from the top bit
  // builds a chain as long as the queue.
  function automatic logic [DEPTH-1:0] lowest_hot(input logic [DEPTH-1:0] vec);
    logic [DEPTH-1:0] below;
    below = vec << 1;
    for (int step = 1; step < DEPTH; step *= 2) begin
      below |= below << step;
    end
    return vec & ~below;
  endfunction

  // Index of a one-hot slot vector
  function automatic slot_t encode(input logic [DEPTH-1:0] vec);
    encode = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (vec[i]) encode |= slot_t'(i);
    end
  endfunction

  // Entry state
  logic       [      DEPTH-1:0] valid_r;
  logic       [      DEPTH-1:0] valid_nxt;
  logic       [      DEPTH-1:0] issued_r;
  logic       [      DEPTH-1:0] issued_nxt;
  logic       [      DEPTH-1:0] newest_r;
  logic       [      DEPTH-1:0] newest_nxt;
  logic       [      DEPTH-1:0] filled_r;
  logic       [      DEPTH-1:0] filled_nxt;
  logic       [      DEPTH-1:0] rmw_out_r;
  logic       [      DEPTH-1:0] rmw_out_nxt;
  logic       [      DEPTH-1:0] rmw_retry_r;
  logic       [      DEPTH-1:0] rmw_retry_nxt;
  logic       [      DEPTH-1:0] rmw_wait_r;
  logic       [      DEPTH-1:0] rmw_wait_nxt;
  logic       [      DEPTH-1:0] verified_r;
  logic       [      DEPTH-1:0] verified_nxt;
  logic       [      DEPTH-1:0] blk_hit_r;
  logic       [      DEPTH-1:0] release_hit;
  logic       [      DEPTH-1:0] wait_freed;
  logic       [      DEPTH-1:0] line_hit;
  logic       [      DEPTH-1:0] poison_r;
  logic       [      DEPTH-1:0] poison_nxt;
  logic       [   CHECKS_W-1:0] checks_r           [DEPTH];
  logic       [   CHECKS_W-1:0] checks_nxt         [DEPTH];
  fwd_cnt_t                     fwd_cnt_r          [DEPTH];
  fwd_cnt_t                     fwd_cnt_nxt        [DEPTH];
  wait_t                        wait_r             [DEPTH];
  wait_t                        wait_nxt           [DEPTH];
  dram_addr_t [      DEPTH-1:0] addr_r;
  line_strb_t                   strb_r             [DEPTH];
  line_strb_t                   strb_nxt           [DEPTH];

  // Per-entry conditions
  logic       [      DEPTH-1:0] full_r;
  logic       [      DEPTH-1:0] full_nxt;
  logic       [      DEPTH-1:0] merge_full;
  logic                         line_full;
  logic       [      DEPTH-1:0] complete;
  logic       [      DEPTH-1:0] needs_rmw;
  logic       [      DEPTH-1:0] aged;
  logic       [      DEPTH-1:0] fwd_pend;
  logic       [      DEPTH-1:0] busy;
  logic                         wr_cand_busy;
  logic       [      DEPTH-1:0] row_hit;
  logic       [      DEPTH-1:0] bank_open;
  logic       [      DEPTH-1:0] hit_eff;
  bank_idx_t  [      DEPTH-1:0] bank;

  // Insertion
  logic       [      DEPTH-1:0] wr_line_match;
  logic       [      DEPTH-1:0] wr_open_match;
  logic                         wr_open_any;
  slot_t                        wr_open_slot;
  logic                         wr_open_taken;
  logic                         wr_merge_ok;
  logic                         has_free;
  slot_t                        free_slot;
  logic                         room;
  logic                         wr_accept;
  logic                         wr_merge;
  logic                         wr_alloc;

  // Lookup and forwards
  logic       [      DEPTH-1:0] lookup_match;
  logic       [      DEPTH-1:0] lookup_inc;
  logic                         fwd_slot_ok;
  logic                         fwd_port_ready;
  logic                         fwd_take;

  // RMW returns and isolation requests
  logic                         dec_rmw;
  slot_t                        dec_slot;
  logic                         dec_uncorr;
  logic                         dec_provisional;
  hard_bit_t                    dec_bit;
  logic                         dec_bit_match;
  logic                         dec_recheck;
  logic                         dec_recheck_wait;
  logic                         dec_retry;
  logic                         dec_wait;
  logic                         dec_again;
  logic                         dec_again_verified;
  logic                         iso_req_free;
  iso_req_t                     iso_line;
  logic                         iso_load;

  // RMW fills
  logic                         fill_push;
  logic                         fill_full;
  logic                         fill_valid;
  logic       [     FILL_W-1:0] fill_head;
  slot_t                        fill_slot;
  logic                         fill_poison;
  line_data_t                   fill_data;
  logic                         fill_pop;
  logic                         fill_merge;

  // Merge pipeline input
  logic                         pipe_ready;
  logic                         op_valid;
  slot_t                        op_slot;
  logic                         op_read;
  line_strb_t                   op_mask;
  line_data_t                   op_data;

  // WR read-out
  logic                         rdout_valid_r;
  slot_t                        rdout_slot_r;
  dram_addr_t                   wr_issue_addr_r;
  logic                         log_valid_r;
  log_rec_t                     log_rec_r;

  // Retirement
  logic       [      DEPTH-1:0] freeable;
  logic                         retire;
  slot_t                        retire_slot;
  logic       [      DEPTH-1:0] retire_hot;
  logic       [QUEUE_CNT_W-1:0] count_r;
  logic                         aged_r;

  // Candidates
  logic       [      DEPTH-1:0] wr_cand_sel;
  slot_t                        wr_cand_idx;
  slot_t                        rmw_cand_idx;
  logic       [      DEPTH-1:0] hit_pending;

  // Derive per-entry conditions
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      bank[e] = {addr_r[e].rank, addr_r[e].bg, addr_r[e].bank};
      complete[e] = full_r[e] || filled_r[e];
      needs_rmw[e] = valid_r[e] && !issued_r[e] && !complete[e] && !rmw_out_r[e] && !rmw_wait_r[e];
      aged[e] = wait_r[e] > i_sched_cfg.write_age_cap;
      fwd_pend[e] = fwd_cnt_r[e] != '0;
      bank_open[e] = i_bank_state[bank[e]].open;
      hit_eff[e] = row_hit[e] && bank_open[e];
      hit_pending[e] = valid_r[e] && !issued_r[e] && hit_eff[e];
    end
  end

  qz_blk_hit #(
      .ENTRIES(DEPTH)
  ) u_blk_hit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_entry_addr (addr_r),
      .i_alloc_valid(wr_alloc),
      .i_alloc_idx  (free_slot),
      .i_alloc_addr (i_wr_line.addr),
      .i_blk        (i_blk),
      .o_blk_hit    (blk_hit_r)
  );

  // Find the line's unissued entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      wr_line_match[e] = valid_r[e] && addr_r[e] == i_wr_line.addr;
      wr_open_match[e] = wr_line_match[e] && !issued_r[e];
    end
  end

  assign wr_open_any = |wr_open_match;
  assign wr_open_slot = encode(wr_open_match);
  assign has_free = !(&valid_r);
  assign free_slot = encode(lowest_hot(~valid_r));

  // A WR issuing this cycle closes its entry, so a same-cycle write opens a new one
  assign wr_open_taken = i_wr_col_take && |(wr_cand_sel & wr_open_match);
  assign wr_merge_ok = wr_open_any && !wr_open_taken;

  // Accept a merge into a full queue only when no WR of that entry can issue now
  assign room = has_free || (wr_open_any && !(|(wr_cand_sel & wr_open_match)));

  // The decoder cannot wait, so pending fills go ahead of host writes
  assign o_wr_ready = i_rst_n && pipe_ready && !fill_valid && room;
  assign wr_accept = i_wr_valid && o_wr_ready;
  assign wr_merge = wr_accept && wr_merge_ok;
  assign wr_alloc = wr_accept && !wr_merge_ok;

  // Look up the newest entry of a line for the read queue
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      lookup_match[e] = valid_r[e] && newest_r[e] && addr_r[e] == i_lookup_addr;
    end
  end

  assign lookup_inc = i_lookup_valid ? lookup_match : '0;
  assign o_lookup_hit = i_lookup_valid && (|lookup_match);
  assign o_lookup_slot = encode(lookup_match);

  // Forward once the slot is complete and no merge of it is in flight
  assign o_fwd_ok = valid_r & complete & ~busy;
  assign fwd_slot_ok = o_fwd_ok[i_fwd_req_slot];
  assign o_fwd_req_ready = fwd_port_ready && fwd_slot_ok;
  assign fwd_take = i_fwd_req_valid && o_fwd_req_ready;

  // Decide an RMW return: read once more, wait for an isolation, or fill. A
  // return for an entry that became full is queued and dropped as it leaves.
  assign dec_rmw = i_dec_valid && i_dec_line.src == SRC_RMW;
  assign dec_slot = i_dec_line.idx;
  assign dec_uncorr = i_dec_line.verdict == VERDICT_UNCORR;
  assign dec_provisional = i_dec_line.verdict == VERDICT_CORRECTED && !i_dec_line.erasure;
  assign dec_bit = '{beat: i_dec_line.err_beat, column: i_dec_line.err_syndrome};
  assign dec_retry = dec_rmw && !full_r[dec_slot] && dec_uncorr && !rmw_retry_r[dec_slot];

  // Wait again after a verified correction away from the entry's hard bit,
  // twice at most, and then fill poisoned
  assign dec_recheck = dec_rmw && !full_r[dec_slot] && verified_r[dec_slot] && dec_provisional
      && !dec_bit_match;
  assign dec_recheck_wait = dec_recheck && checks_r[dec_slot] != MAX_CHECKS;
  assign dec_wait = dec_recheck_wait || dec_rmw && !full_r[dec_slot] && !verified_r[dec_slot]
      && (dec_provisional || (dec_uncorr && rmw_retry_r[dec_slot]));
  assign fill_push = dec_rmw && !dec_retry && !dec_wait;

  // Load the request register only when it is free; a refused entry still waits
  assign iso_load = dec_wait && iso_req_free;
  assign iso_line = '{addr: addr_r[dec_slot], src: ISO_SRC_RMW, uncorr: dec_uncorr};

  qz_iso_req_reg u_iso_req (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (iso_load),
      .i_capture(iso_load),
      .i_req    (iso_line),
      .o_free   (iso_req_free),
      .o_valid  (o_iso_req_valid),
      .i_ready  (i_iso_req_ready),
      .o_req    (o_iso_req)
  );

  // Release waiting entries on their own line's end, a mark of their rank, or
  // any end once refused; a wait that starts in the cycle of such an event
  // would miss it, so the entry is read again at once
  qz_iso_wait #(
      .ENTRIES(DEPTH)
  ) u_iso_wait (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_entry_addr    (addr_r),
      .i_waiting       (rmw_wait_r),
      .i_leave         (wait_freed),
      .i_wait          (dec_wait),
      .i_wait_idx      (dec_slot),
      .i_wait_refused  (!iso_req_free),
      .i_req_load      (iso_load),
      .i_req_valid     (o_iso_req_valid),
      .i_req_ready     (i_iso_req_ready),
      .i_req_refused   (i_iso_req_refused),
      .i_iso_busy      (i_iso_busy),
      .i_iso_done      (i_iso_done),
      .i_iso_bit       (i_iso_bit),
      .i_mark_set      (i_mark_set),
      .i_forget        (blk_hit_r),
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

  // Queue fills; a stored-poisoned line, a verified uncorrectable one and a
  // verified correction past its last wait fill poisoned
  qz_fe_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(fill_push),
      .i_data({
        i_dec_line.idx,
        dec_uncorr || dec_recheck || i_dec_line.verdict == VERDICT_POISON,
        i_dec_line.data
      }),
      .o_full(fill_full),
      .i_pop(fill_pop),
      .o_valid(fill_valid),
      .o_data(fill_head)
  );

  assign {fill_slot, fill_poison, fill_data} = fill_head;

  // Drop a fill for an entry that a host write made full
  assign fill_pop = fill_valid && pipe_ready;
  assign fill_merge = !full_r[fill_slot];

  // Feed the merge pipeline; a new slot has nothing to read
  always_comb begin
    if (fill_valid) begin
      op_valid = fill_pop && fill_merge;
      op_slot  = fill_slot;
      op_read  = 1'b1;
      op_mask  = ~strb_r[fill_slot];
      op_data  = fill_data;
    end else begin
      op_valid = wr_accept;
      op_slot  = wr_merge_ok ? wr_open_slot : free_slot;
      op_read  = wr_merge_ok;
      op_mask  = i_wr_line.strb;
      op_data  = i_wr_line.data;
    end
  end

  qz_wq_merge u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_op_valid      (op_valid),
      .o_op_ready      (pipe_ready),
      .i_op_slot       (op_slot),
      .i_op_read       (op_read),
      .i_op_mask       (op_mask),
      .i_op_data       (op_data),
      .o_busy          (busy),
      .i_query_slot    (wr_cand_idx),
      .o_query_busy    (wr_cand_busy),
      .i_rdout_valid   (rdout_valid_r),
      .i_rdout_slot    (rdout_slot_r),
      .i_rdout_poison  (poison_r[rdout_slot_r]),
      .o_wr_data_valid (o_wr_data_valid),
      .o_wr_data       (o_wr_data),
      .i_fwd_valid     (i_fwd_req_valid && fwd_slot_ok),
      .o_fwd_ready     (fwd_port_ready),
      .i_fwd_slot      (i_fwd_req_slot),
      .i_fwd_tag       (i_fwd_req_tag),
      .i_fwd_poison    (poison_r[i_fwd_req_slot]),
      .o_fwd_ret_valid (o_fwd_ret_valid),
      .o_fwd_ret_tag   (o_fwd_ret_tag),
      .o_fwd_ret_poison(o_fwd_ret_poison),
      .o_fwd_ret_data  (o_fwd_ret_data)
  );

  // Read the WR data in the cycle after the take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdout_valid_r <= 1'b0;
    end else begin
      rdout_valid_r <= i_wr_col_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_col_take) begin
      rdout_slot_r <= wr_cand_idx;
      wr_issue_addr_r <= o_wr_col_cand.addr;
    end
  end

  // Name the line of the taken WR to the read queue and to the stored-poison
  // record, from a flop
  assign o_wr_issue = '{valid: rdout_valid_r, addr: wr_issue_addr_r};

  // Log a write of the poison signature beside its data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else begin
      log_valid_r <= rdout_valid_r && poison_r[rdout_slot_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rdout_valid_r) begin
      log_rec_r      <= '0;
      log_rec_r.kind <= LOG_POISON_SET;
      log_rec_r.rank <= wr_issue_addr_r.rank;
      log_rec_r.row  <= wr_issue_addr_r.row;
      log_rec_r.bg   <= wr_issue_addr_r.bg;
      log_rec_r.bank <= wr_issue_addr_r.bank;
      log_rec_r.col  <= wr_issue_addr_r.col;
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log_rec   = log_rec_r;

  // Free one slot a cycle once its data has left and nothing still needs it
  assign freeable    = valid_r & issued_r & ~rmw_out_r & ~fwd_pend & ~lookup_inc;
  assign retire      = |freeable;
  assign retire_hot  = lowest_hot(freeable);
  assign retire_slot = encode(retire_hot);

  // A host write can complete a waiting entry, which then retires and ends
  // its wait
  assign wait_freed  = rmw_wait_r & retire_hot;

  // Next entry state
  always_comb begin
    valid_nxt     = valid_r;
    issued_nxt    = issued_r;
    newest_nxt    = newest_r;
    filled_nxt    = filled_r;
    rmw_out_nxt   = rmw_out_r;
    rmw_retry_nxt = rmw_retry_r;
    rmw_wait_nxt  = rmw_wait_r;
    verified_nxt  = verified_r;
    poison_nxt    = poison_r;
    strb_nxt      = strb_r;

    // Count forwards and waiting time
    for (int e = 0; e < DEPTH; e++) begin
      fwd_cnt_nxt[e] = fwd_cnt_r[e] + fwd_cnt_t'(lookup_inc[e])
          - fwd_cnt_t'(fwd_take && i_fwd_req_slot == slot_t'(e));
      wait_nxt[e] = wait_r[e];
      checks_nxt[e] = checks_r[e];
      if (valid_r[e] && !issued_r[e] && !(&wait_r[e])) begin
        wait_nxt[e] = wait_r[e] + 1'b1;
      end
    end

    valid_nxt &= ~retire_hot;
    rmw_wait_nxt &= ~retire_hot;

    // Open a new entry, which becomes the newest of its line
    if (wr_alloc) begin
      newest_nxt &= ~wr_line_match;
      valid_nxt[free_slot]     = 1'b1;
      issued_nxt[free_slot]    = 1'b0;
      newest_nxt[free_slot]    = 1'b1;
      filled_nxt[free_slot]    = 1'b0;
      rmw_out_nxt[free_slot]   = 1'b0;
      rmw_retry_nxt[free_slot] = 1'b0;
      rmw_wait_nxt[free_slot]  = 1'b0;
      verified_nxt[free_slot]  = 1'b0;
      poison_nxt[free_slot]    = 1'b0;
      strb_nxt[free_slot]      = i_wr_line.strb;
      wait_nxt[free_slot]      = '0;
      checks_nxt[free_slot]    = '0;
    end

    // Merge strobes through the one-hot match; a full line no longer carries
    // the old line's poison
    for (int e = 0; e < DEPTH; e++) begin
      if (wr_merge && wr_open_match[e]) begin
        strb_nxt[e] = strb_r[e] | i_wr_line.strb;
        if (merge_full[e]) begin
          poison_nxt[e] = 1'b0;
        end
      end
    end

    if (i_wr_col_take) begin
      issued_nxt[wr_cand_idx] = 1'b1;
    end

    if (i_rmw_col_take) begin
      rmw_out_nxt[rmw_cand_idx] = 1'b1;
    end

    if (fill_pop) begin
      rmw_out_nxt[fill_slot] = 1'b0;
      if (fill_merge) begin
        filled_nxt[fill_slot] = 1'b1;
        poison_nxt[fill_slot] = fill_poison;
      end
    end

    if (dec_retry) begin
      rmw_out_nxt[dec_slot]   = 1'b0;
      rmw_retry_nxt[dec_slot] = 1'b1;
    end

    // Make released entries first reads, and verify those of the ending line
    rmw_retry_nxt &= ~release_hit;
    verified_nxt |= release_hit & line_hit;
    rmw_wait_nxt &= ~release_hit;

    if (dec_recheck_wait) begin
      checks_nxt[dec_slot] = checks_r[dec_slot] + 1'b1;
    end

    if (dec_wait) begin
      rmw_out_nxt[dec_slot]  = 1'b0;
      // A new wait forgets an earlier verification, because only an end of
      // its line within this wait may release a correction
      verified_nxt[dec_slot] = dec_again && dec_again_verified;
      if (dec_again) begin
        rmw_retry_nxt[dec_slot] = 1'b0;
      end else begin
        rmw_wait_nxt[dec_slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      issued_r    <= '0;
      newest_r    <= '0;
      filled_r    <= '0;
      rmw_out_r   <= '0;
      rmw_retry_r <= '0;
      rmw_wait_r  <= '0;
      verified_r  <= '0;
      poison_r    <= '0;
      for (int e = 0; e < DEPTH; e++) begin
        fwd_cnt_r[e] <= '0;
        wait_r[e]    <= '0;
        checks_r[e]  <= '0;
      end
    end else begin
      valid_r     <= valid_nxt;
      issued_r    <= issued_nxt;
      newest_r    <= newest_nxt;
      filled_r    <= filled_nxt;
      rmw_out_r   <= rmw_out_nxt;
      rmw_retry_r <= rmw_retry_nxt;
      rmw_wait_r  <= rmw_wait_nxt;
      verified_r  <= verified_nxt;
      poison_r    <= poison_nxt;
      fwd_cnt_r   <= fwd_cnt_nxt;
      wait_r      <= wait_nxt;
      checks_r    <= checks_nxt;
    end
  end

  // Keep the AND of each entry's strobes in a flop, because it leads every
  // WR and row candidate check into the scheduler. The full flag of a merge
  // is formed for every entry ahead of the line match, so only the slot
  // select waits on the match.
  always_comb begin
    line_full = &i_wr_line.strb;
    for (int e = 0; e < DEPTH; e++) begin
      merge_full[e] = &(strb_r[e] | i_wr_line.strb);
    end
    full_nxt = full_r;
    if (wr_alloc) begin
      full_nxt[free_slot] = line_full;
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (wr_merge && wr_open_match[e]) begin
        full_nxt[e] = merge_full[e];
      end
    end
  end

  // Strobes and line address are written when a slot opens
  always_ff @(posedge i_clk) begin
    strb_r <= strb_nxt;
    full_r <= full_nxt;
    if (wr_alloc) begin
      addr_r[free_slot] <= i_wr_line.addr;
    end
  end

  qz_row_hit #(
      .ENTRIES(DEPTH)
  ) u_row_hit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_entry_addr     (addr_r),
      .i_alloc_valid    (wr_alloc),
      .i_alloc_idx      (free_slot),
      .i_alloc_addr     (i_wr_line.addr),
      .i_bank_state     (i_bank_state),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast      (i_row_bcast),
      .o_row_hit        (row_hit)
  );

  qz_wq_pick u_pick (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc_valid    (wr_alloc),
      .i_alloc_idx      (free_slot),
      .i_entry_addr     (addr_r),
      .i_valid          (valid_r),
      .i_issued         (issued_r),
      .i_complete       (complete),
      .i_busy           (busy),
      .i_needs_rmw      (needs_rmw),
      .i_row_hit        (row_hit),
      .i_aged           (aged),
      .i_fwd_pend       (fwd_pend),
      .i_blk_hit        (blk_hit_r),
      .i_wr_cand_busy   (wr_cand_busy),
      .i_bank_state     (i_bank_state),
      .i_can_act        (i_can_act),
      .i_can_pre        (i_can_pre),
      .i_can_rd         (i_can_rd),
      .i_can_wr         (i_can_wr),
      .i_bank_has_hit   (i_bank_has_hit),
      .i_write_mode     (i_write_mode),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast      (i_row_bcast),
      .o_wr_col_cand    (o_wr_col_cand),
      .i_wr_col_take    (i_wr_col_take),
      .o_rmw_col_cand   (o_rmw_col_cand),
      .i_rmw_col_take   (i_rmw_col_take),
      .o_wq_row_cand    (o_wq_row_cand),
      .i_wq_row_take    (i_wq_row_take),
      .o_wr_cand_sel    (wr_cand_sel),
      .o_wr_cand_idx    (wr_cand_idx),
      .o_rmw_cand_idx   (rmw_cand_idx)
  );

  // Status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      aged_r  <= 1'b0;
    end else begin
      count_r <= retire ? count_r + QUEUE_CNT_W'(wr_alloc) - 1'b1 : count_r + QUEUE_CNT_W'(wr_alloc);
      aged_r <= |(valid_r & ~issued_r & aged);
    end
  end

  // Count the entries of each rank from allocation to retirement
  logic [RANK_W-1:0] retire_rank;

  // Take the rank from the one-hot retirement and apply it as the late free,
  // because the retirement waits on this cycle's lookup
  always_comb begin
    retire_rank = '0;
    for (int e = 0; e < DEPTH; e++) begin
      retire_rank |= retire_hot[e] ? addr_r[e].rank : '0;
    end
  end

  qz_rank_count #(
      .NUM_RANKS(NUM_RANKS),
      .ENTRIES  (DEPTH)
  ) u_rank_count (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_insert     (wr_alloc),
      .i_insert_rank(i_wr_line.addr.rank),
      .i_free       (1'b0),
      .i_free_rank  ('0),
      .i_late_free  (retire),
      .i_late_rank  (retire_rank),
      .i_entry_valid(valid_r),
      .i_entry_addr (addr_r),
      .o_pending    (o_rank_pending)
  );
  assign o_count = count_r;
  assign o_empty = count_r == '0;
  assign o_aged  = aged_r;

  qz_bank_hits #(
      .ENTRIES(DEPTH)
  ) u_bank_hits (
      .i_hit  (hit_pending),
      .i_bank (bank),
      .o_any  (o_hit_any),
      .o_multi(o_hit_multi)
  );

`ifndef SYNTHESIS
  for (genvar e = 0; e < DEPTH; e++) begin : g_full_assert
    a_full_strobes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[e] |-> full_r[e] == &strb_r[e])
    else $error("registered full flag differs from the strobes");
  end

  // Handshakes
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr_line
  ))
  else $error("line write changed before it was accepted");

  a_fwd_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_req_valid && !o_fwd_req_ready |=> i_fwd_req_valid
          && $stable(
      i_fwd_req_slot
  ) && $stable(
      i_fwd_req_tag
  ))
  else $error("forward request changed before it was accepted");

  a_wr_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_col_take |-> o_wr_col_cand.valid)
  else $error("WR take without a candidate");

  a_rmw_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmw_col_take |-> o_rmw_col_cand.valid)
  else $error("RMW take without a candidate");

  a_row_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wq_row_take |-> o_wq_row_cand.valid)
  else $error("row take without a candidate");

  a_one_col_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_col_take && i_rmw_col_take))
  else $error("two column takes in one cycle");

  a_wr_data_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_col_take |-> ##2 o_wr_data_valid)
  else $error("WR data not two cycles after the take");

  a_wr_data_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_wr_data_valid |-> $past(
      i_wr_col_take, 2
  ))
  else $error("WR data without a take");

  a_poison_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid == (o_wr_data_valid && o_wr_data.poison))
  else $error("stored-poison record and poisoned WR data disagree");

  a_poison_record_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_log_valid |-> $past(
      o_wr_col_cand.addr, 2
  ) == {o_log_rec.rank, o_log_rec.row, o_log_rec.bg, o_log_rec.bank, o_log_rec.col})
  else $error("stored-poison record names another line");

  // Entry invariants
  a_one_open_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_open_match))
  else $error("two unissued entries of one line");

  a_one_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_match))
  else $error("two newest entries of one line");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_alloc |-> !valid_r[free_slot])
  else $error("new entry in an occupied slot");

  a_fwd_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_take |-> fwd_cnt_r[i_fwd_req_slot] != '0)
  else $error("forward taken with no pending forward");

  a_fwd_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lookup_valid && o_lookup_hit |-> !(&fwd_cnt_r[o_lookup_slot]))
  else $error("pending-forward count overflow");

  // Count the RMW reads of each slot from take to return, apart from the
  // outstanding flag, which a retry or a wait clears early
  int rmw_reads_r[DEPTH];

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (!i_rst_n) begin
        rmw_reads_r[e] <= 0;
      end else begin
        rmw_reads_r[e] <= rmw_reads_r[e] + int'(i_rmw_col_take && int'(rmw_cand_idx) == e)
            - int'(dec_rmw && int'(dec_slot) == e);
      end
    end
  end

  a_retire_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> rmw_reads_r[retire_slot] == 0 && issued_r[retire_slot])
  else $error("slot freed with an RMW read in flight or its WR not taken");

  a_fwd_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_take |-> valid_r[i_fwd_req_slot])
  else $error("forward taken from a free slot");

  a_retire_rmw_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> !(fill_valid && fill_slot == retire_slot))
  else $error("slot freed with its RMW return still queued");

  a_retire_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> !busy[retire_slot])
  else $error("slot freed with a merge in flight");

  a_rmw_return_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_rmw |-> valid_r[dec_slot] && rmw_out_r[dec_slot] && !rmw_wait_r[dec_slot])
  else $error("RMW return for a slot without an outstanding read");

  a_fill_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_push |-> !fill_full)
  else $error("RMW return FIFO overflow");

  // The strobes of an entry never change once its WR is taken
  line_strb_t strb_prev_r[DEPTH];

  always_ff @(posedge i_clk) begin
    strb_prev_r <= strb_r;
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_issued_assert
    a_issued_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[e] && issued_r[e] && !(wr_alloc && int'(free_slot) == e)
            |=> strb_r[e] == strb_prev_r[e])
    else $error("strobes of an issued entry changed");
  end

  a_wr_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_col_take |-> complete[wr_cand_idx] && !issued_r[wr_cand_idx])
  else $error("WR of an incomplete or issued entry");

  // Waiting RMW reads and isolation requests
  a_wait_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rmw_wait_r & rmw_out_r) == '0)
  else $error("waiting entry with an RMW read outstanding");

  // Follow, apart from the design, whether the isolation of an entry's line
  // has ended since the entry last started to wait, and the hard bit of that
  // end until a block of the line, counted from the cycle after it appears
  logic        [DEPTH-1:0] own_end_r;
  hard_bit_t               own_bit_r  [DEPTH];
  line_bcast_t             blk_prev_r;

  always_ff @(posedge i_clk) begin
    blk_prev_r <= i_rst_n ? i_blk : '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (!i_rst_n || (wr_alloc && int'(free_slot) == e)) begin
        own_end_r[e] <= 1'b0;
        own_bit_r[e] <= '0;
      end else if (dec_wait && int'(dec_slot) == e) begin
        own_end_r[e] <= i_iso_done.valid && i_iso_done.addr == addr_r[e];
        own_bit_r[e] <= i_iso_done.valid && i_iso_done.addr == addr_r[e] ? i_iso_bit : '0;
      end else if (rmw_wait_r[e] && i_iso_done.valid && i_iso_done.addr == addr_r[e]) begin
        own_end_r[e] <= 1'b1;
        own_bit_r[e] <= i_iso_bit;
      end else if (blk_prev_r.valid && blk_prev_r.addr == addr_r[e]) begin
        own_bit_r[e] <= '0;
      end
    end
  end

  logic own_bit_kept;

  assign own_bit_kept = own_bit_r[dec_slot].column != '0 && own_bit_r[dec_slot] == dec_bit
      && !(blk_prev_r.valid && blk_prev_r.addr == addr_r[dec_slot]);

  a_fill_at_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_push && dec_provisional && !full_r[dec_slot] && !dec_recheck
          |-> own_end_r[dec_slot] && own_bit_kept)
  else $error("verified correction filled at another bit than its isolation's");

  a_recheck_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_rmw && dec_provisional && !full_r[dec_slot] && verified_r[dec_slot] && !own_bit_kept
          |-> dec_wait || fill_push && dec_recheck)
  else $error("unreleased verified correction neither waits nor fills poisoned");

  a_checks_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_rmw |-> checks_r[dec_slot] <= MAX_CHECKS)
  else $error("RMW read waited more than twice after verified corrections");

  a_verified_pair_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_rmw && dec_uncorr && rmw_retry_r[dec_slot] && verified_r[dec_slot] && !full_r[dec_slot]
          |-> fill_push && !iso_load)
  else $error("verified uncorrectable RMW pair waited or requested an isolation");

  a_wr_issue_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_issue.valid |-> o_wr_issue.addr == addr_r[rdout_slot_r])
  else $error("WR issue names another line than the taken entry's");

  a_no_fill_provisional :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_push && i_dec_line.verdict == VERDICT_CORRECTED && !full_r[dec_slot]
          && !i_dec_line.erasure |-> own_end_r[dec_slot])
  else $error("correction filled an entry without an isolation of its line in its wait");


  a_blk_no_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_blk.valid
  ) && i_blk.valid && $stable(
      i_blk.addr
  ) |-> !(o_wr_col_cand.valid && o_wr_col_cand.addr == i_blk.addr) &&
      !(o_rmw_col_cand.valid && o_rmw_col_cand.addr == i_blk.addr))
  else $error("column candidate on a blocked line");

  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) == $countones(valid_r))
  else $error("occupancy count differs from the valid slots");
`endif

endmodule
