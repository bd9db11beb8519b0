// Read reorder buffer

module qz_rob
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int AXI_ID_W = 6,
    parameter int META_W = 8,
    localparam int SUBCH_W = (NUM_SUBCH > 1) ? $clog2(NUM_SUBCH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag allocation
    output logic [NUM_SUBCH-1:0]            o_free_valid,
    output logic [NUM_SUBCH-1:0][TAG_W-1:0] o_free_tag,
    input  logic                            i_alloc_valid,
    input  logic [  SUBCH_W-1:0]            i_alloc_subch,
    input  logic [ AXI_ID_W-1:0]            i_alloc_id,
    input  logic [   META_W-1:0]            i_alloc_meta,

    // Lines answered DECERR, which take no tag
    input  logic                i_err_valid,
    input  logic [AXI_ID_W-1:0] i_err_id,
    input  logic [  META_W-1:0] i_err_meta,
    output logic                o_err_ready,

    // Read data from the read queues
    input logic    [NUM_SUBCH-1:0] i_ret_valid,
    input rd_ret_t [NUM_SUBCH-1:0] i_ret,

    // Lines in per-ID order
    output logic                      o_line_valid,
    output logic       [AXI_ID_W-1:0] o_line_id,
    output logic       [  META_W-1:0] o_line_meta,
    output logic                      o_line_poison,
    output logic                      o_line_decerr,
    output line_data_t                o_line_data,
    input  logic                      i_line_pop,

    output logic o_idle
);

  localparam int NUM_TAGS = RQ_DEPTH;
  localparam int NUM_ENTRIES = NUM_SUBCH * NUM_TAGS;
  localparam int ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int OUT_DEPTH = 3;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SUBCH_SLOTS = 1 << SUBCH_W;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [META_W-1:0]   meta;
    logic                poison;
    logic                decerr;
    line_data_t          data;
  } out_line_t;

  // Entry state
  logic       [  NUM_ENTRIES-1:0]            busy_r;
  logic       [  NUM_ENTRIES-1:0]            busy_nxt;
  logic       [  NUM_ENTRIES-1:0]            back_r;
  logic       [  NUM_ENTRIES-1:0]            back_nxt;
  logic       [  NUM_ENTRIES-1:0]            seen_r;
  logic       [  NUM_ENTRIES-1:0]            seen_nxt;
  logic       [  NUM_ENTRIES-1:0]            pred_done_r;
  logic       [  NUM_ENTRIES-1:0]            pred_done_nxt;
  logic       [  NUM_ENTRIES-1:0]            release_r;
  logic       [  NUM_ENTRIES-1:0]            release_nxt;
  logic       [  NUM_ENTRIES-1:0]            poison_r;
  logic       [  NUM_ENTRIES-1:0]            poison_nxt;
  logic       [      ENTRY_W-1:0]            succ_r            [NUM_ENTRIES];
  logic       [  NUM_ENTRIES-1:0]            succ_valid_r;
  logic       [  NUM_ENTRIES-1:0]            succ_valid_nxt;
  logic       [     AXI_ID_W-1:0]            id_r              [NUM_ENTRIES];
  logic       [       META_W-1:0]            meta_r            [NUM_ENTRIES];

  // Chain tails per ID
  logic       [      NUM_IDS-1:0]            tail_valid_r;
  logic       [      NUM_IDS-1:0]            tail_valid_nxt;
  logic       [      ENTRY_W-1:0]            tail_r            [    NUM_IDS];

  logic       [  NUM_ENTRIES-1:0]            free_onehot;
  logic       [     NUM_TAGS-1:0]            free_below;
  logic       [  NUM_ENTRIES-1:0]            alloc_onehot;
  logic       [      ENTRY_W-1:0]            alloc_entry;
  logic       [      ENTRY_W-1:0]            alloc_tail;
  logic                                      alloc_linked;
  logic       [  NUM_ENTRIES-1:0]            ret_onehot;

  // Pick of this cycle, chosen in the last one
  logic                                      cand_valid_r;
  logic       [  NUM_ENTRIES-1:0]            cand_r;
  logic       [      ENTRY_W-1:0]            cand_entry;
  logic       [  NUM_ENTRIES-1:0]            cand_above;
  logic       [  NUM_ENTRIES-1:0]            prio_r;
  logic                                      pick_fire;
  logic       [  NUM_ENTRIES-1:0]            free_now;
  logic       [      SUBCH_W-1:0]            pick_subch;
  logic       [        TAG_W-1:0]            pick_tag;
  logic       [     AXI_ID_W-1:0]            pick_id;
  logic       [       META_W-1:0]            pick_meta;
  logic                                      pick_poison;

  // Pick of the next cycle
  logic       [      ENTRY_W-1:0]            pick_succ;
  logic                                      pick_succ_valid;
  logic       [  NUM_ENTRIES-1:0]            succ_picked;
  logic       [  NUM_ENTRIES-1:0]            eligible_nxt;
  logic       [  NUM_ENTRIES-1:0]            prio_nxt;
  logic       [  NUM_ENTRIES-1:0]            eligible_prio;
  logic       [2*NUM_ENTRIES-1:0]            order_nxt;
  logic       [2*NUM_ENTRIES-1:0]            first_nxt;
  logic       [  NUM_ENTRIES-1:0]            cand_nxt;

  logic                                      credit_ok;
  logic                                      err_fire;

  logic                                      inflight_r;
  logic       [      SUBCH_W-1:0]            inflight_subch_r;
  logic       [     AXI_ID_W-1:0]            inflight_id_r;
  logic       [       META_W-1:0]            inflight_meta_r;
  logic                                      inflight_poison_r;
  logic                                      inflight_decerr_r;

  line_data_t                                ram_rd_data       [SUBCH_SLOTS];
  logic       [  SUBCH_SLOTS-1:0]            free_valid_pad;
  logic       [  SUBCH_SLOTS-1:0][TAG_W-1:0] free_tag_pad;
  out_line_t                                 out_in;
  out_line_t                                 out_head;
  logic                                      out_full;
  logic                                      out_valid;
  logic       [    OUT_CNT_W-1:0]            out_count_r;
  logic       [    OUT_CNT_W-1:0]            out_count_nxt;
  logic       [      OUT_CNT_W:0]            out_used;

  // Join subchannel and tag into an entry index
  function automatic logic [ENTRY_W-1:0] entry_of(logic [SUBCH_W-1:0] subch, logic [TAG_W-1:0] tag);
    entry_of = ENTRY_W'({subch, tag});
  endfunction

  // OR of every bit at or below each position, as a parallel prefix
  function automatic logic [NUM_ENTRIES-1:0] prefix_or(logic [NUM_ENTRIES-1:0] bits);
    prefix_or = bits;
    for (int span = 1; span < NUM_ENTRIES; span = span * 2) begin
      prefix_or = prefix_or | (prefix_or << span);
    end
  endfunction

  // The same prefix over the entries twice, the priority region below
  function automatic logic [2*NUM_ENTRIES-1:0] prefix_or_order(logic [2*NUM_ENTRIES-1:0] bits);
    prefix_or_order = bits;
    for (int span = 1; span < 2 * NUM_ENTRIES; span = span * 2) begin
      prefix_or_order = prefix_or_order | (prefix_or_order << span);
    end
  endfunction

  // Index of a one-hot vector
  function automatic logic [ENTRY_W-1:0] index_of(logic [NUM_ENTRIES-1:0] onehot);
    index_of = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (onehot[e]) begin
        index_of = index_of | ENTRY_W'(e);
      end
    end
  endfunction

  // Find the lowest free tag in every subchannel
  always_comb begin
    free_valid_pad = '0;
    free_tag_pad   = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      free_below = NUM_TAGS'(prefix_or(NUM_ENTRIES'(~busy_r[s*NUM_TAGS+:NUM_TAGS])) << 1);
      free_onehot[s*NUM_TAGS+:NUM_TAGS] = ~busy_r[s*NUM_TAGS+:NUM_TAGS] & ~free_below;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (!busy_r[s*NUM_TAGS+t]) begin
          free_valid_pad[s] = 1'b1;
        end
        if (free_onehot[s*NUM_TAGS+t]) begin
          free_tag_pad[s] = free_tag_pad[s] | TAG_W'(t);
        end
      end
    end
  end

  assign o_free_valid = free_valid_pad[NUM_SUBCH-1:0];
  assign o_free_tag   = free_tag_pad[NUM_SUBCH-1:0];

  // Count output lines, queued and in flight. The third output entry lets a
  // single-ID stream run at one line per cycle from registered counts alone,
  // which keeps RREADY and the head line's beat count off the pick path.
  always_comb begin
    out_count_nxt = out_count_r;
    if (inflight_r && !i_line_pop) begin
      out_count_nxt = out_count_r + 1'b1;
    end else if (!inflight_r && i_line_pop) begin
      out_count_nxt = out_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
    end else begin
      out_count_r <= out_count_nxt;
    end
  end

  assign out_used = {1'b0, out_count_r} + (OUT_CNT_W + 1)'(inflight_r);
  assign credit_ok = out_used < (OUT_CNT_W + 1)'(OUT_DEPTH);

  // Read out the registered pick
  assign pick_fire = cand_valid_r && credit_ok;
  assign free_now = pick_fire ? cand_r : '0;
  assign cand_entry = index_of(cand_r);
  assign {pick_subch, pick_tag} = (SUBCH_W + TAG_W)'(cand_entry);

  always_comb begin
    pick_id = '0;
    pick_meta = '0;
    pick_poison = 1'b0;
    pick_succ = '0;
    pick_succ_valid = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (cand_r[e]) begin
        pick_id = pick_id | id_r[e];
        pick_meta = pick_meta | meta_r[e];
        pick_poison = pick_poison | poison_r[e];
        pick_succ = pick_succ | succ_r[e];
        pick_succ_valid = pick_succ_valid | succ_valid_r[e];
      end
    end
  end

  // A DECERR line waits until its ID has nothing outstanding and takes a cycle
  // with no pick, which keeps the request stage off the RAM read-enable path.
  assign o_err_ready = !tail_valid_r[i_err_id] && credit_ok && !cand_valid_r;
  assign err_fire = i_err_valid && o_err_ready;

  // Link a new entry behind the tail of its ID
  assign alloc_entry = entry_of(i_alloc_subch, free_tag_pad[i_alloc_subch]);
  assign alloc_tail = tail_r[i_alloc_id];
  assign alloc_linked = tail_valid_r[i_alloc_id];

  always_comb begin
    alloc_onehot = '0;
    alloc_onehot[alloc_entry] = i_alloc_valid;
  end

  // Mark returned data
  always_comb begin
    ret_onehot = '0;
    poison_nxt = poison_r;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (i_ret_valid[s]) begin
        ret_onehot[entry_of(SUBCH_W'(s), i_ret[s].tag)] = 1'b1;
        poison_nxt[entry_of(SUBCH_W'(s), i_ret[s].tag)] = i_ret[s].poison;
      end
    end
  end

  // Release the successor of the pick. An entry linked in the cycle in which
  // its predecessor is read out has no stored link yet, so it compares the
  // tail that it links behind instead. The pick reads its successor from the
  // link it holds, and the index is decoded in two halves, so no net of the
  // release reaches every entry.
  localparam int LINK_LO_W = ENTRY_W / 2;
  localparam int LINK_HI_W = ENTRY_W - LINK_LO_W;

  logic [(1 << LINK_LO_W)-1:0] succ_lo;
  logic [(1 << LINK_HI_W)-1:0] succ_hi;

  always_comb begin
    succ_lo = '0;
    succ_hi = '0;
    succ_lo[pick_succ[LINK_LO_W-1:0]] = 1'b1;
    succ_hi[pick_succ[ENTRY_W-1:LINK_LO_W]] = pick_fire && pick_succ_valid;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      succ_picked[e] = succ_hi[e>>LINK_LO_W] && succ_lo[e%(1<<LINK_LO_W)];
    end
    release_nxt = (succ_picked & ~alloc_onehot) |
        (alloc_onehot & {NUM_ENTRIES{pick_fire && (alloc_tail == cand_entry)}});
  end

  // Link the tail of the ID to a new entry behind it
  always_comb begin
    succ_valid_nxt = succ_valid_r & ~alloc_onehot;
    if (i_alloc_valid && alloc_linked) begin
      succ_valid_nxt[alloc_tail] = 1'b1;
    end
  end

  // Update entry state
  always_comb begin
    busy_nxt = (busy_r & ~free_now) | alloc_onehot;
    back_nxt = (back_r | ret_onehot) & ~free_now & ~alloc_onehot;
    seen_nxt = back_r & ~free_now & ~alloc_onehot;
    pred_done_nxt = ((pred_done_r | release_r) & ~alloc_onehot) |
        (alloc_onehot & {NUM_ENTRIES{!alloc_linked}});
    for (int i = 0; i < NUM_IDS; i++) begin
      tail_valid_nxt[i] = tail_valid_r[i] && !(pick_fire && (tail_r[i] == cand_entry));
    end
    if (i_alloc_valid) begin
      tail_valid_nxt[i_alloc_id] = 1'b1;
    end
  end

  // Choose the next pick round-robin from the eligibility of the next cycle,
  // starting after the last entry read out. Lines of different IDs interleave
  // line by line in this order, and the beats of one line always leave
  // together. A new entry is never eligible in its first cycle, so allocation
  // does not enter the choice and the successor release skips the alloc term.
  // A returned line is eligible from the second cycle after its return, which
  // keeps the read-return ports off the pick path. The entries above the last
  // pick are searched first, as the low half of one word that holds every
  // entry again above them, so no select waits for the search of the first
  // half. The mask above a pick is formed from the registered pick.
  assign eligible_nxt = busy_r & ~free_now & back_r & (pred_done_r | release_r | succ_picked);
  assign cand_above = prefix_or(cand_r) << 1;
  assign prio_nxt = pick_fire ? cand_above : prio_r;
  assign eligible_prio = eligible_nxt & prio_nxt;
  assign order_nxt = {eligible_nxt, eligible_prio};
  assign first_nxt = order_nxt & ~(prefix_or_order(order_nxt) << 1);
  assign cand_nxt = first_nxt[NUM_ENTRIES-1:0] | first_nxt[2*NUM_ENTRIES-1:NUM_ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      back_r <= '0;
      seen_r <= '0;
      pred_done_r <= '0;
      release_r <= '0;
      poison_r <= '0;
      tail_valid_r <= '0;
      cand_valid_r <= 1'b0;
      cand_r <= '0;
      succ_valid_r <= '0;
      prio_r <= ~NUM_ENTRIES'(1);
    end else begin
      busy_r <= busy_nxt;
      back_r <= back_nxt;
      seen_r <= seen_nxt;
      pred_done_r <= pred_done_nxt;
      release_r <= release_nxt;
      poison_r <= poison_nxt;
      tail_valid_r <= tail_valid_nxt;
      cand_valid_r <= |eligible_nxt;
      cand_r <= cand_nxt;
      succ_valid_r <= succ_valid_nxt;
      prio_r <= prio_nxt;
    end
  end

  // Entry payload, written on allocation
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      id_r[alloc_entry]   <= i_alloc_id;
      meta_r[alloc_entry] <= i_alloc_meta;
      tail_r[i_alloc_id]  <= alloc_entry;
    end
    if (i_alloc_valid && alloc_linked) begin
      succ_r[alloc_tail] <= alloc_entry;
    end
  end

  // Reorder RAMs
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_ram
    qz_ram_1r1w #(
        .DEPTH(NUM_TAGS),
        .WIDTH(LINE_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_ret_valid[s]),
        .i_wr_addr(i_ret[s].tag),
        .i_wr_data(i_ret[s].data),
        .i_rd_en  (pick_fire && (pick_subch == SUBCH_W'(s))),
        .i_rd_addr(pick_tag),
        .o_rd_data(ram_rd_data[s])
    );
  end

  // Line in flight from the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= 1'b0;
    end else begin
      inflight_r <= pick_fire || err_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_fire) begin
      inflight_subch_r <= '0;
      inflight_id_r <= i_err_id;
      inflight_meta_r <= i_err_meta;
      inflight_poison_r <= 1'b0;
      inflight_decerr_r <= 1'b1;
    end else if (pick_fire) begin
      inflight_subch_r <= pick_subch;
      inflight_id_r <= pick_id;
      inflight_meta_r <= pick_meta;
      inflight_poison_r <= pick_poison;
      inflight_decerr_r <= 1'b0;
    end
  end

  for (genvar s = NUM_SUBCH; s < SUBCH_SLOTS; s++) begin : g_ram_absent
    assign ram_rd_data[s] = '0;
  end

  // Output FIFO
  always_comb begin
    out_in.id = inflight_id_r;
    out_in.meta = inflight_meta_r;
    out_in.poison = inflight_poison_r;
    out_in.decerr = inflight_decerr_r;
    out_in.data = inflight_decerr_r ? '0 : ram_rd_data[inflight_subch_r];
  end

  qz_fe_fifo #(
      .WIDTH($bits(out_line_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (inflight_r),
      .i_data (out_in),
      .o_full (out_full),
      .i_pop  (i_line_pop),
      .o_valid(out_valid),
      .o_data (out_head)
  );

  assign o_line_valid = out_valid;
  assign o_line_id = out_head.id;
  assign o_line_meta = out_head.meta;
  assign o_line_poison = out_head.poison;
  assign o_line_decerr = out_head.decerr;
  assign o_line_data = out_head.data;

  assign o_idle = (busy_r == '0) && !inflight_r && !out_valid;

`ifndef SYNTHESIS
  // Pick recomputed from this cycle's state, for the look-ahead check only
  logic [NUM_ENTRIES-1:0] eligible_now;
  logic [NUM_ENTRIES-1:0] check_prio;
  logic [NUM_ENTRIES-1:0] check_pick;

  assign eligible_now = busy_r & seen_r & (pred_done_r | release_r);
  assign check_prio = eligible_now & prio_r;
  assign check_pick = (check_prio != '0) ? (check_prio & ~(prefix_or(
      check_prio
  ) << 1)) : (eligible_now & ~(prefix_or(
      eligible_now
  ) << 1));

  // Sequence numbers per ID, for the order check only
  logic [31:0] alloc_seq_r[NUM_IDS];
  logic [31:0] read_seq_r[NUM_IDS];
  logic [31:0] entry_seq_r[NUM_ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        alloc_seq_r[i] <= '0;
        read_seq_r[i]  <= '0;
      end
    end else begin
      if (i_alloc_valid) begin
        alloc_seq_r[i_alloc_id]  <= alloc_seq_r[i_alloc_id] + 1;
        entry_seq_r[alloc_entry] <= alloc_seq_r[i_alloc_id];
      end
      if (pick_fire) begin
        read_seq_r[pick_id] <= read_seq_r[pick_id] + 1;
      end
    end
  end

  a_read_in_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire |-> entry_seq_r[cand_entry] == read_seq_r[pick_id])
  else $error("line read out of its ID order");

  a_err_in_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_fire |-> alloc_seq_r[i_err_id] == read_seq_r[i_err_id])
  else $error("DECERR line passed a line of its ID");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> free_valid_pad[i_alloc_subch] && !busy_r[alloc_entry])
  else $error("tag allocated twice");

  a_alloc_err_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_valid && i_err_valid))
  else $error("allocation and DECERR line in one cycle");

  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire |-> busy_r[cand_entry] && back_r[cand_entry] && eligible_now[cand_entry])
  else $error("entry read before it was eligible");

  a_succ_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire && pick_succ_valid |->
      busy_r[pick_succ] && !pred_done_r[pick_succ] && !release_r[pick_succ])
  else $error("successor link of the pick names an entry that is not waiting for it");

  a_pick_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r == (eligible_now != '0) && cand_r == check_pick &&
          (!cand_valid_r || cand_r[cand_entry]))
  else $error("registered pick differs from the round-robin pick of this cycle");

  a_tail_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && alloc_linked |-> busy_r[alloc_tail] && (id_r[alloc_tail] == i_alloc_id))
  else $error("ID tail does not name a live entry of the ID");

  a_out_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_used <= (OUT_CNT_W + 1)'(OUT_DEPTH))
  else $error("output FIFO overcommitted");

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_count_r == '0) == !out_valid && (out_count_r == OUT_CNT_W'(OUT_DEPTH)) == out_full)
  else $error("output line count disagrees with the output FIFO");

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && !i_line_pop |=> o_line_valid && $stable(
      o_line_id
  ) && $stable(
      o_line_meta
  ))
  else $error("output line changed before it was taken");

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_ret_assert
    a_ret_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_valid[s] |-> busy_r[entry_of(
        SUBCH_W'(s), i_ret[s].tag
    )] && !back_r[entry_of(
        SUBCH_W'(s), i_ret[s].tag
    )])
    else $error("read data for a tag that is not waiting");
  end
`endif

endmodule
