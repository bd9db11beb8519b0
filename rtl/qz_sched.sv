// DRAM command scheduler

module qz_sched
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  timing_t                        i_timing,
    // The starvation and write-age caps are applied by the queues
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_cfg_t                     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Start-up
    input  logic                           i_enable,
    input  start_mode_e                    i_start_mode,
    input  logic                           i_phy_init_done,
    output logic                           o_running,
    // Candidates and takes; the row of a column candidate and the column of a
    // row candidate are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  col_cand_t                      i_rd_col_cand,
    input  row_cand_t                      i_rd_row_cand,
    input  col_cand_t                      i_wr_col_cand,
    input  col_cand_t                      i_rmw_col_cand,
    input  row_cand_t                      i_wq_row_cand,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_rd_col_take,
    output logic                           o_rd_row_take,
    output logic                           o_wr_col_take,
    output logic                           o_rmw_col_take,
    output logic                           o_wq_row_take,
    // Row hits and queue status
    input  logic        [NUM_BANK_IDX-1:0] i_rq_hit_any,
    input  logic        [NUM_BANK_IDX-1:0] i_rq_hit_multi,
    input  logic        [NUM_BANK_IDX-1:0] i_wq_hit_any,
    input  logic        [NUM_BANK_IDX-1:0] i_wq_hit_multi,
    output logic        [NUM_BANK_IDX-1:0] o_bank_has_hit,
    input  logic        [ QUEUE_CNT_W-1:0] i_rq_dram_reads,
    input  logic                           i_rq_starved,
    input  logic        [ QUEUE_CNT_W-1:0] i_wq_occupancy,
    input  logic                           i_wq_aged,
    output logic                           o_write_mode,
    // Bank table and eligibility
    output bank_state_t [NUM_BANK_IDX-1:0] o_bank_state,
    output logic        [NUM_BANK_IDX-1:0] o_can_act,
    output logic        [NUM_BANK_IDX-1:0] o_can_pre,
    output logic        [NUM_BANK_IDX-1:0] o_can_rd,
    output logic        [NUM_BANK_IDX-1:0] o_can_wr,
    output logic                           o_row_bcast_valid,
    output row_issue_t                     o_row_bcast,
    // PHY interface
    input  logic                           i_rd_credit_ok,
    output row_issue_t                     o_row_issue,
    output col_issue_t                     o_col_issue
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_INIT_WAIT,
    ST_EXIT_SR,
    ST_RUN
  } state_e;

  typedef enum logic [1:0] {
    COL_SEL_NONE,
    COL_SEL_RD,
    COL_SEL_RMW,
    COL_SEL_WR
  } col_sel_e;

  typedef enum logic [2:0] {
    ROW_SEL_NONE,
    ROW_SEL_SRX,
    ROW_SEL_REFRESH,
    ROW_SEL_RD,
    ROW_SEL_WQ
  } row_sel_e;

  localparam int RANK_SEL_W = (NUM_RANKS > 1) ? $clog2(NUM_RANKS) : 1;
  localparam int FORCE_WAIT_W = TIMING_W + 4;
  localparam int QUIET_W = 4;
  localparam int FRESH_CYCLES = 3;

  // Only the bank fields of an address are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_idx_t bank_of(input dram_addr_t addr);
    return {addr.rank, addr.bg, addr.bank};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Start-up
  state_e state_r;
  state_e state_nxt;
  logic sr_load;
  logic serving;
  logic [NUM_RANKS-1:0] rank_ready;

  always_comb begin
    state_nxt = state_r;
    sr_load   = 1'b0;
    case (state_r)
      ST_IDLE: begin
        if (i_enable) begin
          state_nxt = ST_INIT_WAIT;
        end
      end
      ST_INIT_WAIT: begin
        if (!i_enable) begin
          state_nxt = ST_IDLE;
        end else if (i_phy_init_done) begin
          if (i_start_mode == START_RESUME) begin
            state_nxt = ST_EXIT_SR;
            sr_load   = 1'b1;
          end else begin
            state_nxt = ST_RUN;
          end
        end
      end
      ST_EXIT_SR: begin
        if (&rank_ready) begin
          state_nxt = ST_RUN;
        end
      end
      default: begin
        state_nxt = ST_RUN;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Queued requests still complete after a disable, so only the front end stops
  assign serving   = (state_r == ST_RUN);
  assign o_running = serving && i_enable;

  // Bank and rank timing
  // The queues pick from the look-ahead vectors, and the scheduler checks
  // their picks one cycle later against the eligibility of that cycle.
  logic [NUM_BANK_IDX-1:0] reserve;
  logic [NUM_BANK_IDX-1:0] can_act;
  logic [NUM_BANK_IDX-1:0] can_pre;
  logic [NUM_BANK_IDX-1:0] can_rd;
  logic [NUM_BANK_IDX-1:0] can_wr;
  logic [NUM_BANK_IDX-1:0] next_act;
  logic [NUM_BANK_IDX-1:0] next_rd;
  logic [NUM_BANK_IDX-1:0] next_wr;
  logic [NUM_BANK_IDX-1:0] ap_rd_ok;
  logic [NUM_BANK_IDX-1:0] ap_wr_ok;
  logic [NUM_RANKS-1:0] can_preab;
  logic [NUM_RANKS-1:0] can_refab;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] can_presb;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] can_refsb;
  logic [NUM_RANKS-1:0] can_sre;
  logic [NUM_RANKS-1:0] can_srx;
  logic [NUM_RANKS-1:0] rank_open;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] index_open;

  qz_bank_timing #(
      .NUM_RANKS(NUM_RANKS)
  ) u_bank_timing (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_timing    (i_timing),
      .i_row_issue (o_row_issue),
      .i_col_issue (o_col_issue),
      .i_sr_load   (sr_load),
      .i_reserve   (reserve),
      .o_bank_state(o_bank_state),
      .o_can_act   (can_act),
      .o_can_pre   (can_pre),
      .o_can_rd    (can_rd),
      .o_can_wr    (can_wr),
      .o_next_act  (next_act),
      .o_next_pre  (o_can_pre),
      .o_next_rd   (next_rd),
      .o_next_wr   (next_wr),
      .o_ap_rd_ok  (ap_rd_ok),
      .o_ap_wr_ok  (ap_wr_ok),
      .o_can_preab (can_preab),
      .o_can_refab (can_refab),
      .o_can_presb (can_presb),
      .o_can_refsb (can_refsb),
      .o_can_sre   (can_sre),
      .o_can_srx   (can_srx),
      .o_rank_ready(rank_ready),
      .o_rank_open (rank_open),
      .o_index_open(index_open)
  );

  // Refresh machines
  logic [NUM_RANKS-1:0] ref_valid;
  row_cmd_e [NUM_RANKS-1:0] ref_cmd;
  logic [NUM_RANKS-1:0][BANK_W-1:0] ref_index;
  logic [NUM_RANKS-1:0] ref_forced;
  logic [NUM_RANKS-1:0] ref_reserve_rank;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] ref_reserve_index;
  logic [NUM_RANKS-1:0] ref_take;
  logic [NUM_RANKS-1:0] rank_busy;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_refresh
    qz_refresh u_refresh (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_enable       (serving),
        .i_refi         (i_timing.refi),
        .i_samebank     (i_cfg.ref_samebank),
        .i_postpone     (i_cfg.ref_postpone),
        .i_pullin       (i_cfg.ref_pullin),
        .i_busy         (rank_busy[r]),
        .i_rank_open    (rank_open[r]),
        .i_index_open   (index_open[r]),
        .i_take         (ref_take[r]),
        .o_req_valid    (ref_valid[r]),
        .o_req_cmd      (ref_cmd[r]),
        .o_req_index    (ref_index[r]),
        .o_forced       (ref_forced[r]),
        .o_reserve_rank (ref_reserve_rank[r]),
        .o_reserve_index(ref_reserve_index[r])
    );
  end

  // Expand refresh reservations to banks
  always_comb begin
    reserve = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int g = 0; g < NUM_BG; g++) begin
        for (int i = 0; i < BANKS_PER_BG; i++) begin
          reserve[r*BANKS_PER_RANK+g*BANKS_PER_BG+i] = ref_reserve_rank[r] ||
              ref_reserve_index[r][i];
        end
      end
    end
  end

  // Track pending row hits
  logic [NUM_BANK_IDX-1:0] bank_has_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_has_hit_r <= '0;
    end else begin
      bank_has_hit_r <= i_rq_hit_any | i_wq_hit_any;
    end
  end

  assign o_bank_has_hit = bank_has_hit_r;

  // Find ranks with queued work
  // A rank counts as idle only after some quiet cycles, because a queue shows
  // no candidate while its entries wait on timing.
  logic [NUM_RANKS-1:0] rank_wanted;
  logic [NUM_RANKS-1:0] rank_host_cmd;
  logic [NUM_RANKS-1:0][QUIET_W-1:0] rank_quiet_r;
  logic [NUM_RANKS-1:0][QUIET_W-1:0] rank_quiet_nxt;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_wanted[r] = (|bank_has_hit_r[r*BANKS_PER_RANK+:BANKS_PER_RANK]) ||
          (i_rd_col_cand.valid && (i_rd_col_cand.addr.rank == RANK_W'(r))) ||
          (i_rd_row_cand.valid && (i_rd_row_cand.addr.rank == RANK_W'(r))) ||
          (i_wr_col_cand.valid && (i_wr_col_cand.addr.rank == RANK_W'(r))) ||
          (i_rmw_col_cand.valid && (i_rmw_col_cand.addr.rank == RANK_W'(r))) ||
          (i_wq_row_cand.valid && (i_wq_row_cand.addr.rank == RANK_W'(r)));
      rank_host_cmd[r] = (o_col_issue.valid && (o_col_issue.rank == RANK_W'(r))) ||
          ((o_rd_row_take || o_wq_row_take) && (o_row_issue.rank == RANK_W'(r)));
      rank_quiet_nxt[r] = rank_quiet_r[r];
      if (rank_wanted[r] || rank_host_cmd[r]) begin
        rank_quiet_nxt[r] = '0;
      end else if (rank_quiet_r[r] != '1) begin
        rank_quiet_nxt[r] = rank_quiet_r[r] + 1'b1;
      end
      rank_busy[r] = rank_wanted[r] || (rank_quiet_r[r] != '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_quiet_r <= '0;
    end else begin
      rank_quiet_r <= rank_quiet_nxt;
    end
  end

  // Direction
  logic write_mode_r;
  logic write_mode_nxt;
  logic reads_waiting;
  logic writes_queued;

  assign reads_waiting = (i_rq_dram_reads != '0);
  assign writes_queued = (i_wq_occupancy != '0);

  always_comb begin
    write_mode_nxt = write_mode_r;
    if (!write_mode_r) begin
      if (!i_rq_starved && ((i_wq_occupancy >= i_cfg.wm_high) || i_wq_aged ||
                            (!reads_waiting && writes_queued))) begin
        write_mode_nxt = 1'b1;
      end
    end else begin
      if (!writes_queued || i_rq_starved ||
          ((i_wq_occupancy <= i_cfg.wm_low) && !i_wq_aged && reads_waiting)) begin
        write_mode_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_mode_r <= 1'b0;
    end else begin
      write_mode_r <= write_mode_nxt;
    end
  end

  assign o_write_mode = write_mode_r;

  // Hold back picks that this cycle's candidates would block
  // A pick made in the cycle of a command that blocks it fails its check and
  // comes back in the same phase of the next command, so the oldest request
  // could lose to younger ones forever. The registered candidates are known
  // at the start of the cycle, so each one that can issue is assumed to issue.
  logic ccd_l_block;
  logic ccd_s_block;
  logic ccd_l_wr_block;
  logic wtr_l_block;
  logic wtr_s_block;
  logic rtw_block;
  logic rtrs_block;
  logic rrd_l_block;
  logic rrd_s_block;

  always_ff @(posedge i_clk) begin
    ccd_l_block    <= (i_timing.ccd_l > 8'd1);
    ccd_s_block    <= (i_timing.ccd_s > 8'd1);
    ccd_l_wr_block <= (i_timing.ccd_l_wr > 8'd1);
    wtr_l_block    <= (i_timing.wtr_l > 8'd1);
    wtr_s_block    <= (i_timing.wtr_s > 8'd1);
    rtw_block      <= (i_timing.rtw > 8'd1);
    rtrs_block     <= (i_timing.rtrs > 8'd1);
    rrd_l_block    <= (i_timing.rrd_l > 8'd1);
    rrd_s_block    <= (i_timing.rrd_s > 8'd1);
  end

  logic rd_col_pending;
  logic rmw_col_pending;
  logic wr_col_pending;
  logic rd_act_pending;
  logic wq_act_pending;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] rd_hold;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] wr_hold;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] act_hold;

  assign rd_col_pending = serving && !write_mode_r && i_rd_col_cand.valid && i_rd_credit_ok &&
      !reserve[bank_of(
      i_rd_col_cand.addr
  )];
  assign rmw_col_pending = serving && i_rmw_col_cand.valid && i_rd_credit_ok && !reserve[bank_of(
      i_rmw_col_cand.addr
  )];
  assign wr_col_pending = serving && write_mode_r && i_wr_col_cand.valid && !reserve[bank_of(
      i_wr_col_cand.addr
  )];
  assign rd_act_pending = serving && (!write_mode_r || i_rd_row_cand.urgent) &&
      i_rd_row_cand.valid && (i_rd_row_cand.cmd == ROW_ACT);
  assign wq_act_pending = serving && i_wq_row_cand.valid && (i_wq_row_cand.cmd == ROW_ACT);

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int g = 0; g < NUM_BG; g++) begin
        logic rd_here;
        logic rmw_here;
        logic wr_here;
        logic rd_same;
        logic rmw_same;
        logic wr_same;
        rd_here = rd_col_pending && (i_rd_col_cand.addr.rank == RANK_W'(r));
        rmw_here = rmw_col_pending && (i_rmw_col_cand.addr.rank == RANK_W'(r));
        wr_here = wr_col_pending && (i_wr_col_cand.addr.rank == RANK_W'(r));
        rd_same = rd_here && (i_rd_col_cand.addr.bg == BG_W'(g));
        rmw_same = rmw_here && (i_rmw_col_cand.addr.bg == BG_W'(g));
        wr_same = wr_here && (i_wr_col_cand.addr.bg == BG_W'(g));

        // Reads wait on reads and writes of the rank and on other-rank traffic
        rd_hold[r][g] = (ccd_l_block && (rd_same || rmw_same)) ||
            (ccd_s_block && ((rd_here && !rd_same) || (rmw_here && !rmw_same))) ||
            (wtr_l_block && wr_same) || (wtr_s_block && wr_here && !wr_same) ||
            (rtrs_block && ((rd_col_pending && !rd_here) || (rmw_col_pending && !rmw_here) ||
                            (wr_col_pending && !wr_here)));

        // Writes wait on reads of any rank and on writes
        wr_hold[r][g] = (rtw_block && (rd_col_pending || rmw_col_pending)) ||
            (ccd_l_wr_block && wr_same) || (ccd_s_block && wr_here && !wr_same) ||
            (rtrs_block && wr_col_pending && !wr_here);

        // ACTs wait on ACTs of the rank
        act_hold[r][g] = '0;
        if (rd_act_pending && (i_rd_row_cand.addr.rank == RANK_W'(r))) begin
          act_hold[r][g] = (i_rd_row_cand.addr.bg == BG_W'(g)) ? rrd_l_block : rrd_s_block;
        end
        if (wq_act_pending && (i_wq_row_cand.addr.rank == RANK_W'(r))) begin
          act_hold[r][g] = act_hold[r][g] ||
              ((i_wq_row_cand.addr.bg == BG_W'(g)) ? rrd_l_block : rrd_s_block);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      o_can_act[b] = next_act[b];
      o_can_rd[b]  = next_rd[b];
      o_can_wr[b]  = next_wr[b];
      if (b < NUM_RANKS * BANKS_PER_RANK) begin
        o_can_act[b] = next_act[b] && !act_hold[b/BANKS_PER_RANK][(b/BANKS_PER_BG)%NUM_BG];
        o_can_rd[b]  = next_rd[b] && !rd_hold[b/BANKS_PER_RANK][(b/BANKS_PER_BG)%NUM_BG];
        o_can_wr[b]  = next_wr[b] && !wr_hold[b/BANKS_PER_RANK][(b/BANKS_PER_BG)%NUM_BG];
      end
    end
  end

  // Check column candidates
  bank_idx_t rd_col_bank;
  bank_idx_t rmw_col_bank;
  bank_idx_t wr_col_bank;
  logic rd_col_ok;
  logic rmw_col_ok;
  logic wr_col_ok;

  assign rd_col_bank = bank_of(i_rd_col_cand.addr);
  assign rmw_col_bank = bank_of(i_rmw_col_cand.addr);
  assign wr_col_bank = bank_of(i_wr_col_cand.addr);

  // Column commands stay off reserved banks so a forced precharge can go
  assign rd_col_ok = serving && !write_mode_r && i_rd_col_cand.valid && i_rd_credit_ok &&
      can_rd[rd_col_bank] && !reserve[rd_col_bank];
  assign rmw_col_ok = serving && i_rmw_col_cand.valid && i_rd_credit_ok &&
      can_rd[rmw_col_bank] && !reserve[rmw_col_bank];
  assign wr_col_ok = serving && write_mode_r && i_wr_col_cand.valid && can_wr[wr_col_bank] &&
      !reserve[wr_col_bank];

  // Arbitrate the column slot
  col_sel_e col_sel;

  always_comb begin
    col_sel = COL_SEL_NONE;
    if (!write_mode_r) begin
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
  end

  // Form the column command
  /* verilator lint_off UNUSEDSIGNAL */
  col_cand_t col_cand;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_idx_t col_bank;
  logic col_other_hit;

  always_comb begin
    col_cand = i_rd_col_cand;
    col_bank = rd_col_bank;
    col_other_hit = i_rq_hit_multi[rd_col_bank] || i_wq_hit_any[rd_col_bank];
    o_col_issue = '0;
    o_col_issue.cmd = COL_RD;
    o_col_issue.src = SRC_HOST;
    case (col_sel)
      COL_SEL_RMW: begin
        col_cand = i_rmw_col_cand;
        col_bank = rmw_col_bank;
        col_other_hit = i_wq_hit_multi[rmw_col_bank] || i_rq_hit_any[rmw_col_bank];
        o_col_issue.src = SRC_RMW;
      end
      COL_SEL_WR: begin
        col_cand = i_wr_col_cand;
        col_bank = wr_col_bank;
        col_other_hit = i_wq_hit_multi[wr_col_bank] || i_rq_hit_any[wr_col_bank];
        o_col_issue.cmd = COL_WR;
      end
      default: begin
      end
    endcase
    o_col_issue.valid = (col_sel != COL_SEL_NONE);
    o_col_issue.rank = col_cand.addr.rank;
    o_col_issue.bg = col_cand.addr.bg;
    o_col_issue.bank = col_cand.addr.bank;
    o_col_issue.col = col_cand.addr.col;
    o_col_issue.idx = col_cand.idx;
    o_col_issue.ap = !col_other_hit &&
        ((col_sel == COL_SEL_WR) ? ap_wr_ok[col_bank] : ap_rd_ok[col_bank]);
  end

  assign o_rd_col_take  = (col_sel == COL_SEL_RD);
  assign o_rmw_col_take = (col_sel == COL_SEL_RMW);
  assign o_wr_col_take  = (col_sel == COL_SEL_WR);

  // Check row candidates
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic row_cand_ok(input row_cand_t cand, input logic [NUM_BANK_IDX-1:0] act_ok,
                                       input logic [NUM_BANK_IDX-1:0] pre_ok, input logic col_valid,
                                       input bank_idx_t col_target);
    bank_idx_t bank;
    bank = bank_of(cand.addr);
    return cand.valid && (((cand.cmd == ROW_ACT) && act_ok[bank]) ||
                          ((cand.cmd == ROW_PRE) && pre_ok[bank] &&
                           !(col_valid && (col_target == bank))));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold off host precharges of a bank for a few cycles after its ACT
  // The queues see new row hits only through the registered bank_has_hit, so a
  // precharge picked just after an ACT would close the row before its hits show.
  logic [FRESH_CYCLES-1:0] fresh_valid_r;
  bank_idx_t [FRESH_CYCLES-1:0] fresh_bank_r;
  logic [NUM_BANK_IDX-1:0] fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_valid_r <= '0;
    end else begin
      fresh_valid_r <= {fresh_valid_r[FRESH_CYCLES-2:0], (o_row_issue.cmd == ROW_ACT)};
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_bank_r <= {
      fresh_bank_r[FRESH_CYCLES-2:0], {o_row_issue.rank, o_row_issue.bg, o_row_issue.bank}
    };
  end

  always_comb begin
    fresh = '0;
    for (int k = 0; k < FRESH_CYCLES; k++) begin
      if (fresh_valid_r[k]) begin
        fresh[fresh_bank_r[k]] = 1'b1;
      end
    end
  end

  logic [NUM_BANK_IDX-1:0] host_can_pre;
  logic rd_row_ok;
  logic wq_row_ok;

  assign host_can_pre = can_pre & ~fresh;
  assign rd_row_ok = serving && (!write_mode_r || i_rd_row_cand.urgent) && row_cand_ok(
      i_rd_row_cand, can_act, host_can_pre, o_col_issue.valid, col_bank
  );
  assign wq_row_ok = serving && row_cand_ok(
      i_wq_row_cand, can_act, host_can_pre, o_col_issue.valid, col_bank
  );

  // Check refresh requests against this cycle's column command
  logic [NUM_RANKS-1:0] ref_ok;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic col_here;
      logic col_index;
      col_here  = o_col_issue.valid && (o_col_issue.rank == RANK_W'(r));
      col_index = col_here && (o_col_issue.bank == ref_index[r]);
      case (ref_cmd[r])
        ROW_PREAB: ref_ok[r] = can_preab[r] && !col_here;
        ROW_REFAB: ref_ok[r] = can_refab[r] && !col_here;
        ROW_PRESB: ref_ok[r] = can_presb[r][ref_index[r]] && !col_index;
        ROW_REFSB: ref_ok[r] = can_refsb[r][ref_index[r]] && !col_index;
        default:   ref_ok[r] = 1'b0;
      endcase
      ref_ok[r] = ref_ok[r] && ref_valid[r];
    end
  end

  // Arbitrate the row slot
  row_sel_e row_sel;
  logic [RANK_SEL_W-1:0] row_rank;

  always_comb begin
    row_sel  = ROW_SEL_NONE;
    row_rank = '0;

    // Low priority first, so the last match wins
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (ref_ok[r] && !ref_forced[r]) begin
        row_sel  = ROW_SEL_REFRESH;
        row_rank = RANK_SEL_W'(r);
      end
    end
    // A starved read goes first so that an urgent RMW cannot keep reopening
    // a bank that the older read has to precharge
    if (!write_mode_r) begin
      if (wq_row_ok) begin
        row_sel = ROW_SEL_WQ;
      end
      if (rd_row_ok) begin
        row_sel = ROW_SEL_RD;
      end
      if (wq_row_ok && i_wq_row_cand.urgent) begin
        row_sel = ROW_SEL_WQ;
      end
      if (rd_row_ok && i_rd_row_cand.urgent) begin
        row_sel = ROW_SEL_RD;
      end
    end else begin
      if (wq_row_ok) begin
        row_sel = ROW_SEL_WQ;
      end
      if (rd_row_ok) begin
        row_sel = ROW_SEL_RD;
      end
      if (wq_row_ok && i_wq_row_cand.urgent) begin
        row_sel = ROW_SEL_WQ;
      end
    end
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (ref_ok[r] && ref_forced[r]) begin
        row_sel  = ROW_SEL_REFRESH;
        row_rank = RANK_SEL_W'(r);
      end
    end
    if (state_r == ST_EXIT_SR) begin
      row_sel = ROW_SEL_NONE;
      for (int r = NUM_RANKS - 1; r >= 0; r--) begin
        if (can_srx[r]) begin
          row_sel  = ROW_SEL_SRX;
          row_rank = RANK_SEL_W'(r);
        end
      end
    end
  end

  // Form the row command
  always_comb begin
    o_row_issue = '0;
    case (row_sel)
      ROW_SEL_SRX: begin
        o_row_issue.cmd  = ROW_SRX;
        o_row_issue.rank = RANK_W'(row_rank);
      end
      ROW_SEL_REFRESH: begin
        o_row_issue.cmd  = ref_cmd[row_rank];
        o_row_issue.rank = RANK_W'(row_rank);
        o_row_issue.bank = ref_index[row_rank];
      end
      ROW_SEL_RD: begin
        o_row_issue.cmd  = i_rd_row_cand.cmd;
        o_row_issue.rank = i_rd_row_cand.addr.rank;
        o_row_issue.bg   = i_rd_row_cand.addr.bg;
        o_row_issue.bank = i_rd_row_cand.addr.bank;
        o_row_issue.row  = i_rd_row_cand.addr.row;
      end
      ROW_SEL_WQ: begin
        o_row_issue.cmd  = i_wq_row_cand.cmd;
        o_row_issue.rank = i_wq_row_cand.addr.rank;
        o_row_issue.bg   = i_wq_row_cand.addr.bg;
        o_row_issue.bank = i_wq_row_cand.addr.bank;
        o_row_issue.row  = i_wq_row_cand.addr.row;
      end
      default: begin
        o_row_issue.cmd = ROW_NOP;
      end
    endcase
  end

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      ref_take[r] = (row_sel == ROW_SEL_REFRESH) && (row_rank == RANK_SEL_W'(r));
    end
  end

  assign o_rd_row_take = (row_sel == ROW_SEL_RD);
  assign o_wq_row_take = (row_sel == ROW_SEL_WQ);
  assign o_row_bcast_valid = (row_sel != ROW_SEL_NONE);
  assign o_row_bcast = o_row_issue;

`ifndef SYNTHESIS
  // Bound a forced refresh step by the longest wait its banks can impose
  logic [NUM_RANKS-1:0][FORCE_WAIT_W-1:0] force_wait_r;
  logic [FORCE_WAIT_W-1:0] force_bound;

  assign force_bound = FORCE_WAIT_W'(i_timing.ras) + FORCE_WAIT_W'(i_timing.rtp) +
      FORCE_WAIT_W'(i_timing.wr) + FORCE_WAIT_W'(i_timing.rp) + FORCE_WAIT_W'(i_timing.rc) +
      FORCE_WAIT_W'(i_timing.rfc) + FORCE_WAIT_W'(i_timing.rfcsb) +
      FORCE_WAIT_W'(i_timing.refsbrd) + FORCE_WAIT_W'(16);

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!i_rst_n || !ref_forced[r] || ref_take[r]) begin
        force_wait_r[r] <= '0;
      end else if (force_wait_r[r] != '1) begin
        force_wait_r[r] <= force_wait_r[r] + 1'b1;
      end
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_refresh_checks
    a_forced_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) force_wait_r[r] <= force_bound)
    else $error("forced refresh of rank %0d stalled for %0d cycles", r, force_wait_r[r]);
  end

  logic row_is_rank_wide;
  logic row_is_index;
  bank_idx_t row_bank;

  assign row_is_rank_wide = (o_row_issue.cmd == ROW_PREAB) || (o_row_issue.cmd == ROW_REFAB) ||
      (o_row_issue.cmd == ROW_SRE) || (o_row_issue.cmd == ROW_PDE);
  assign row_is_index = (o_row_issue.cmd == ROW_PRESB) || (o_row_issue.cmd == ROW_REFSB);
  assign row_bank = {o_row_issue.rank, o_row_issue.bg, o_row_issue.bank};

  a_one_col_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rd_col_take, o_rmw_col_take, o_wr_col_take}
  ))
  else $error("two column commands in one cycle");

  a_one_row_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rd_row_take, o_wq_row_take, |ref_take}
  ))
  else $error("two row commands in one cycle");

  a_col_rank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && row_is_rank_wide |-> (o_col_issue.rank != o_row_issue.rank))
  else $error("column command to a rank that takes a rank-wide command");

  a_col_index_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && row_is_index && (o_col_issue.rank == o_row_issue.rank) |->
      (o_col_issue.bank != o_row_issue.bank))
  else $error("column command to a bank index that takes PREsb or REFsb");

  a_col_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && ((o_row_issue.cmd == ROW_ACT) || (o_row_issue.cmd == ROW_PRE)) |->
      (col_bank != row_bank))
  else $error("row and column command to one bank in one cycle");

  a_read_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && (o_col_issue.cmd == COL_RD) |-> i_rd_credit_ok)
  else $error("RD issued without a read credit");

  a_reserved_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_row_issue.cmd == ROW_ACT) |-> !reserve[row_bank])
  else $error("ACT to a bank reserved by a forced refresh");

  a_reserved_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_issue.valid |-> !reserve[col_bank])
  else $error("column command to a bank reserved by a forced refresh");

  a_host_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_col_issue.valid || o_rd_row_take || o_wq_row_take) |-> serving)
  else $error("host command before start-up has finished");

  a_no_self_refresh_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_row_issue.cmd == ROW_SRE) |-> can_sre[o_row_issue.rank])
  else $error("SRE while can_sre is low");
`endif

endmodule
