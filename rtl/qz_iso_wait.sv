// Release of reads that wait for an isolation

module qz_iso_wait
  import qz_pkg::*;
#(
    parameter  int ENTRIES = 64,
    localparam int IDX_W   = ENTRIES > 1 ? $clog2(ENTRIES) : 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input dram_addr_t [ENTRIES-1:0] i_entry_addr,
    input logic       [ENTRIES-1:0] i_waiting,
    input logic       [ENTRIES-1:0] i_leave,

    // Entry that decides to wait in this cycle, and whether its request is
    // refused at once (register busy, or no request sent)
    input logic             i_wait,
    input logic [IDX_W-1:0] i_wait_idx,
    input logic             i_wait_refused,

    // Request register and the recovery engine
    input logic        i_req_load,
    input logic        i_req_valid,
    input logic        i_req_ready,
    input logic        i_req_refused,
    input logic        i_iso_busy,
    input line_bcast_t i_iso_done,
    input hard_bit_t   i_iso_bit,
    // Only the rank of a new mark is read
    /* verilator lint_off UNUSEDSIGNAL */
    input mark_set_t   i_mark_set,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entries whose line a block or a WR names, and the bit that the deciding
    // read corrected
    input logic      [ENTRIES-1:0] i_forget,
    input hard_bit_t               i_wait_bit,

    // Entries released in this cycle, and those of the ending line
    output logic [ENTRIES-1:0] o_release,
    output logic [ENTRIES-1:0] o_line_hit,
    output logic [ENTRIES-1:0] o_refused,
    output logic [  IDX_W-1:0] o_owner,
    output logic               o_owner_valid,
    output logic               o_again,
    output logic               o_again_verified,
    output logic               o_wait_bit_match
);

  logic      [ENTRIES-1:0] refused_r;
  logic      [ENTRIES-1:0] refused_nxt;
  logic      [  IDX_W-1:0] owner_r;
  logic                    owner_valid_r;
  logic      [ENTRIES-1:0] owner_hot;
  logic      [ENTRIES-1:0] line_hit;
  logic      [ENTRIES-1:0] rank_hit;
  logic      [ENTRIES-1:0] refuse_now;
  logic      [ENTRIES-1:0] any_end;
  logic                    stranded;
  logic                    wait_line_hit;
  logic                    wait_rank_hit;
  hard_bit_t [ENTRIES-1:0] hard_r;
  hard_bit_t [ENTRIES-1:0] hard_nxt;

  // Compare every entry with the ending line and the newly marked rank
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      line_hit[e] = i_iso_done.valid && i_entry_addr[e] == i_iso_done.addr;
      rank_hit[e] = i_mark_set.valid && i_entry_addr[e].rank == i_mark_set.rank;
    end
  end

  // Find the entry whose request the engine refuses now; the index is let go
  // when its entry leaves the wait, so a late refusal reaches no other entry
  assign owner_hot = owner_valid_r ? ENTRIES'(1) << owner_r : '0;
  assign refuse_now = i_req_valid && i_req_ready && i_req_refused ? owner_hot : '0;
  assign any_end = i_iso_done.valid ? refused_r | refuse_now : '0;

  // Release every waiting entry when no isolation is left and no request
  // waits, so a lost request cannot keep its entry waiting
  assign stranded = !i_iso_busy && !i_req_valid;

  assign o_release = i_waiting & (line_hit | rank_hit | any_end | {ENTRIES{stranded}});
  assign o_line_hit = line_hit;
  assign o_refused = refused_r;

  // A wait decided in the cycle of a release event would miss it
  assign wait_line_hit = line_hit[i_wait_idx];
  assign wait_rank_hit = rank_hit[i_wait_idx];
  assign o_again          = i_wait && (wait_line_hit || wait_rank_hit
      || (i_iso_done.valid && i_wait_refused));
  assign o_again_verified = wait_line_hit;

  // Keep the refused bit of each waiting entry
  always_comb begin
    refused_nxt = (refused_r | (refuse_now & i_waiting)) & ~o_release & ~i_leave;
    if (i_wait) begin
      refused_nxt[i_wait_idx] = i_wait_refused && !o_again;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r     <= '0;
      owner_r       <= '0;
      owner_valid_r <= 1'b0;
    end else begin
      refused_r <= refused_nxt;
      if (i_req_load) begin
        owner_r       <= i_wait_idx;
        owner_valid_r <= 1'b1;
      end else if (i_req_valid && i_req_ready || |(owner_hot & (o_release | i_leave))) begin
        owner_valid_r <= 1'b0;
      end
    end
  end

  // Keep the hard bit of the end that verified each entry. A new wait keeps
  // only the bit of an end in its own cycle. The set wins over a forget,
  // because the block of the ending isolation still shows in the release cycle.
  always_comb begin
    hard_nxt = hard_r;
    for (int e = 0; e < ENTRIES; e++) begin
      if (o_release[e] && line_hit[e]) begin
        hard_nxt[e] = i_iso_bit;
      end else if (i_wait && int'(i_wait_idx) == e) begin
        hard_nxt[e] = o_again_verified ? i_iso_bit : '0;
      end else if (i_forget[e]) begin
        hard_nxt[e].column = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hard_r <= hard_nxt;
  end

  // Match the deciding read against its entry's bit; a forget in this cycle
  // already counts. A column of 0 names no bit and never matches a correction.
  assign o_wait_bit_match = !i_forget[i_wait_idx] && hard_r[i_wait_idx] == i_wait_bit;

  assign o_owner = owner_r;
  assign o_owner_valid = owner_valid_r;

`ifndef SYNTHESIS
  // A wait ends only after an isolation end, a mark, a taken request, a stop
  // or with the engine idle, and an end of the entry's own line or a mark of
  // its rank always ends it
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_wait_cause :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_waiting[e] |=> i_waiting[e] || $past(
        i_iso_done.valid || i_mark_set.valid || !i_iso_busy || i_req_valid && i_req_ready
            || i_leave[e]
    ))
    else $error("entry %0d left its wait with no event", e);

    a_wait_own_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_waiting[e] && i_iso_done.valid && i_entry_addr[e] == i_iso_done.addr |=> !i_waiting[e])
    else $error("entry %0d kept waiting after the isolation of its line ended", e);

    a_wait_mark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_waiting[e] && i_mark_set.valid && i_entry_addr[e].rank == i_mark_set.rank
            |=> !i_waiting[e])
    else $error("entry %0d kept waiting after a mark of its rank", e);

    a_bit_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hard_nxt[e].column != '0 && hard_nxt[e] != hard_r[e]
            |-> line_hit[e] && hard_nxt[e] == i_iso_bit)
    else $error("entry %0d took a hard bit without an end of its line", e);
  end

  a_refused_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (refused_r & ~i_waiting) == '0)
  else $error("refused bit on an entry that does not wait");
`endif

endmodule
