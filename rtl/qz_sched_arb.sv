// Command slot arbitration

module qz_sched_arb
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter int OWN_W = TIMING_W + 2
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_serving,
    input  logic                                             i_write_mode,
    input  logic                                             i_drain,
    input  logic        [       OWN_W-1:0]                   i_own_limit,
    // Only the command and bank fields of the registered row command are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_issue_t                                       i_row_issue_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             i_rd_credit_ok,
    input  line_bcast_t                                      i_blk,
    input  logic                                             i_rh_taken,
    input  logic                                             i_rec_taken,
    input  logic                                             i_scrub_taken,
    // The row of a column request is checked here, the column of a row request is not
    /* verilator lint_off UNUSEDSIGNAL */
    input  col_cand_t                                        i_rd_col_cand,
    input  row_cand_t                                        i_rd_row_cand,
    input  col_cand_t                                        i_wr_col_cand,
    input  col_cand_t                                        i_rmw_col_cand,
    input  row_cand_t                                        i_wq_row_cand,
    input  aux_row_t                                         i_rh_row,
    input  aux_row_t                                         i_rec_row,
    input  aux_col_t                                         i_rec_col,
    input  line_bcast_t                                      i_rec_hold,
    input  aux_row_t                                         i_scrub_row,
    input  aux_col_t                                         i_scrub_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_BANK_IDX-1:0]                   i_rh_act_block,
    input  logic                                             i_rh_mitig_only,
    input  logic        [NUM_BANK_IDX-1:0]                   i_rq_hit_any,
    input  logic        [NUM_BANK_IDX-1:0]                   i_rq_hit_multi,
    input  logic        [NUM_BANK_IDX-1:0]                   i_wq_hit_any,
    input  logic        [NUM_BANK_IDX-1:0]                   i_wq_hit_multi,
    input  bank_state_t [NUM_BANK_IDX-1:0]                   i_bank_state,
    input  logic        [NUM_BANK_IDX-1:0]                   i_can_act,
    input  logic        [NUM_BANK_IDX-1:0]                   i_can_pre,
    input  logic        [NUM_BANK_IDX-1:0]                   i_can_rd,
    input  logic        [NUM_BANK_IDX-1:0]                   i_can_wr,
    input  logic        [NUM_BANK_IDX-1:0]                   i_ap_rd_ok,
    input  logic        [NUM_BANK_IDX-1:0]                   i_ap_wr_ok,
    input  logic        [NUM_BANK_IDX-1:0]                   i_reserve,
    input  logic        [   NUM_RANKS-1:0]                   i_can_preab,
    input  logic        [   NUM_RANKS-1:0]                   i_can_refab,
    input  logic        [   NUM_RANKS-1:0][BANKS_PER_BG-1:0] i_can_presb,
    input  logic        [   NUM_RANKS-1:0][BANKS_PER_BG-1:0] i_can_refsb,
    input  logic        [   NUM_RANKS-1:0]                   i_can_sre,
    input  logic        [   NUM_RANKS-1:0]                   i_can_srx,
    input  logic        [   NUM_RANKS-1:0]                   i_can_pde,
    input  logic        [   NUM_RANKS-1:0]                   i_can_pdx,
    input  logic        [   NUM_RANKS-1:0]                   i_rank_idle,
    input  logic        [   NUM_RANKS-1:0]                   i_asleep,
    input  logic        [   NUM_RANKS-1:0]                   i_ref_valid,
    input  row_cmd_e    [   NUM_RANKS-1:0]                   i_ref_cmd,
    input  logic        [   NUM_RANKS-1:0][      BANK_W-1:0] i_ref_index,
    input  logic        [   NUM_RANKS-1:0]                   i_ref_forced,
    input  logic                                             i_pwr_valid,
    input  logic                                             i_pwr_urgent,
    input  row_cmd_e                                         i_pwr_cmd,
    input  logic        [      RANK_W-1:0]                   i_pwr_rank,
    output logic                                             o_rd_col_take,
    output logic                                             o_rmw_col_take,
    output logic                                             o_wr_col_take,
    output logic                                             o_rec_col_take,
    output logic                                             o_scrub_col_take,
    output logic                                             o_rd_row_take,
    output logic                                             o_wq_row_take,
    output logic                                             o_rh_row_take,
    output logic                                             o_rec_row_take,
    output logic                                             o_scrub_row_take,
    output logic        [   NUM_RANKS-1:0]                   o_ref_take,
    output logic                                             o_pwr_take,
    output logic        [NUM_BANK_IDX-1:0]                   o_owned,
    output row_issue_t                                       o_row_pick,
    output col_issue_t                                       o_col_issue
);

  typedef enum logic [2:0] {
    COL_SEL_NONE,
    COL_SEL_REC,
    COL_SEL_RD,
    COL_SEL_RMW,
    COL_SEL_WR,
    COL_SEL_SCRUB
  } col_sel_e;

  typedef enum logic [3:0] {
    ROW_SEL_NONE,
    ROW_SEL_POWER,
    ROW_SEL_REFRESH,
    ROW_SEL_RH,
    ROW_SEL_REC,
    ROW_SEL_RD,
    ROW_SEL_WQ,
    ROW_SEL_SCRUB
  } row_sel_e;

  localparam int NUM_BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int RANK_SEL_W = (NUM_RANKS > 1) ? $clog2(NUM_RANKS) : 1;
  localparam int FRESH_CYCLES = 3;

  // Only the bank fields of an address are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_idx_t bank_of(input dram_addr_t addr);
    return {addr.rank, addr.bg, addr.bank};
  endfunction

  // Form a row command of a requester; the column is not sent
  function automatic row_issue_t row_issue_of(input row_cmd_e cmd, input dram_addr_t addr);
    row_issue_t issue;
    issue.cmd  = cmd;
    issue.rank = addr.rank;
    issue.bg   = addr.bg;
    issue.bank = addr.bank;
    issue.row  = addr.row;
    return issue;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Banks of awake ranks, and banks that the tracker or the recovery engine hold
  logic [NUM_BANK_IDX-1:0] awake;
  logic [NUM_BANK_IDX-1:0] held_rec;
  logic [NUM_BANK_IDX-1:0] held;
  logic [NUM_BANK_IDX-1:0] held_open;

  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      awake[b] = 1'b0;
      if (b < NUM_BANKS) begin
        awake[b] = !i_asleep[b/BANKS_PER_RANK];
      end
      held_rec[b]  = i_rec_hold.valid && (bank_of(i_rec_hold.addr) == bank_idx_t'(b));
      held[b]      = i_rh_act_block[b] || held_rec[b];
      held_open[b] = held[b] && i_bank_state[b].open;
    end
  end

  // Mask the banks of the registered row command
  // The tables show the command in row_issue_r only from the next cycle, so
  // in this cycle every command to the banks it acts on is refused. An ACT
  // also refuses every ACT of its rank, so the tracker counts each ACT of a
  // rank before the next is picked, and a REFsb every ACT and REFsb of its
  // rank. An ACT of the other rank may go, because the tracker stops it with
  // rh_mitig_only when the registered ACT could take the last trigger place.
  // The decode reads the register alone.
  logic [NUM_BANK_IDX-1:0] mask_bank;
  logic [NUM_RANKS-1:0] mask_act_rank;
  logic [NUM_RANKS-1:0] mask_refsb_rank;
  logic [NUM_RANKS-1:0] mask_rank;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] mask_index;

  always_comb begin
    mask_bank = '0;
    mask_act_rank = '0;
    mask_refsb_rank = '0;
    mask_rank = '0;
    mask_index = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic same_rank;
      logic same_bank;
      logic same_index;
      same_rank  = (i_row_issue_r.rank == RANK_W'(b / BANKS_PER_RANK));
      same_index = same_rank && (i_row_issue_r.bank == BANK_W'(b % BANKS_PER_BG));
      same_bank  = same_index && (i_row_issue_r.bg == BG_W'((b / BANKS_PER_BG) % NUM_BG));
      case (i_row_issue_r.cmd)
        ROW_NOP: mask_bank[b] = 1'b0;
        ROW_ACT, ROW_PRE: mask_bank[b] = same_bank;
        ROW_PRESB, ROW_REFSB: mask_bank[b] = same_index;
        default: mask_bank[b] = same_rank;
      endcase
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      mask_act_rank[r] = (i_row_issue_r.cmd == ROW_ACT) && (i_row_issue_r.rank == RANK_W'(r));
      mask_refsb_rank[r] = (i_row_issue_r.cmd == ROW_REFSB) && (i_row_issue_r.rank == RANK_W'(r));
      mask_rank[r] = |mask_bank[r*BANKS_PER_RANK+:BANKS_PER_RANK];
      for (int g = 0; g < NUM_BG; g++) begin
        for (int i = 0; i < BANKS_PER_BG; i++) begin
          mask_index[r][i] = mask_index[r][i] || mask_bank[r*BANKS_PER_RANK+g*BANKS_PER_BG+i];
        end
      end
    end
  end

  // Apply the mask to this cycle's eligibility
  logic [NUM_BANK_IDX-1:0] can_act;
  logic [NUM_BANK_IDX-1:0] can_pre;
  logic [NUM_BANK_IDX-1:0] can_rd;
  logic [NUM_BANK_IDX-1:0] can_wr;

  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      logic act_rank;
      logic refsb_rank;
      act_rank   = 1'b0;
      refsb_rank = 1'b0;
      if (b < NUM_BANKS) begin
        act_rank   = mask_act_rank[b/BANKS_PER_RANK];
        refsb_rank = mask_refsb_rank[b/BANKS_PER_RANK];
      end
      can_act[b] = i_can_act[b] && !mask_bank[b] && !act_rank && !refsb_rank;
      can_pre[b] = i_can_pre[b] && !mask_bank[b];
      can_rd[b]  = i_can_rd[b] && !mask_bank[b];
      can_wr[b]  = i_can_wr[b] && !mask_bank[b];
    end
  end

  // Owners of the open rows, kept below with the row slot
  typedef enum logic [1:0] {
    OWN_RD,
    OWN_WQ,
    OWN_SCRUB
  } own_src_e;

  logic [NUM_BANK_IDX-1:0] own_valid_r;
  logic [NUM_BANK_IDX-1:0] own_live;
  own_src_e [NUM_BANK_IDX-1:0] own_src_r;
  logic [NUM_BANK_IDX-1:0][WQ_IDX_W-1:0] own_idx_r;

  // Check column requests
  bank_idx_t rd_col_bank;
  bank_idx_t rmw_col_bank;
  bank_idx_t wr_col_bank;
  bank_idx_t rec_col_bank;
  bank_idx_t scrub_col_bank;
  logic rd_col_ok;
  logic rmw_col_ok;
  logic wr_col_ok;
  logic rec_col_ok;
  logic scrub_col_ok;

  assign rd_col_bank = bank_of(i_rd_col_cand.addr);
  assign rmw_col_bank = bank_of(i_rmw_col_cand.addr);
  assign wr_col_bank = bank_of(i_wr_col_cand.addr);
  assign rec_col_bank = bank_of(i_rec_col.addr);
  assign scrub_col_bank = bank_of(i_scrub_col.addr);

  // Refuse host requests on the blocked line in the cycle the block appears
  logic rd_blocked;
  logic rmw_blocked;
  logic wr_blocked;
  logic scrub_blocked;

  assign rd_blocked = i_blk.valid && (i_rd_col_cand.addr == i_blk.addr);
  assign rmw_blocked = i_blk.valid && (i_rmw_col_cand.addr == i_blk.addr);
  assign wr_blocked = i_blk.valid && (i_wr_col_cand.addr == i_blk.addr);
  assign scrub_blocked = i_blk.valid && (i_scrub_col.addr == i_blk.addr);

  // Find the rows of the requesters' column requests open
  logic rec_row_open;
  logic scrub_row_open;

  // Compare the requested row with every bank's row, then select one bit, so
  // the row compare runs beside the bank decode instead of after it
  logic [NUM_BANK_IDX-1:0] rec_row_match;
  logic [NUM_BANK_IDX-1:0] scrub_row_match;

  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      rec_row_match[b]   = i_bank_state[b].open && (i_bank_state[b].row == i_rec_col.addr.row);
      scrub_row_match[b] = i_bank_state[b].open && (i_bank_state[b].row == i_scrub_col.addr.row);
    end
  end

  assign rec_row_open = rec_row_match[rec_col_bank];
  assign scrub_row_open = scrub_row_match[scrub_col_bank];

  // Column commands stay off reserved banks so a forced precharge can go
  assign rd_col_ok = i_serving && !i_write_mode && !i_drain && i_rd_col_cand.valid &&
      i_rd_credit_ok && can_rd[rd_col_bank] && !i_reserve[rd_col_bank] && awake[rd_col_bank] &&
      !rd_blocked;
  assign rmw_col_ok = i_serving && i_rmw_col_cand.valid && i_rd_credit_ok &&
      can_rd[rmw_col_bank] && !i_reserve[rmw_col_bank] && awake[rmw_col_bank] && !rmw_blocked;
  assign wr_col_ok = i_serving && i_write_mode && i_wr_col_cand.valid && can_wr[wr_col_bank] &&
      !i_reserve[wr_col_bank] && awake[wr_col_bank] && !wr_blocked;
  assign rec_col_ok = i_serving && i_rec_col.valid && rec_row_open &&
      !i_reserve[rec_col_bank] && awake[rec_col_bank] &&
      ((i_rec_col.cmd == COL_RD) ? (can_rd[rec_col_bank] && i_rd_credit_ok) :
                                   can_wr[rec_col_bank]);
  assign scrub_col_ok = i_serving && !i_drain && i_scrub_col.valid && (i_scrub_col.cmd == COL_RD) &&
      scrub_row_open && i_rd_credit_ok && can_rd[scrub_col_bank] &&
      !i_reserve[scrub_col_bank] && awake[scrub_col_bank] && !scrub_blocked;

  // Arbitrate the column slot
  col_sel_e col_sel;

  always_comb begin
    col_sel = COL_SEL_NONE;
    if (scrub_col_ok) begin
      col_sel = COL_SEL_SCRUB;
    end
    if (!i_write_mode) begin
      if (rmw_col_ok && i_rmw_col_cand.urgent) begin
        col_sel = COL_SEL_RMW;
      end else if (rd_col_ok) begin
        col_sel = COL_SEL_RD;
      end else if (rmw_col_ok) begin
        col_sel = COL_SEL_RMW;
      end
    end else begin
      if (wr_col_ok) begin
        col_sel = COL_SEL_WR;
      end else if (rmw_col_ok) begin
        col_sel = COL_SEL_RMW;
      end
    end
    if (rec_col_ok) begin
      col_sel = COL_SEL_REC;
    end
  end

  // Keep the banks of the last ACTs
  // One shift register serves two uses. The tracker holds the bank of another
  // requester's ACT from the cycle after its broadcast until its verdict,
  // four cycles, to keep further ACTs off it. It has opened no row there, so
  // a column command to the bank may still carry auto-precharge, and without
  // this the read of an ACT at the reference T_RCD would always lose it. The
  // queues see new row hits only through the registered bank_has_hit, so a
  // host precharge of a bank is also held off for three cycles after its ACT,
  // or it would close the row before its hits show.
  localparam int RECENT_CYCLES = 4;

  logic [RECENT_CYCLES-1:0] recent_act_r;
  logic [RECENT_CYCLES-1:0] recent_other_r;
  bank_idx_t [RECENT_CYCLES-1:0] recent_bank_r;
  logic [NUM_BANK_IDX-1:0] counting;
  logic [NUM_BANK_IDX-1:0] fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_act_r   <= '0;
      recent_other_r <= '0;
    end else begin
      recent_act_r   <= {recent_act_r[RECENT_CYCLES-2:0], (i_row_issue_r.cmd == ROW_ACT)};
      recent_other_r <= {recent_other_r[RECENT_CYCLES-2:0], !i_rh_taken};
    end
  end

  always_ff @(posedge i_clk) begin
    recent_bank_r <= {
      recent_bank_r[RECENT_CYCLES-2:0], {i_row_issue_r.rank, i_row_issue_r.bg, i_row_issue_r.bank}
    };
  end

  always_comb begin
    counting = '0;
    fresh = '0;
    for (int k = 0; k < RECENT_CYCLES; k++) begin
      if (recent_act_r[k] && recent_other_r[k]) begin
        counting[recent_bank_r[k]] = 1'b1;
      end
      if (recent_act_r[k] && (k < FRESH_CYCLES)) begin
        fresh[recent_bank_r[k]] = 1'b1;
      end
    end
  end

  // Find the auto-precharge of each column request
  // Each request looks up its own bank, beside its check, so the issued
  // command only selects a finished bit. Auto-precharge needs no other hit on
  // the row, a bank that nobody holds and no scrub read that owns the row. The
  // reads held by a drain do not count as hits, so the drain's writes are not
  // kept off their banks.
  logic [NUM_BANK_IDX-1:0] rq_hit_live;
  logic [NUM_BANK_IDX-1:0] scrub_owned;
  logic [NUM_BANK_IDX-1:0] ap_held;
  logic [NUM_BANK_IDX-1:0] ap_kept;
  logic rd_ap;
  logic rmw_ap;
  logic wr_ap;
  logic rec_ap;
  logic scrub_ap;

  assign rq_hit_live = i_drain ? '0 : i_rq_hit_any;

  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      scrub_owned[b] = own_live[b] && (own_src_r[b] == OWN_SCRUB);
    end
  end

  assign ap_held = (i_rh_act_block & ~counting) | held_rec;
  assign ap_kept = ap_held | scrub_owned;
  assign rd_ap = !i_rq_hit_multi[rd_col_bank] && !i_wq_hit_any[rd_col_bank] &&
      !ap_kept[rd_col_bank] && i_ap_rd_ok[rd_col_bank];
  assign rmw_ap = !i_wq_hit_multi[rmw_col_bank] && !rq_hit_live[rmw_col_bank] &&
      !ap_kept[rmw_col_bank] && i_ap_rd_ok[rmw_col_bank];
  assign wr_ap = !i_wq_hit_multi[wr_col_bank] && !rq_hit_live[wr_col_bank] &&
      !ap_kept[wr_col_bank] && i_ap_wr_ok[wr_col_bank];
  assign rec_ap = !rq_hit_live[rec_col_bank] && !i_wq_hit_any[rec_col_bank] &&
      !ap_kept[rec_col_bank] &&
      ((i_rec_col.cmd == COL_WR) ? i_ap_wr_ok[rec_col_bank] : i_ap_rd_ok[rec_col_bank]);
  assign scrub_ap = !rq_hit_live[scrub_col_bank] && !i_wq_hit_any[scrub_col_bank] &&
      !ap_held[scrub_col_bank] && i_ap_rd_ok[scrub_col_bank];

  // Form the column command
  bank_idx_t col_bank;

  always_comb begin
    col_bank = rd_col_bank;
    o_col_issue = '0;
    o_col_issue.cmd = COL_RD;
    o_col_issue.src = SRC_HOST;
    o_col_issue.rank = i_rd_col_cand.addr.rank;
    o_col_issue.bg = i_rd_col_cand.addr.bg;
    o_col_issue.bank = i_rd_col_cand.addr.bank;
    o_col_issue.col = i_rd_col_cand.addr.col;
    o_col_issue.idx = i_rd_col_cand.idx;
    o_col_issue.ap = rd_ap;
    case (col_sel)
      COL_SEL_RMW: begin
        col_bank = rmw_col_bank;
        o_col_issue.src = SRC_RMW;
        o_col_issue.rank = i_rmw_col_cand.addr.rank;
        o_col_issue.bg = i_rmw_col_cand.addr.bg;
        o_col_issue.bank = i_rmw_col_cand.addr.bank;
        o_col_issue.col = i_rmw_col_cand.addr.col;
        o_col_issue.idx = i_rmw_col_cand.idx;
        o_col_issue.ap = rmw_ap;
      end
      COL_SEL_WR: begin
        col_bank = wr_col_bank;
        o_col_issue.cmd = COL_WR;
        o_col_issue.rank = i_wr_col_cand.addr.rank;
        o_col_issue.bg = i_wr_col_cand.addr.bg;
        o_col_issue.bank = i_wr_col_cand.addr.bank;
        o_col_issue.col = i_wr_col_cand.addr.col;
        o_col_issue.idx = i_wr_col_cand.idx;
        o_col_issue.ap = wr_ap;
      end
      COL_SEL_REC: begin
        col_bank = rec_col_bank;
        o_col_issue.cmd = i_rec_col.cmd;
        o_col_issue.raw = i_rec_col.raw;
        o_col_issue.src = SRC_RECOVERY;
        o_col_issue.rank = i_rec_col.addr.rank;
        o_col_issue.bg = i_rec_col.addr.bg;
        o_col_issue.bank = i_rec_col.addr.bank;
        o_col_issue.col = i_rec_col.addr.col;
        o_col_issue.idx = '0;
        o_col_issue.ap = rec_ap;
      end
      COL_SEL_SCRUB: begin
        col_bank = scrub_col_bank;
        o_col_issue.src = SRC_SCRUB;
        o_col_issue.rank = i_scrub_col.addr.rank;
        o_col_issue.bg = i_scrub_col.addr.bg;
        o_col_issue.bank = i_scrub_col.addr.bank;
        o_col_issue.col = i_scrub_col.addr.col;
        o_col_issue.idx = '0;
        o_col_issue.ap = scrub_ap;
      end
      default: begin
      end
    endcase
    o_col_issue.valid = (col_sel != COL_SEL_NONE);
  end

  assign o_rd_col_take = (col_sel == COL_SEL_RD);
  assign o_rmw_col_take = (col_sel == COL_SEL_RMW);
  assign o_wr_col_take = (col_sel == COL_SEL_WR);
  assign o_rec_col_take = (col_sel == COL_SEL_REC);
  assign o_scrub_col_take = (col_sel == COL_SEL_SCRUB);

  // Find the banks and ranks of this cycle's column command from the takes
  // The row slot reads these instead of the muxed column command, so the
  // address compares run beside the column checks and only the takes come late.
  logic [NUM_RANKS-1:0] col_rank;

  function automatic logic col_on_bank(
      input bank_idx_t bank, input logic rd_take, input logic rmw_take, input logic wr_take,
      input logic rec_take, input logic scrub_take, input bank_idx_t rd_bank,
      input bank_idx_t rmw_bank, input bank_idx_t wr_bank, input bank_idx_t rec_bank,
      input bank_idx_t scrub_bank);
    return (rd_take && (rd_bank == bank)) || (rmw_take && (rmw_bank == bank)) ||
        (wr_take && (wr_bank == bank)) || (rec_take && (rec_bank == bank)) ||
        (scrub_take && (scrub_bank == bank));
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      col_rank[r] = (o_rd_col_take && (i_rd_col_cand.addr.rank == RANK_W'(r))) ||
          (o_rmw_col_take && (i_rmw_col_cand.addr.rank == RANK_W'(r))) ||
          (o_wr_col_take && (i_wr_col_cand.addr.rank == RANK_W'(r))) ||
          (o_rec_col_take && (i_rec_col.addr.rank == RANK_W'(r))) ||
          (o_scrub_col_take && (i_scrub_col.addr.rank == RANK_W'(r)));
    end
  end

  // Keep the owner of each bank's open row
  // A row opened by a host queue or the scrubber stays with the request that
  // opened it until that request's column command. With T_RCD above T_RAS two
  // urgent requests to one bank would otherwise close each other's row
  // before either column command, forever. Only registered bits reach the
  // slot checks, so the owner adds nothing to the path into the row issue.
  logic [NUM_BANK_IDX-1:0] own_valid_nxt;
  logic [NUM_BANKS-1:0] own_col_done;
  logic [NUM_BANK_IDX-1:0][OWN_W-1:0] own_age_r;
  logic own_set;
  logic own_set_r;
  own_src_e own_set_src;
  own_src_e own_set_src_r;
  logic [WQ_IDX_W-1:0] own_set_idx;
  logic [WQ_IDX_W-1:0] own_set_idx_r;
  bank_idx_t issue_bank;

  // Set the owner from row_issue_r, as the bank table takes the ACT
  assign own_set = (o_rd_row_take && (i_rd_row_cand.cmd == ROW_ACT)) ||
      (o_wq_row_take && (i_wq_row_cand.cmd == ROW_ACT)) ||
      (o_scrub_row_take && (i_scrub_row.cmd == ROW_ACT));
  assign issue_bank = {i_row_issue_r.rank, i_row_issue_r.bg, i_row_issue_r.bank};

  always_comb begin
    own_set_src = OWN_SCRUB;
    own_set_idx = '0;
    if (o_rd_row_take) begin
      own_set_src = OWN_RD;
      own_set_idx = i_rd_row_cand.idx;
    end else if (o_wq_row_take) begin
      own_set_src = OWN_WQ;
      own_set_idx = i_wq_row_cand.idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_set_r <= 1'b0;
    end else begin
      own_set_r <= own_set;
    end
  end

  always_ff @(posedge i_clk) begin
    own_set_src_r <= own_set_src;
    own_set_idx_r <= own_set_idx;
  end

  // Release a row at its owner's column command, at a close, when a drain
  // refuses the owner, and at the age limit
  // A host owner keeps its row across a turn of the direction: dropping it
  // there let a starved read and an aged write close each other's row while
  // the direction turned every cycle.
  always_comb begin
    own_valid_nxt = '0;
    own_col_done  = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic col_done;
      logic drain_off;
      logic expired;
      case (own_src_r[b])
        OWN_RD: begin
          col_done  = o_rd_col_take && (i_rd_col_cand.idx == own_idx_r[b]);
          drain_off = i_drain;
        end
        OWN_WQ: begin
          col_done = (o_wr_col_take && (i_wr_col_cand.idx == own_idx_r[b])) ||
              (o_rmw_col_take && (i_rmw_col_cand.idx == own_idx_r[b]));
          drain_off = 1'b0;
        end
        default: begin
          col_done  = o_scrub_col_take;
          drain_off = i_drain;
        end
      endcase
      col_done = col_done && (col_bank == bank_idx_t'(b));
      own_col_done[b] = col_done;
      expired = (own_age_r[b] >= i_own_limit);
      own_valid_nxt[b] = own_valid_r[b] && i_bank_state[b].open && !col_done && !drain_off &&
          !expired;
      if (own_set_r && (issue_bank == bank_idx_t'(b)) && !(i_drain && (own_set_src_r != OWN_WQ)))
      begin
        own_valid_nxt[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_valid_r <= '0;
    end else begin
      own_valid_r <= own_valid_nxt;
    end
  end

  // Tie the owners of banks past the built ranks
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      if (b >= NUM_BANKS) begin
        own_src_r[b] <= OWN_RD;
        own_idx_r[b] <= '0;
        own_age_r[b] <= '0;
      end else if (own_set_r && (issue_bank == bank_idx_t'(b))) begin
        own_src_r[b] <= own_set_src_r;
        own_idx_r[b] <= own_set_idx_r;
        own_age_r[b] <= '0;
      end else if (own_age_r[b] != '1) begin
        own_age_r[b] <= own_age_r[b] + 1'b1;
      end
    end
  end

  assign o_owned = own_valid_r;

  // Drop read and scrub owners in every cycle of a drain, its first included
  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      own_live[b] = own_valid_r[b] && !(i_drain && (own_src_r[b] != OWN_WQ));
    end
  end

  // Row eligibility of each requester class
  // A held bank takes no ACT or PRE from a requester below its owner, and
  // while the tracker asks for it only its own ACTs go.
  logic [NUM_BANK_IDX-1:0] rh_act_ok;
  logic [NUM_BANK_IDX-1:0] rh_pre_ok;
  logic [NUM_BANK_IDX-1:0] rec_act_ok;
  logic [NUM_BANK_IDX-1:0] rec_pre_ok;
  logic [NUM_BANK_IDX-1:0] low_act_ok;
  logic [NUM_BANK_IDX-1:0] low_pre_ok;
  logic [NUM_BANK_IDX-1:0] host_pre_ok;
  logic [NUM_BANK_IDX-1:0] scrub_pre_ok;

  assign rh_act_ok = can_act & awake;
  assign rh_pre_ok = can_pre & awake;
  assign rec_act_ok = rh_act_ok & ~i_rh_act_block & {NUM_BANK_IDX{!i_rh_mitig_only}};
  assign rec_pre_ok = rh_pre_ok & ~i_rh_act_block;
  assign low_act_ok = rec_act_ok & ~held_rec;
  assign low_pre_ok = rec_pre_ok & ~held_rec;
  assign host_pre_ok = low_pre_ok & ~fresh & ~own_live;
  assign scrub_pre_ok = low_pre_ok & ~own_live;

  // Check row requests
  // Only the command and the bank fields of a request are read. A PRE waits
  // for a column command to its bank in the same cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic row_req_ok(input logic valid, input row_cmd_e cmd,
                                      input dram_addr_t addr, input logic [NUM_BANK_IDX-1:0] act_ok,
                                      input logic [NUM_BANK_IDX-1:0] pre_ok, input logic col_here);
    bank_idx_t bank;
    bank = bank_of(addr);
    return valid && (((cmd == ROW_ACT) && act_ok[bank]) ||
                     ((cmd == ROW_PRE) && pre_ok[bank] && !col_here));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic rh_col_here;
  logic rec_col_here;
  logic rd_col_here;
  logic wq_col_here;
  logic scrub_col_here;

  assign rh_col_here = col_on_bank(
      bank_of(
          i_rh_row.addr
      ),
      o_rd_col_take,
      o_rmw_col_take,
      o_wr_col_take,
      o_rec_col_take,
      o_scrub_col_take,
      rd_col_bank,
      rmw_col_bank,
      wr_col_bank,
      rec_col_bank,
      scrub_col_bank
  );
  assign rec_col_here = col_on_bank(
      bank_of(
          i_rec_row.addr
      ),
      o_rd_col_take,
      o_rmw_col_take,
      o_wr_col_take,
      o_rec_col_take,
      o_scrub_col_take,
      rd_col_bank,
      rmw_col_bank,
      wr_col_bank,
      rec_col_bank,
      scrub_col_bank
  );
  assign rd_col_here = col_on_bank(
      bank_of(
          i_rd_row_cand.addr
      ),
      o_rd_col_take,
      o_rmw_col_take,
      o_wr_col_take,
      o_rec_col_take,
      o_scrub_col_take,
      rd_col_bank,
      rmw_col_bank,
      wr_col_bank,
      rec_col_bank,
      scrub_col_bank
  );
  assign wq_col_here = col_on_bank(
      bank_of(
          i_wq_row_cand.addr
      ),
      o_rd_col_take,
      o_rmw_col_take,
      o_wr_col_take,
      o_rec_col_take,
      o_scrub_col_take,
      rd_col_bank,
      rmw_col_bank,
      wr_col_bank,
      rec_col_bank,
      scrub_col_bank
  );
  assign scrub_col_here = col_on_bank(
      bank_of(
          i_scrub_row.addr
      ),
      o_rd_col_take,
      o_rmw_col_take,
      o_wr_col_take,
      o_rec_col_take,
      o_scrub_col_take,
      rd_col_bank,
      rmw_col_bank,
      wr_col_bank,
      rec_col_bank,
      scrub_col_bank
  );

  logic rh_row_ok;
  logic rec_row_ok;
  logic rd_row_ok;
  logic wq_row_ok;
  logic scrub_row_ok;

  // The tracker, the recovery engine and the scrubber see their row take a
  // cycle after the pick, beside the broadcast, and present the same request
  // in that cycle, which is refused.
  assign rh_row_ok = i_serving && !i_rh_taken && row_req_ok(
      i_rh_row.valid, i_rh_row.cmd, i_rh_row.addr, rh_act_ok, rh_pre_ok, rh_col_here
  );
  assign rec_row_ok = i_serving && !i_rec_taken && row_req_ok(
      i_rec_row.valid, i_rec_row.cmd, i_rec_row.addr, rec_act_ok, rec_pre_ok, rec_col_here
  );
  assign rd_row_ok = i_serving && !i_drain && (!i_write_mode || i_rd_row_cand.urgent) && row_req_ok(
      i_rd_row_cand.valid,
      i_rd_row_cand.cmd,
      i_rd_row_cand.addr,
      low_act_ok,
      host_pre_ok,
      rd_col_here
  );
  assign wq_row_ok = i_serving && row_req_ok(
      i_wq_row_cand.valid,
      i_wq_row_cand.cmd,
      i_wq_row_cand.addr,
      low_act_ok,
      host_pre_ok,
      wq_col_here
  );
  assign scrub_row_ok = i_serving && !i_drain && !i_scrub_taken && row_req_ok(
      i_scrub_row.valid, i_scrub_row.cmd, i_scrub_row.addr, low_act_ok, scrub_pre_ok, scrub_col_here
  );

  // Check refresh requests against this cycle's column command and the held banks
  // A refresh below its limit also leaves owned rows open.
  logic [NUM_RANKS-1:0] ref_ok;
  logic [NUM_BANK_IDX-1:0] kept_open;

  assign kept_open = held_open | own_live;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic col_index;
      logic rank_held;
      logic index_held;
      logic index_masked;
      col_index = (o_rd_col_take && (i_rd_col_cand.addr.rank == RANK_W'(r)) &&
                   (i_rd_col_cand.addr.bank == i_ref_index[r])) ||
          (o_rmw_col_take && (i_rmw_col_cand.addr.rank == RANK_W'(r)) &&
           (i_rmw_col_cand.addr.bank == i_ref_index[r])) ||
          (o_wr_col_take && (i_wr_col_cand.addr.rank == RANK_W'(r)) &&
           (i_wr_col_cand.addr.bank == i_ref_index[r])) ||
          (o_rec_col_take && (i_rec_col.addr.rank == RANK_W'(r)) &&
           (i_rec_col.addr.bank == i_ref_index[r])) ||
          (o_scrub_col_take && (i_scrub_col.addr.rank == RANK_W'(r)) &&
           (i_scrub_col.addr.bank == i_ref_index[r]));
      rank_held = |kept_open[r*BANKS_PER_RANK+:BANKS_PER_RANK];
      index_held = 1'b0;
      for (int g = 0; g < NUM_BG; g++) begin
        index_held = index_held || kept_open[r*BANKS_PER_RANK+g*BANKS_PER_BG+int'(i_ref_index[r])];
      end
      index_masked = mask_index[r][i_ref_index[r]];
      case (i_ref_cmd[r])
        ROW_PREAB:
        ref_ok[r] = i_can_preab[r] && !col_rank[r] && !mask_rank[r] &&
            (i_ref_forced[r] || !rank_held);
        ROW_REFAB: ref_ok[r] = i_can_refab[r] && !col_rank[r] && !mask_rank[r];
        ROW_PRESB:
        ref_ok[r] = i_can_presb[r][i_ref_index[r]] && !col_index && !index_masked &&
            (i_ref_forced[r] || !index_held);
        ROW_REFSB:
        ref_ok[r] = i_can_refsb[r][i_ref_index[r]] && !col_index && !index_masked &&
            !mask_refsb_rank[r];
        default: ref_ok[r] = 1'b0;
      endcase
      ref_ok[r] = ref_ok[r] && i_ref_valid[r] && !i_asleep[r];
    end
  end

  // Check the registered request of power control
  // The request was formed a cycle before, so a PDE also needs its rank still
  // idle, and PREab and SRE need the drain still high. Power control withdraws
  // an SRX that a drain does not need. A PDE is the only request that is not
  // urgent, so the idle check of its rank stays off the urgent slot.
  logic pwr_low_ok;
  logic pwr_urgent_ok;

  always_comb begin
    pwr_low_ok = 1'b0;
    pwr_urgent_ok = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic free;
      logic cmd_ok;
      free = !mask_rank[r] && !col_rank[r];
      case (i_pwr_cmd)
        ROW_PREAB: cmd_ok = i_can_preab[r] && free && i_drain;
        ROW_SRE:   cmd_ok = i_can_sre[r] && free && i_drain;
        ROW_PDX:   cmd_ok = i_can_pdx[r] && !mask_rank[r];
        ROW_SRX:   cmd_ok = i_can_srx[r] && !mask_rank[r];
        default:   cmd_ok = 1'b0;
      endcase
      if (i_pwr_rank == RANK_W'(r)) begin
        pwr_low_ok = i_pwr_valid && !i_pwr_urgent && (i_pwr_cmd == ROW_PDE) && i_can_pde[r] &&
            i_rank_idle[r] && free;
        pwr_urgent_ok = i_pwr_valid && i_pwr_urgent && cmd_ok;
      end
    end
  end

  // Arbitrate the row slot
  row_sel_e row_sel;
  logic [RANK_SEL_W-1:0] row_rank;

  always_comb begin
    row_sel  = ROW_SEL_NONE;
    row_rank = '0;

    // Low priority first, so the last match wins
    if (pwr_low_ok) begin
      row_sel = ROW_SEL_POWER;
    end
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (ref_ok[r] && !i_ref_forced[r]) begin
        row_sel  = ROW_SEL_REFRESH;
        row_rank = RANK_SEL_W'(r);
      end
    end
    if (scrub_row_ok) begin
      row_sel = ROW_SEL_SCRUB;
    end

    // A starved read goes first so that an urgent RMW cannot keep reopening
    // a bank that the older read has to precharge
    if (wq_row_ok) begin
      row_sel = ROW_SEL_WQ;
    end
    if (rd_row_ok) begin
      row_sel = ROW_SEL_RD;
    end
    if (wq_row_ok && i_wq_row_cand.urgent) begin
      row_sel = ROW_SEL_WQ;
    end
    if (!i_write_mode && rd_row_ok && i_rd_row_cand.urgent) begin
      row_sel = ROW_SEL_RD;
    end

    if (rec_row_ok) begin
      row_sel = ROW_SEL_REC;
    end
    if (rh_row_ok) begin
      row_sel = ROW_SEL_RH;
    end
    if (pwr_urgent_ok) begin
      row_sel = ROW_SEL_POWER;
    end
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (ref_ok[r] && i_ref_forced[r]) begin
        row_sel  = ROW_SEL_REFRESH;
        row_rank = RANK_SEL_W'(r);
      end
    end
  end

  // Form the row command
  always_comb begin
    o_row_pick = '0;
    case (row_sel)
      ROW_SEL_POWER: begin
        o_row_pick.cmd  = i_pwr_cmd;
        o_row_pick.rank = i_pwr_rank;
      end
      ROW_SEL_REFRESH: begin
        o_row_pick.rank = RANK_W'(row_rank);
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (row_rank == RANK_SEL_W'(r)) begin
            o_row_pick.cmd  = i_ref_cmd[r];
            o_row_pick.bank = i_ref_index[r];
          end
        end
      end
      ROW_SEL_RH:    o_row_pick = row_issue_of(i_rh_row.cmd, i_rh_row.addr);
      ROW_SEL_REC:   o_row_pick = row_issue_of(i_rec_row.cmd, i_rec_row.addr);
      ROW_SEL_RD:    o_row_pick = row_issue_of(i_rd_row_cand.cmd, i_rd_row_cand.addr);
      ROW_SEL_WQ:    o_row_pick = row_issue_of(i_wq_row_cand.cmd, i_wq_row_cand.addr);
      ROW_SEL_SCRUB: o_row_pick = row_issue_of(i_scrub_row.cmd, i_scrub_row.addr);
      default: begin
        o_row_pick.cmd = ROW_NOP;
      end
    endcase
  end

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      o_ref_take[r] = (row_sel == ROW_SEL_REFRESH) && (row_rank == RANK_SEL_W'(r));
    end
  end

  assign o_pwr_take = (row_sel == ROW_SEL_POWER);
  assign o_rh_row_take = (row_sel == ROW_SEL_RH);
  assign o_rec_row_take = (row_sel == ROW_SEL_REC);
  assign o_rd_row_take = (row_sel == ROW_SEL_RD);
  assign o_wq_row_take = (row_sel == ROW_SEL_WQ);
  assign o_scrub_row_take = (row_sel == ROW_SEL_SCRUB);

`ifndef SYNTHESIS
`ifndef FORMAL
  logic row_is_rank_wide;
  logic row_is_index;
  logic row_is_act;
  logic row_is_bank;
  logic host_col;
  bank_idx_t row_bank;

  assign row_is_rank_wide = (o_row_pick.cmd == ROW_PREAB) || (o_row_pick.cmd == ROW_REFAB) ||
      (o_row_pick.cmd == ROW_SRE) || (o_row_pick.cmd == ROW_PDE) ||
      (o_row_pick.cmd == ROW_SRX) || (o_row_pick.cmd == ROW_PDX);
  assign row_is_index = (o_row_pick.cmd == ROW_PRESB) || (o_row_pick.cmd == ROW_REFSB);
  assign row_is_act = (o_row_pick.cmd == ROW_ACT);
  assign row_is_bank = row_is_act || (o_row_pick.cmd == ROW_PRE);
  assign row_bank = {o_row_pick.rank, o_row_pick.bg, o_row_pick.bank};
  assign host_col = o_rd_col_take || o_rmw_col_take || o_wr_col_take;

  // Find the row that the column command's request wants
  row_t col_row;

  always_comb begin
    col_row = i_rd_col_cand.addr.row;
    if (o_rmw_col_take) begin
      col_row = i_rmw_col_cand.addr.row;
    end else if (o_wr_col_take) begin
      col_row = i_wr_col_cand.addr.row;
    end else if (o_rec_col_take) begin
      col_row = i_rec_col.addr.row;
    end else if (o_scrub_col_take) begin
      col_row = i_scrub_col.addr.row;
    end
  end

  // Every column command reaches the row of its request
  a_col_reaches_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid |-> i_bank_state[col_bank].open && (i_bank_state[col_bank].row == col_row))
  else
    $error(
        "column command to bank %0d reaches row %0h, wanted %0h",
        col_bank,
        i_bank_state[col_bank].row,
        col_row
    );

  // An ACT in row_issue_r leaves its bank open on its row
  bank_idx_t registered_bank;

  assign registered_bank = {i_row_issue_r.rank, i_row_issue_r.bg, i_row_issue_r.bank};

  a_act_opens_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_row_issue_r.cmd == ROW_ACT) |=> i_bank_state[$past(
      registered_bank
  )].open && (i_bank_state[$past(
      registered_bank
  )].row == $past(
      i_row_issue_r.row
  )))
  else $error("ACT did not leave its bank open on its row");

  // Nothing goes to a bank that the registered row command acts on
  a_mask_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid |-> !mask_bank[col_bank])
  else $error("column command to bank %0d in the cycle after a row command to it", col_bank);

  a_mask_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_is_bank |-> !mask_bank[row_bank])
  else $error("row command to bank %0d in the cycle after a row command to it", row_bank);

  a_mask_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_is_act |-> !mask_act_rank[o_row_pick.rank])
  else $error("ACT to rank %0d in the cycle after another ACT of the rank", o_row_pick.rank);

  a_mask_refsb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (row_is_act || (o_row_pick.cmd == ROW_REFSB)) |-> !mask_refsb_rank[o_row_pick.rank])
  else $error("ACT or REFsb to rank %0d in the cycle after its REFsb", o_row_pick.rank);

  a_mask_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_is_index |-> !mask_index[o_row_pick.rank][o_row_pick.bank])
  else $error("PREsb or REFsb to a bank index that the registered command masks");

  a_mask_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_is_rank_wide |-> !mask_rank[o_row_pick.rank])
  else $error("rank-wide command to rank %0d that the registered command masks", o_row_pick.rank);

  a_col_rank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && row_is_rank_wide |-> (o_col_issue.rank != o_row_pick.rank))
  else $error("column command to a rank that takes a rank-wide command");

  a_col_index_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && row_is_index && (o_col_issue.rank == o_row_pick.rank) |->
      (o_col_issue.bank != o_row_pick.bank))
  else $error("column command to a bank index that takes PREsb or REFsb");

  a_col_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && row_is_bank |-> (col_bank != row_bank))
  else $error("row and column command to one bank in one cycle");

  a_read_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && (o_col_issue.cmd == COL_RD) |-> i_rd_credit_ok)
  else $error("RD issued without a read credit");

  a_reserved_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_is_act |-> !i_reserve[row_bank])
  else $error("ACT to a bank reserved by a forced refresh");

  a_reserved_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid |-> !i_reserve[col_bank])
  else $error("column command to a bank reserved by a forced refresh");

  a_asleep_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_row_pick.cmd != ROW_NOP) && i_asleep[o_row_pick.rank] |-> o_pwr_take)
  else $error("command of another requester to a rank that power control holds");

  a_asleep_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid |-> !i_asleep[o_col_issue.rank])
  else $error("column command to a rank that power control holds");

  a_pde_not_urgent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pwr_valid |-> (i_pwr_urgent == (i_pwr_cmd != ROW_PDE)))
  else $error("power request %s with urgent flag %0b", i_pwr_cmd.name(), i_pwr_urgent);

  a_blocked_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_col && i_blk.valid |->
      !((o_rd_col_take && (i_rd_col_cand.addr == i_blk.addr)) ||
        (o_rmw_col_take && (i_rmw_col_cand.addr == i_blk.addr)) ||
        (o_wr_col_take && (i_wr_col_cand.addr == i_blk.addr))))
  else $error("host column command on the blocked line");

  a_tracker_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_is_act && (i_rh_act_block[row_bank] || i_rh_mitig_only) |-> o_rh_row_take)
  else $error("ACT of another requester to bank %0d while the tracker blocks it", row_bank);

  a_held_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_is_bank && held_rec[row_bank] |-> o_rh_row_take || o_rec_row_take)
  else $error("row command of a lower requester to the bank recovery holds");

  // A held bank stays as its holder left it: only the holder or a requester
  // above it closes it
  logic [NUM_BANKS-1:0] closing;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_idx_t bank;
      bank = bank_idx_t'(b);
      closing[b] = ((o_row_pick.cmd == ROW_PRE) && (row_bank == bank)) ||
          ((o_row_pick.cmd == ROW_PRESB) && (o_row_pick.rank == bank[BANK_IDX_W-1-:RANK_W]) &&
           (o_row_pick.bank == bank[BANK_W-1:0])) ||
          ((o_row_pick.cmd == ROW_PREAB) && (o_row_pick.rank == bank[BANK_IDX_W-1-:RANK_W])) ||
          (o_col_issue.valid && o_col_issue.ap && (col_bank == bank) && !counting[b]);
    end
  end

  // An auto-precharge closes a bank that the tracker holds only while it
  // counts the ACT of another requester
  a_ap_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && o_col_issue.ap |->
      !held_rec[col_bank] && (!i_rh_act_block[col_bank] || counting[col_bank]))
  else $error("auto-precharge on bank %0d that the tracker or the recovery engine holds", col_bank);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    a_held_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_open[b] && closing[b] |->
        o_rh_row_take || (o_rec_row_take && !i_rh_act_block[b]) || o_pwr_take ||
        (|(o_ref_take & i_ref_forced)))
    else $error("held bank %0d closed by a requester below its holder", b);

    a_owned_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        own_live[b] && closing[b] |->
        o_rh_row_take || o_rec_row_take || o_pwr_take || (|(o_ref_take & i_ref_forced)) ||
        own_col_done[b])
    else $error("owned row of bank %0d closed by another request", b);
  end

  a_drain_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain |-> !o_rd_col_take && !o_rd_row_take && !o_scrub_col_take && !o_scrub_row_take)
  else $error("host read or scrub command in drain mode");

  a_requesters_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_col_issue.valid || o_rd_row_take || o_wq_row_take || o_rh_row_take || o_rec_row_take ||
       o_scrub_row_take || (|o_ref_take)) |-> i_serving)
  else $error("command before start-up has finished");
`endif
`endif

endmodule
