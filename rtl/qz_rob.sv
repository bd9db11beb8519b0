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
  localparam int OUT_DEPTH = 2;
  localparam int SUBCH_SLOTS = 1 << SUBCH_W;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [META_W-1:0]   meta;
    logic                poison;
    logic                decerr;
    line_data_t          data;
  } out_line_t;

  // Entry state
  logic       [NUM_ENTRIES-1:0]            busy_r;
  logic       [NUM_ENTRIES-1:0]            busy_nxt;
  logic       [NUM_ENTRIES-1:0]            back_r;
  logic       [NUM_ENTRIES-1:0]            back_nxt;
  logic       [NUM_ENTRIES-1:0]            pred_done_r;
  logic       [NUM_ENTRIES-1:0]            pred_done_nxt;
  logic       [NUM_ENTRIES-1:0]            next_valid_r;
  logic       [NUM_ENTRIES-1:0]            next_valid_nxt;
  logic       [NUM_ENTRIES-1:0]            poison_r;
  logic       [NUM_ENTRIES-1:0]            poison_nxt;
  logic       [    ENTRY_W-1:0]            next_r            [NUM_ENTRIES];
  logic       [   AXI_ID_W-1:0]            id_r              [NUM_ENTRIES];
  logic       [     META_W-1:0]            meta_r            [NUM_ENTRIES];

  // Chain tails per ID
  logic       [    NUM_IDS-1:0]            tail_valid_r;
  logic       [    NUM_IDS-1:0]            tail_valid_nxt;
  logic       [    ENTRY_W-1:0]            tail_r            [    NUM_IDS];

  logic       [    ENTRY_W-1:0]            alloc_entry;
  logic       [    ENTRY_W-1:0]            alloc_tail;
  logic                                    alloc_linked;

  logic       [NUM_ENTRIES-1:0]            eligible;
  logic       [NUM_ENTRIES-1:0]            above_last;
  logic       [    ENTRY_W-1:0]            last_pick_r;
  logic                                    pick_any;
  logic       [    ENTRY_W-1:0]            pick_low;
  logic                                    pick_high_any;
  logic       [    ENTRY_W-1:0]            pick_high;
  logic       [    ENTRY_W-1:0]            pick;
  logic                                    pick_fire;
  logic       [    SUBCH_W-1:0]            pick_subch;
  logic       [      TAG_W-1:0]            pick_tag;

  logic                                    credit_ok;
  logic                                    err_fire;

  logic                                    inflight_r;
  logic       [    SUBCH_W-1:0]            inflight_subch_r;
  logic       [   AXI_ID_W-1:0]            inflight_id_r;
  logic       [     META_W-1:0]            inflight_meta_r;
  logic                                    inflight_poison_r;
  logic                                    inflight_decerr_r;

  line_data_t                              ram_rd_data       [SUBCH_SLOTS];
  logic       [SUBCH_SLOTS-1:0]            free_valid_pad;
  logic       [SUBCH_SLOTS-1:0][TAG_W-1:0] free_tag_pad;
  out_line_t                               out_in;
  out_line_t                               out_head;
  logic                                    out_full;
  logic                                    out_valid;
  logic       [            1:0]            out_used;

  // Join subchannel and tag into an entry index
  function automatic logic [ENTRY_W-1:0] entry_of(logic [SUBCH_W-1:0] subch, logic [TAG_W-1:0] tag);
    entry_of = ENTRY_W'({subch, tag});
  endfunction

  // Find a free tag in every subchannel
  always_comb begin
    free_valid_pad = '0;
    free_tag_pad   = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int t = NUM_TAGS - 1; t >= 0; t--) begin
        if (!busy_r[s*NUM_TAGS+t]) begin
          free_valid_pad[s] = 1'b1;
          free_tag_pad[s]   = TAG_W'(t);
        end
      end
    end
  end

  assign o_free_valid = free_valid_pad[NUM_SUBCH-1:0];
  assign o_free_tag = free_tag_pad[NUM_SUBCH-1:0];

  // Count output lines, queued and in flight. A line leaving in this cycle frees
  // its slot at once, which keeps a single-ID stream at one line per cycle with
  // two output entries, at the cost of a path from RREADY to the RAM read enable.
  assign out_used = {out_full, out_valid && !out_full} + {1'b0, inflight_r};
  assign credit_ok = (out_used <= 2'd1) || ((out_used == 2'd2) && i_line_pop);

  // Pick the next eligible entry round-robin. Lines of different IDs interleave
  // line by line in this order, and the beats of one line always leave together.
  assign eligible = busy_r & back_r & pred_done_r;
  assign above_last = ~((NUM_ENTRIES'(2) << last_pick_r) - 1'b1);

  always_comb begin
    pick_any = 1'b0;
    pick_low = '0;
    pick_high_any = 1'b0;
    pick_high = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (eligible[e]) begin
        pick_any = 1'b1;
        pick_low = ENTRY_W'(e);
      end
      if (eligible[e] && above_last[e]) begin
        pick_high_any = 1'b1;
        pick_high = ENTRY_W'(e);
      end
    end
  end

  assign pick = pick_high_any ? pick_high : pick_low;
  assign pick_fire = pick_any && credit_ok;
  assign {pick_subch, pick_tag} = (SUBCH_W + TAG_W)'(pick);

  // A DECERR line waits until its ID has nothing outstanding and takes a cycle
  // with no pick, which keeps the request stage off the RAM read-enable path.
  assign o_err_ready = !tail_valid_r[i_err_id] && credit_ok && !pick_any;
  assign err_fire = i_err_valid && o_err_ready;

  // Link a new entry behind the tail of its ID
  assign alloc_entry = entry_of(i_alloc_subch, free_tag_pad[i_alloc_subch]);
  assign alloc_tail = tail_r[i_alloc_id];
  assign alloc_linked = tail_valid_r[i_alloc_id] && !(pick_fire && (pick == alloc_tail));

  // Update entry state
  always_comb begin
    busy_nxt = busy_r;
    back_nxt = back_r;
    pred_done_nxt = pred_done_r;
    next_valid_nxt = next_valid_r;
    poison_nxt = poison_r;
    tail_valid_nxt = tail_valid_r;

    // Record returned data
    for (int s = 0; s < NUM_SUBCH; s++) begin
      if (i_ret_valid[s]) begin
        back_nxt[entry_of(SUBCH_W'(s), i_ret[s].tag)]   = 1'b1;
        poison_nxt[entry_of(SUBCH_W'(s), i_ret[s].tag)] = i_ret[s].poison;
      end
    end

    // Free the entry read out and release its successor
    if (pick_fire) begin
      busy_nxt[pick] = 1'b0;
      back_nxt[pick] = 1'b0;
      if (next_valid_r[pick]) begin
        pred_done_nxt[next_r[pick]] = 1'b1;
      end else begin
        tail_valid_nxt[id_r[pick]] = 1'b0;
      end
    end

    // Allocate
    if (i_alloc_valid) begin
      busy_nxt[alloc_entry] = 1'b1;
      back_nxt[alloc_entry] = 1'b0;
      next_valid_nxt[alloc_entry] = 1'b0;
      pred_done_nxt[alloc_entry] = !alloc_linked;
      tail_valid_nxt[i_alloc_id] = 1'b1;
      if (alloc_linked) begin
        next_valid_nxt[alloc_tail] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      back_r <= '0;
      pred_done_r <= '0;
      next_valid_r <= '0;
      poison_r <= '0;
      tail_valid_r <= '0;
      last_pick_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      back_r <= back_nxt;
      pred_done_r <= pred_done_nxt;
      next_valid_r <= next_valid_nxt;
      poison_r <= poison_nxt;
      tail_valid_r <= tail_valid_nxt;
      if (pick_fire) begin
        last_pick_r <= pick;
      end
    end
  end

  // Entry payload, written on allocation
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      id_r[alloc_entry]   <= i_alloc_id;
      meta_r[alloc_entry] <= i_alloc_meta;
      tail_r[i_alloc_id]  <= alloc_entry;
      if (alloc_linked) begin
        next_r[alloc_tail] <= alloc_entry;
      end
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
      inflight_id_r <= id_r[pick];
      inflight_meta_r <= meta_r[pick];
      inflight_poison_r <= poison_r[pick];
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
        read_seq_r[id_r[pick]] <= read_seq_r[id_r[pick]] + 1;
      end
    end
  end

  a_read_in_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire |-> entry_seq_r[pick] == read_seq_r[id_r[pick]])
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
      pick_fire |-> busy_r[pick] && back_r[pick] && pred_done_r[pick])
  else $error("entry read before it was eligible");

  a_tail_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && tail_valid_r[i_alloc_id] |-> busy_r[alloc_tail] && !next_valid_r[alloc_tail])
  else $error("ID tail does not name a live entry");

  a_out_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_used <= 2'd2)
  else $error("output FIFO overcommitted");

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
