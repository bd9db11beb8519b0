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
    input logic                           i_row_bcast_valid,
    input row_issue_t                     i_row_bcast,

    // Candidates and takes
    output col_cand_t                o_wr_col_cand,
    input  logic                     i_wr_col_take,
    output col_cand_t                o_rmw_col_cand,
    input  logic                     i_rmw_col_take,
    output row_cand_t                o_wq_row_cand,
    input  logic                     i_wq_row_take,
    output logic      [WQ_DEPTH-1:0] o_wr_cand_sel,
    output logic      [WQ_IDX_W-1:0] o_wr_cand_idx,
    output logic      [WQ_IDX_W-1:0] o_rmw_cand_idx
);

  localparam int DEPTH = WQ_DEPTH;
  localparam int PICK_WR = 0;
  localparam int PICK_RMW = 1;
  localparam int PICK_ROW = 2;
  localparam int PICKS = 3;

  typedef logic [WQ_IDX_W-1:0] slot_t;

  bank_idx_t  [DEPTH-1:0]            bank;
  logic       [DEPTH-1:0]            bank_open;
  logic       [DEPTH-1:0]            hit_eff;
  logic       [DEPTH-1:0]            row_need;
  logic       [PICKS-1:0][DEPTH-1:0] pick_req;
  logic       [PICKS-1:0][DEPTH-1:0] pick_grant;
  logic                              wr_valid;
  slot_t                             wr_idx;
  dram_addr_t                        wr_addr;
  logic                              wr_urgent;
  logic       [DEPTH-1:0]            wr_sel_r;
  logic                              rmw_valid;
  slot_t                             rmw_idx;
  dram_addr_t                        rmw_addr;
  logic                              rmw_urgent;
  logic       [DEPTH-1:0]            rmw_sel_r;
  logic                              row_valid;
  slot_t                             row_idx;
  dram_addr_t                        row_addr;
  logic                              row_urgent;
  logic                              row_pre;
  logic       [DEPTH-1:0]            row_sel_r;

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

  // Register the picks and check them again in the next cycle
  qz_queue_cand #(
      .ENTRIES(DEPTH),
      .ROW    (1'b0)
  ) u_wr_cand (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant          (pick_grant[PICK_WR]),
      .i_any            (|pick_req[PICK_WR]),
      .i_entry_addr     (i_entry_addr),
      .i_entry_open     (bank_open),
      .i_entry_live     (i_valid),
      .i_ready          (i_valid & ~i_issued & i_row_hit & ~i_blk_hit),
      .i_urgent         (i_aged),
      .i_row_hit        (i_row_hit),
      .i_enable         (!i_wr_cand_busy),
      .i_bank_state     (i_bank_state),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast      (i_row_bcast),
      .i_take           (i_wr_col_take),
      .o_valid          (wr_valid),
      .o_idx            (wr_idx),
      .o_addr           (wr_addr),
      .o_urgent         (wr_urgent),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_open_at_pick   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_sel            (wr_sel_r)
  );

  qz_queue_cand #(
      .ENTRIES(DEPTH),
      .ROW    (1'b0)
  ) u_rmw_cand (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant          (pick_grant[PICK_RMW]),
      .i_any            (|pick_req[PICK_RMW]),
      .i_entry_addr     (i_entry_addr),
      .i_entry_open     (bank_open),
      .i_entry_live     (i_valid),
      .i_ready          (i_needs_rmw & i_row_hit & ~i_blk_hit),
      .i_urgent         (i_fwd_pend),
      .i_row_hit        (i_row_hit),
      .i_enable         (1'b1),
      .i_bank_state     (i_bank_state),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast      (i_row_bcast),
      .i_take           (i_rmw_col_take),
      .o_valid          (rmw_valid),
      .o_idx            (rmw_idx),
      .o_addr           (rmw_addr),
      .o_urgent         (rmw_urgent),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_open_at_pick   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_sel            (rmw_sel_r)
  );

  qz_queue_cand #(
      .ENTRIES(DEPTH),
      .ROW    (1'b1)
  ) u_row_cand (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_grant(pick_grant[PICK_ROW]),
      .i_any(|pick_req[PICK_ROW]),
      .i_entry_addr(i_entry_addr),
      .i_entry_open(bank_open),
      .i_entry_live(i_valid),
      .i_ready       (i_valid & ~i_issued & (i_complete | i_needs_rmw)
          & ({DEPTH{i_write_mode}} | i_needs_rmw)),
      .i_urgent(i_aged | i_fwd_pend),
      .i_row_hit(i_row_hit),
      .i_enable(1'b1),
      .i_bank_state(i_bank_state),
      .i_row_bcast_valid(i_row_bcast_valid),
      .i_row_bcast(i_row_bcast),
      .i_take(i_wq_row_take),
      .o_valid(row_valid),
      .o_idx(row_idx),
      .o_addr(row_addr),
      .o_urgent(row_urgent),
      .o_open_at_pick(row_pre),
      .o_sel(row_sel_r)
  );

  always_comb begin
    o_wr_col_cand         = '0;
    o_wr_col_cand.valid   = wr_valid;
    o_wr_col_cand.idx     = wr_idx;
    o_wr_col_cand.addr    = wr_addr;
    o_wr_col_cand.urgent  = wr_urgent;
    o_rmw_col_cand        = '0;
    o_rmw_col_cand.valid  = rmw_valid;
    o_rmw_col_cand.idx    = rmw_idx;
    o_rmw_col_cand.addr   = rmw_addr;
    o_rmw_col_cand.urgent = rmw_urgent;
    o_wq_row_cand         = '0;
    o_wq_row_cand.valid   = row_valid;
    o_wq_row_cand.cmd     = row_pre ? ROW_PRE : ROW_ACT;
    o_wq_row_cand.idx     = row_idx;
    o_wq_row_cand.addr    = row_addr;
    o_wq_row_cand.urgent  = row_urgent;
  end

  assign o_wr_cand_sel  = wr_sel_r;
  assign o_wr_cand_idx  = wr_idx;
  assign o_rmw_cand_idx = rmw_idx;

`ifndef SYNTHESIS
  a_wr_cand_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |wr_sel_r |-> i_wr_cand_busy == i_busy[wr_idx])
  else $error("busy check of the write candidate differs from the busy marks");
`endif

endmodule
