// Registered command candidate of a queue

module qz_queue_cand
  import qz_pkg::*;
#(
    parameter  int ENTRIES = 64,
    parameter  bit ROW     = 1'b0,
    parameter  bit HOT_IDX = 1'b0,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic        [     ENTRIES-1:0] i_grant,
    input  logic                           i_any,
    input  dram_addr_t  [     ENTRIES-1:0] i_entry_addr,
    input  logic        [     ENTRIES-1:0] i_entry_open,
    input  logic        [     ENTRIES-1:0] i_entry_live,
    input  logic        [     ENTRIES-1:0] i_ready,
    input  logic        [     ENTRIES-1:0] i_urgent,
    input  logic        [     ENTRIES-1:0] i_row_hit,
    input  logic                           i_enable,
    input  bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    input  logic                           i_row_bcast_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_issue_t                     i_row_bcast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_take,
    output logic                           o_valid,
    output logic        [       IDX_W-1:0] o_idx,
    output dram_addr_t                     o_addr,
    output logic                           o_urgent,
    output logic                           o_open_at_pick,
    output logic        [     ENTRIES-1:0] o_sel
);

  logic                     held_r;
  logic                     held_nxt;
  logic       [  IDX_W-1:0] idx_r;
  logic       [  IDX_W-1:0] idx_nxt;
  dram_addr_t               addr_r;
  dram_addr_t               addr_nxt;
  logic                     open_r;
  logic                     open_nxt;
  logic       [ENTRIES-1:0] sel_r;
  logic       [ENTRIES-1:0] sel_nxt;
  logic       [  IDX_W-1:0] pick;
  dram_addr_t               pick_addr;
  logic                     open_now;
  logic                     hit_now;
  logic                     bcast_touch;
  logic                     keep;

  // Index and address of the one-hot grant
  always_comb begin
    pick      = '0;
    pick_addr = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_grant[e]) pick |= IDX_W'(e);
      pick_addr |= i_grant[e] ? i_entry_addr[e] : '0;
    end
  end

  // Register the pick. The pick after a column command often finds nothing,
  // because that command still blocks every bank in the cycle of the pick; an
  // untaken candidate is then kept, so it can go a cycle later. Only the
  // one-hot copy and the held flag wait on the take, and the index, address
  // and open flag keep their last pick, which no one reads once the one-hot
  // copy is clear. The registers load on i_any, the OR of the requests,
  // which is known before the age matrix has granted one of them.
  always_comb begin
    keep     = o_valid && !i_take && !i_any;
    held_nxt = i_any || (keep && held_r);
    sel_nxt  = i_grant | (keep ? sel_r : '0);
    idx_nxt  = i_any ? pick : idx_r;
    addr_nxt = i_any ? pick_addr : addr_r;
    open_nxt = i_any ? |(i_grant & i_entry_open) : open_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      idx_r  <= '0;
      addr_r <= '0;
      open_r <= 1'b0;
      sel_r  <= '0;
    end else begin
      held_r <= held_nxt;
      idx_r  <= idx_nxt;
      addr_r <= addr_nxt;
      open_r <= open_nxt;
      sel_r  <= sel_nxt;
    end
  end

  // Give the index from the one-hot copy where it is read only with a take,
  // which keeps the encoder of the grant off the path into the index register.
  // The index is then 0 while no candidate is held.
  if (HOT_IDX) begin : g_hot_idx
    always_comb begin
      o_idx = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (sel_r[e]) o_idx |= IDX_W'(e);
      end
    end
  end else begin : g_reg_idx
    assign o_idx = idx_r;
  end

  // Withdraw a candidate whose entry or bank changed since its pick. The bank
  // state is looked up with the address held in the candidate, which is the
  // entry's own address while the entry is live; this keeps the per-entry
  // bank lookups off the path into the scheduler. The entry flags are read
  // through the one-hot copy of the index, because a binary index fans out to
  // every entry.
  assign open_now = i_bank_state[{addr_r.rank, addr_r.bg, addr_r.bank}].open;
  assign hit_now  = ROW && |(sel_r & i_row_hit) && open_now;

  // Drop a column candidate whose bank the row broadcast closes or opens. The
  // bank table and the row-hit bits take that command only at the end of this
  // cycle, and the candidate is formed again from them.
  always_comb begin
    bcast_touch = 1'b0;
    if (!ROW && i_row_bcast_valid && i_row_bcast.rank == addr_r.rank) begin
      case (i_row_bcast.cmd)
        ROW_ACT, ROW_PRE:
        bcast_touch = i_row_bcast.bg == addr_r.bg && i_row_bcast.bank == addr_r.bank;
        ROW_PRESB, ROW_REFSB: bcast_touch = i_row_bcast.bank == addr_r.bank;
        ROW_PREAB, ROW_REFAB: bcast_touch = 1'b1;
        default: bcast_touch = 1'b0;
      endcase
    end
  end

  assign o_valid = |(sel_r & i_ready) && i_enable && open_now == open_r && !hit_now && !bcast_touch;
  assign o_addr = addr_r;
  assign o_urgent = |(sel_r & i_urgent);
  assign o_open_at_pick = open_r;
  assign o_sel = sel_r;

`ifndef SYNTHESIS
  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_r == (held_r ? ENTRIES'(1) << idx_r : '0))
  else $error("one-hot copy of a candidate index differs from the index");

  a_addr_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r && i_entry_live[o_idx] |-> addr_r == i_entry_addr[o_idx])
  else $error("candidate address differs from its entry");

  if (!ROW) begin : g_bcast_checks
    a_bcast_drop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_row_bcast_valid && i_row_bcast.rank == o_addr.rank
        && (i_row_bcast.cmd inside {ROW_PREAB, ROW_REFAB} || i_row_bcast.bank == o_addr.bank
            && (i_row_bcast.cmd inside {ROW_PRESB, ROW_REFSB}
                || i_row_bcast.cmd inside {ROW_ACT, ROW_PRE} && i_row_bcast.bg == o_addr.bg))
        |-> !o_valid)
    else $error("column candidate offered while the row broadcast closes or opens its bank");

    a_bcast_reform :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bcast_touch && !(|i_grant) |=> !held_r)
    else $error("column candidate kept across a row broadcast to its bank");
  end

  a_any_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_any == (|i_grant))
  else $error("request flag of a pick differs from its grant");

  a_valid_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> i_ready[o_idx] && i_entry_live[o_idx])
  else $error("candidate offered for an entry that is not ready");
`endif

endmodule
