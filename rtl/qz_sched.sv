// DRAM command scheduler

module qz_sched
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  timing_t                         i_timing,
    // The starvation and write-age caps are applied by the queues
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_cfg_t                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Start-up
    input  logic                            i_enable,
    input  start_mode_e                     i_start_mode,
    input  logic         [   NUM_RANKS-1:0] i_awake_ranks,
    input  logic                            i_phy_init_done,
    output logic                            o_running,
    // Candidates and takes; the row of a column candidate and the column of a
    // row candidate are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  col_cand_t                       i_rd_col_cand,
    input  row_cand_t                       i_rd_row_cand,
    input  col_cand_t                       i_wr_col_cand,
    input  col_cand_t                       i_rmw_col_cand,
    input  row_cand_t                       i_wq_row_cand,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_rd_col_take,
    output logic                            o_rd_row_take,
    output logic                            o_wr_col_take,
    output logic                            o_rmw_col_take,
    output logic                            o_wq_row_take,
    // Row hits and queue status
    input  logic         [NUM_BANK_IDX-1:0] i_rq_hit_any,
    input  logic         [NUM_BANK_IDX-1:0] i_rq_hit_multi,
    input  logic         [NUM_BANK_IDX-1:0] i_wq_hit_any,
    input  logic         [NUM_BANK_IDX-1:0] i_wq_hit_multi,
    output logic         [NUM_BANK_IDX-1:0] o_bank_has_hit,
    input  logic         [ QUEUE_CNT_W-1:0] i_rq_dram_reads,
    input  logic                            i_rq_starved,
    input  logic         [ QUEUE_CNT_W-1:0] i_wq_occupancy,
    input  logic                            i_wq_aged,
    input  logic         [   NUM_RANKS-1:0] i_rq_rank_pending,
    input  logic         [   NUM_RANKS-1:0] i_wq_rank_pending,
    output logic                            o_write_mode,
    // Bank table and eligibility
    output bank_state_t  [NUM_BANK_IDX-1:0] o_bank_state,
    output logic         [NUM_BANK_IDX-1:0] o_can_act,
    output logic         [NUM_BANK_IDX-1:0] o_can_pre,
    output logic         [NUM_BANK_IDX-1:0] o_can_rd,
    output logic         [NUM_BANK_IDX-1:0] o_can_wr,
    output logic                            o_row_bcast_valid,
    output row_issue_t                      o_row_bcast,
    // Row-hammer tracker; only the row and bank fields of its requests are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  aux_row_t                        i_rh_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_rh_row_take,
    input  logic         [NUM_BANK_IDX-1:0] i_rh_act_block,
    input  logic                            i_rh_mitig_only,
    input  logic                            i_rh_ready,
    // Recovery engine
    /* verilator lint_off UNUSEDSIGNAL */
    input  aux_row_t                        i_rec_row,
    input  aux_col_t                        i_rec_col,
    input  line_bcast_t                     i_rec_hold,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_rec_row_take,
    output logic                            o_rec_col_take,
    input  line_bcast_t                     i_blk,
    // Patrol scrub
    /* verilator lint_off UNUSEDSIGNAL */
    input  aux_row_t                        i_scrub_row,
    input  aux_col_t                        i_scrub_col,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_scrub_row_take,
    output logic                            o_scrub_col_take,
    // ADR drain and power-down
    input  logic                            i_drain,
    input  logic                            i_drain_idle,
    input  logic                            i_adr_hold,
    input  logic         [   PD_IDLE_W-1:0] i_pd_idle,
    input  logic         [   NUM_RANKS-1:0] i_phy_rank_idle,
    output power_state_t                    o_power_state,
    output logic                            o_sr_done,
    output logic                            o_awake,
    // PHY interface
    input  logic                            i_rd_credit_ok,
    output row_issue_t                      o_row_issue,
    output col_issue_t                      o_col_issue
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_INIT_WAIT,
    ST_EXIT_SR,
    ST_RUN
  } state_e;

  localparam int NUM_BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int FORCE_WAIT_W = TIMING_W + 4;
  localparam int QUIET_W = TIMING_W + 1;
  localparam int OWN_W = TIMING_W + 2;
  localparam int QUIET_MARGIN = 8;
  localparam int PAUSE_CYCLES = 15;

  // Start-up
  // The scheduler leaves its idle state only once the tracker has cleared its
  // tables, and an enable written during an ADR waits for the ADR to end. The
  // controller counts as started for an ADR once it has run, sent a command or
  // queued a write. Every subchannel starts running in the same cycle, so a
  // subchannel that never sent a command still puts its ranks to sleep and a
  // later resume finds every rank in self-refresh.
  state_e state_r;
  state_e state_nxt;
  logic sr_start;
  logic [NUM_RANKS-1:0] sr_load;
  logic serving;
  logic started;
  logic started_r;
  logic [NUM_RANKS-1:0] rank_ready;
  row_issue_t row_issue_r;
  logic host_row_r;

  always_comb begin
    state_nxt = state_r;
    sr_start  = 1'b0;
    case (state_r)
      ST_IDLE: begin
        if (i_enable && i_rh_ready) begin
          state_nxt = ST_INIT_WAIT;
        end
      end
      ST_INIT_WAIT: begin
        if (!i_enable) begin
          state_nxt = ST_IDLE;
        end else if (i_phy_init_done && !i_drain) begin
          if (i_start_mode == START_RESUME) begin
            state_nxt = ST_EXIT_SR;
            sr_start  = 1'b1;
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

  // Ranks named awake get no SRX in the resume start
  assign sr_load = sr_start ? ~i_awake_ranks : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      started_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (started || (row_issue_r.cmd != ROW_NOP)) begin
        started_r <= 1'b1;
      end
    end
  end

  // Queued requests still complete after a disable, so only the front end stops
  assign serving   = (state_r == ST_RUN);
  assign o_running = serving && i_enable;
  assign started   = started_r || serving || (i_wq_occupancy != '0);

  // Bank and rank timing
  // The queues pick from the look-ahead vectors, and the scheduler checks
  // their picks one cycle later against the eligibility of that cycle.
  logic [NUM_BANK_IDX-1:0] reserve;
  logic [NUM_BANK_IDX-1:0] can_act;
  logic [NUM_BANK_IDX-1:0] can_pre;
  logic [NUM_BANK_IDX-1:0] can_rd;
  logic [NUM_BANK_IDX-1:0] can_wr;
  logic [NUM_BANK_IDX-1:0] next_act;
  logic [NUM_BANK_IDX-1:0] next_pre;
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
  logic [NUM_RANKS-1:0] can_pde;
  logic [NUM_RANKS-1:0] can_pdx;
  logic [NUM_RANKS-1:0] rank_open;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] index_open;

  qz_bank_timing #(
      .NUM_RANKS(NUM_RANKS)
  ) u_bank_timing (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_timing    (i_timing),
      .i_row_issue (row_issue_r),
      .i_col_issue (o_col_issue),
      .i_sr_load   (sr_load),
      .i_reserve   (reserve),
      .o_bank_state(o_bank_state),
      .o_can_act   (can_act),
      .o_can_pre   (can_pre),
      .o_can_rd    (can_rd),
      .o_can_wr    (can_wr),
      .o_next_act  (next_act),
      .o_next_pre  (next_pre),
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
      .o_can_pde   (can_pde),
      .o_can_pdx   (can_pdx),
      .o_rank_ready(rank_ready),
      .o_rank_open (rank_open),
      .o_index_open(index_open)
  );

  // Refresh machines, paused in self-refresh
  logic [NUM_RANKS-1:0] ref_valid;
  row_cmd_e [NUM_RANKS-1:0] ref_cmd;
  logic [NUM_RANKS-1:0][BANK_W-1:0] ref_index;
  logic [NUM_RANKS-1:0] ref_forced;
  logic [NUM_RANKS-1:0] ref_owed;
  logic [NUM_RANKS-1:0] ref_reserve_rank;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] ref_reserve_index;
  logic [NUM_RANKS-1:0] ref_take;
  logic [NUM_RANKS-1:0] rank_busy;
  logic [NUM_RANKS-1:0] rank_pull_busy;
  logic [NUM_RANKS-1:0] rank_asleep;
  logic [NUM_RANKS-1:0] self_refresh;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_refresh
    qz_refresh u_refresh (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_enable       (serving && !self_refresh[r] && (started || !i_drain)),
        .i_refi         (i_timing.refi),
        .i_samebank     (i_cfg.ref_samebank),
        .i_postpone     (i_cfg.ref_postpone),
        .i_pullin       (i_cfg.ref_pullin),
        .i_busy         (rank_busy[r]),
        .i_pull_busy    (rank_pull_busy[r]),
        .i_rank_open    (rank_open[r]),
        .i_index_open   (index_open[r]),
        .i_take         (ref_take[r]),
        .o_req_valid    (ref_valid[r]),
        .o_req_cmd      (ref_cmd[r]),
        .o_req_index    (ref_index[r]),
        .o_forced       (ref_forced[r]),
        .o_owed         (ref_owed[r]),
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
  // The reads that a drain holds cannot issue, so they keep no bank open.
  logic [NUM_BANK_IDX-1:0] bank_has_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_has_hit_r <= '0;
    end else begin
      bank_has_hit_r <= (i_drain ? '0 : i_rq_hit_any) | i_wq_hit_any;
    end
  end

  assign o_bank_has_hit = bank_has_hit_r;

  // Find the longest programmed timing in two steps, group maxima first
  // The refresh interval is not a wait. A chain of 25 compares missed the
  // clock, and the timings change only while the controller is stopped, so
  // the extra cycle costs nothing. The limits are formed beside the second
  // step, so no derived value is more than two registers from the timings.
  localparam int TIMING_GROUPS = 5;

  function automatic logic [TIMING_W-1:0] longest_of(
      input logic [TIMING_W-1:0] a, input logic [TIMING_W-1:0] b, input logic [TIMING_W-1:0] c,
      input logic [TIMING_W-1:0] d, input logic [TIMING_W-1:0] e);
    logic [TIMING_W-1:0] ab;
    logic [TIMING_W-1:0] cd;
    logic [TIMING_W-1:0] abcd;
    ab   = (a > b) ? a : b;
    cd   = (c > d) ? c : d;
    abcd = (ab > cd) ? ab : cd;
    return (abcd > e) ? abcd : e;
  endfunction

  logic [TIMING_GROUPS-1:0][TIMING_W-1:0] group_longest_r;
  logic [TIMING_W-1:0] rcd_r;

  always_ff @(posedge i_clk) begin
    group_longest_r[0] <= longest_of(
        i_timing.rcd, i_timing.rp, i_timing.ras, i_timing.rc, i_timing.rtp
    );
    group_longest_r[1] <= longest_of(
        i_timing.wr, i_timing.rrd_s, i_timing.rrd_l, i_timing.faw, i_timing.ccd_s
    );
    group_longest_r[2] <= longest_of(
        i_timing.ccd_l, i_timing.ccd_l_wr, i_timing.wtr_s, i_timing.wtr_l, i_timing.rtw
    );
    group_longest_r[3] <= longest_of(
        i_timing.rtrs, i_timing.rfc, i_timing.rfcsb, i_timing.refsbrd, i_timing.xp
    );
    group_longest_r[4] <= longest_of(
        i_timing.xs, i_timing.cksre, i_timing.cpded, i_timing.pd, i_timing.wl
    );
    rcd_r <= i_timing.rcd;
  end

  // A queued request can wait the longest timing without a candidate, and a
  // row owner holds its row for T_RCD beyond that
  logic [TIMING_W-1:0] longest;
  logic [QUIET_W-1:0] quiet_limit_r;
  logic [OWN_W-1:0] own_limit_r;

  assign longest = longest_of(
      group_longest_r[0],
      group_longest_r[1],
      group_longest_r[2],
      group_longest_r[3],
      group_longest_r[4]
  );

  always_ff @(posedge i_clk) begin
    quiet_limit_r <= QUIET_W'(longest) + QUIET_W'(QUIET_MARGIN);
    own_limit_r   <= OWN_W'(rcd_r) + OWN_W'(longest) + OWN_W'(QUIET_MARGIN);
  end

  // Find ranks with work of any requester
  // A rank counts as idle for power-down and for a pull-in when neither queue
  // holds a request for it and no candidate or hit names it. A pull-in also
  // needs an empty write queue and a rank that has been quiet since start-up
  // and since its last host command for longer than any timing wait.
  logic write_mode_r;
  logic writes_queued_any;
  logic [NUM_RANKS-1:0] rank_wanted;
  logic [NUM_RANKS-1:0] read_wanted;
  logic [NUM_RANKS-1:0] write_wanted;
  logic [NUM_RANKS-1:0] aux_wanted;
  logic [NUM_RANKS-1:0] rh_rec_wanted;
  logic [NUM_RANKS-1:0] scrub_wanted;
  logic [NUM_RANKS-1:0] rank_host_cmd;
  logic [NUM_RANKS-1:0] rank_cmd;
  logic [NUM_RANKS-1:0] rank_pending;
  logic [NUM_RANKS-1:0] rank_idle;
  logic [NUM_RANKS-1:0] rank_wake;
  logic [NUM_RANKS-1:0][QUIET_W-1:0] rank_quiet_r;
  logic [NUM_RANKS-1:0][QUIET_W-1:0] rank_quiet_nxt;

  assign rank_pending = i_rq_rank_pending | i_wq_rank_pending;
  assign writes_queued_any = (i_wq_occupancy != '0);

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      read_wanted[r] = (i_rd_col_cand.valid && (i_rd_col_cand.addr.rank == RANK_W'(r))) ||
          (i_rd_row_cand.valid && (i_rd_row_cand.addr.rank == RANK_W'(r)));
      write_wanted[r] = (|bank_has_hit_r[r*BANKS_PER_RANK+:BANKS_PER_RANK]) ||
          (i_wr_col_cand.valid && (i_wr_col_cand.addr.rank == RANK_W'(r))) ||
          (i_rmw_col_cand.valid && (i_rmw_col_cand.addr.rank == RANK_W'(r))) ||
          (i_wq_row_cand.valid && (i_wq_row_cand.addr.rank == RANK_W'(r)));
      rank_wanted[r] = read_wanted[r] || write_wanted[r];
      rh_rec_wanted[r] = (|i_rh_act_block[r*BANKS_PER_RANK+:BANKS_PER_RANK]) ||
          (i_rh_row.valid && (i_rh_row.addr.rank == RANK_W'(r))) ||
          (i_rec_row.valid && (i_rec_row.addr.rank == RANK_W'(r))) ||
          (i_rec_col.valid && (i_rec_col.addr.rank == RANK_W'(r))) ||
          (i_rec_hold.valid && (i_rec_hold.addr.rank == RANK_W'(r)));
      scrub_wanted[r] = (i_scrub_row.valid && (i_scrub_row.addr.rank == RANK_W'(r))) ||
          (i_scrub_col.valid && (i_scrub_col.addr.rank == RANK_W'(r)));
      aux_wanted[r] = rh_rec_wanted[r] || scrub_wanted[r];
      rank_host_cmd[r] = (o_col_issue.valid && (o_col_issue.rank == RANK_W'(r))) ||
          (host_row_r && (row_issue_r.rank == RANK_W'(r)));
      rank_cmd[r] = (o_col_issue.valid && (o_col_issue.rank == RANK_W'(r))) ||
          ((row_issue_r.cmd != ROW_NOP) && (row_issue_r.rank == RANK_W'(r)));
      rank_quiet_nxt[r] = rank_quiet_r[r];
      if (!serving || rank_wanted[r] || aux_wanted[r] || rank_host_cmd[r]) begin
        rank_quiet_nxt[r] = '0;
      end else if (rank_quiet_r[r] != '1) begin
        rank_quiet_nxt[r] = rank_quiet_r[r] + 1'b1;
      end

      // An owed refresh takes a short pause, a pull-in a rank that is truly idle
      rank_busy[r] = rank_wanted[r] || aux_wanted[r] ||
          (rank_quiet_r[r] < QUIET_W'(PAUSE_CYCLES)) || rank_asleep[r];
      rank_pull_busy[r] = rank_busy[r] || rank_pending[r] || writes_queued_any ||
          (rank_quiet_r[r] < quiet_limit_r);

      // Power-down needs a rank with nothing queued, open or owed, and no ADR
      // from its rise until acceptance resumes
      rank_idle[r] = serving && !i_drain && !i_adr_hold && !rank_pending[r] && !rank_wanted[r] &&
          !aux_wanted[r] && !rank_open[r] && i_phy_rank_idle[r] && !ref_valid[r] && !ref_owed[r];

      // Wake a rank in a drain only for work that the drain finishes, because
      // the held host reads and the scrubber would take it out of self-refresh
      // after every SRE
      if (i_drain) begin
        rank_wake[r] = i_wq_rank_pending[r] || write_wanted[r] || rh_rec_wanted[r];
      end else begin
        rank_wake[r] = rank_pending[r] || rank_wanted[r] || aux_wanted[r] || ref_owed[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_quiet_r <= '0;
    end else begin
      rank_quiet_r <= rank_quiet_nxt;
    end
  end

  // Power-down, self-refresh and the ADR sequence
  logic pwr_valid;
  logic pwr_urgent;
  row_cmd_e pwr_cmd;
  logic [RANK_W-1:0] pwr_rank;
  logic pwr_take;

  qz_power #(
      .NUM_RANKS(NUM_RANKS)
  ) u_power (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      ((state_r == ST_EXIT_SR) || serving),
      .i_started     (started),
      .i_sr_load     (sr_load),
      .i_drain       (i_drain),
      .i_drain_idle  (i_drain_idle),
      .i_pd_idle     (i_pd_idle),
      .i_rank_idle   (rank_idle),
      .i_rank_cmd    (rank_cmd),
      .i_wake        (rank_wake),
      .i_rank_open   (rank_open),
      .i_can_preab   (can_preab),
      .i_can_sre     (can_sre),
      .i_can_srx     (can_srx),
      .i_can_pde     (can_pde),
      .i_can_pdx     (can_pdx),
      .i_rank_ready  (rank_ready),
      .o_asleep      (rank_asleep),
      .o_self_refresh(self_refresh),
      .o_req_valid   (pwr_valid),
      .o_req_urgent  (pwr_urgent),
      .o_req_cmd     (pwr_cmd),
      .o_req_rank    (pwr_rank),
      .i_take        (pwr_take),
      .o_power_state (o_power_state),
      .o_sr_done     (o_sr_done),
      .o_awake       (o_awake)
  );

  // Direction, forced to writes in drain mode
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
    if (i_drain) begin
      write_mode_nxt = 1'b1;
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
  // ACTs of a rank are always two cycles apart, so an ACT holds back the ACT
  // picks of its rank.
  logic ccd_l_block;
  logic ccd_s_block;
  logic ccd_l_wr_block;
  logic rtw_block;
  logic rtrs_block;

  always_ff @(posedge i_clk) begin
    ccd_l_block    <= (i_timing.ccd_l > 8'd1);
    ccd_s_block    <= (i_timing.ccd_s > 8'd1);
    ccd_l_wr_block <= (i_timing.ccd_l_wr > 8'd1);
    rtw_block      <= (i_timing.rtw > 8'd1);
    rtrs_block     <= (i_timing.rtrs > 8'd1);
  end

  logic rd_col_pending;
  logic rmw_col_pending;
  logic wr_col_pending;
  logic rd_act_pending;
  logic wq_act_pending;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] rd_hold;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] wr_hold;
  logic [NUM_RANKS-1:0] act_hold;

  assign rd_col_pending = serving && !write_mode_r && !i_drain && i_rd_col_cand.valid &&
      i_rd_credit_ok && !reserve[{
      i_rd_col_cand.addr.rank, i_rd_col_cand.addr.bg, i_rd_col_cand.addr.bank
  }];
  assign rmw_col_pending = serving && i_rmw_col_cand.valid && i_rd_credit_ok && !reserve[{
      i_rmw_col_cand.addr.rank, i_rmw_col_cand.addr.bg, i_rmw_col_cand.addr.bank
  }];
  assign wr_col_pending = serving && write_mode_r && i_wr_col_cand.valid && !reserve[{
      i_wr_col_cand.addr.rank, i_wr_col_cand.addr.bg, i_wr_col_cand.addr.bank
  }];
  assign rd_act_pending = serving && !i_drain && (!write_mode_r || i_rd_row_cand.urgent) &&
      i_rd_row_cand.valid && (i_rd_row_cand.cmd == ROW_ACT);
  assign wq_act_pending = serving && i_wq_row_cand.valid && (i_wq_row_cand.cmd == ROW_ACT);

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      act_hold[r] = (rd_act_pending && (i_rd_row_cand.addr.rank == RANK_W'(r))) ||
          (wq_act_pending && (i_wq_row_cand.addr.rank == RANK_W'(r)));
    end
  end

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
        // An enabled controller has T_WTR_S and T_WTR_L above T_WL + 2, so a
        // write holds back every read of its rank.
        rd_hold[r][g] = (ccd_l_block && (rd_same || rmw_same)) ||
            (ccd_s_block && ((rd_here && !rd_same) || (rmw_here && !rmw_same))) || wr_here ||
            (rtrs_block && ((rd_col_pending && !rd_here) || (rmw_col_pending && !rmw_here) ||
                            (wr_col_pending && !wr_here)));

        // Writes wait on reads of any rank and on writes
        wr_hold[r][g] = (rtw_block && (rd_col_pending || rmw_col_pending)) ||
            (ccd_l_wr_block && wr_same) || (ccd_s_block && wr_here && !wr_same) ||
            (rtrs_block && wr_col_pending && !wr_here);
      end
    end
  end

  // Keep the picks off ranks that power control holds, and off owned rows
  logic [NUM_BANK_IDX-1:0] owned;
  row_issue_t row_pick;
  logic rh_row_pick;
  logic rec_row_pick;
  logic scrub_row_pick;

  always_comb begin
    o_can_pre = '0;
    o_can_act = '0;
    o_can_rd  = '0;
    o_can_wr  = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_can_pre[b] = next_pre[b] && !rank_asleep[b/BANKS_PER_RANK] && !owned[b];
      o_can_act[b] = next_act[b] && !rank_asleep[b/BANKS_PER_RANK] && !act_hold[b/BANKS_PER_RANK];
      o_can_rd[b] = next_rd[b] && !rank_asleep[b/BANKS_PER_RANK] &&
          !rd_hold[b/BANKS_PER_RANK][(b/BANKS_PER_BG)%NUM_BG];
      o_can_wr[b] = next_wr[b] && !rank_asleep[b/BANKS_PER_RANK] &&
          !wr_hold[b/BANKS_PER_RANK][(b/BANKS_PER_BG)%NUM_BG];
    end
  end

  // Command slot arbitration
  qz_sched_arb #(
      .NUM_RANKS(NUM_RANKS),
      .OWN_W    (OWN_W)
  ) u_arb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_serving       (serving),
      .i_write_mode    (write_mode_r),
      .i_drain         (i_drain),
      .i_own_limit     (own_limit_r),
      .i_row_issue_r   (row_issue_r),
      .i_rd_credit_ok  (i_rd_credit_ok),
      .i_blk           (i_blk),
      .i_rh_taken      (o_rh_row_take),
      .i_rec_taken     (o_rec_row_take),
      .i_scrub_taken   (o_scrub_row_take),
      .i_rd_col_cand   (i_rd_col_cand),
      .i_rd_row_cand   (i_rd_row_cand),
      .i_wr_col_cand   (i_wr_col_cand),
      .i_rmw_col_cand  (i_rmw_col_cand),
      .i_wq_row_cand   (i_wq_row_cand),
      .i_rh_row        (i_rh_row),
      .i_rec_row       (i_rec_row),
      .i_rec_col       (i_rec_col),
      .i_rec_hold      (i_rec_hold),
      .i_scrub_row     (i_scrub_row),
      .i_scrub_col     (i_scrub_col),
      .i_rh_act_block  (i_rh_act_block),
      .i_rh_mitig_only (i_rh_mitig_only),
      .i_rq_hit_any    (i_rq_hit_any),
      .i_rq_hit_multi  (i_rq_hit_multi),
      .i_wq_hit_any    (i_wq_hit_any),
      .i_wq_hit_multi  (i_wq_hit_multi),
      .i_bank_state    (o_bank_state),
      .i_can_act       (can_act),
      .i_can_pre       (can_pre),
      .i_can_rd        (can_rd),
      .i_can_wr        (can_wr),
      .i_ap_rd_ok      (ap_rd_ok),
      .i_ap_wr_ok      (ap_wr_ok),
      .i_reserve       (reserve),
      .i_can_preab     (can_preab),
      .i_can_refab     (can_refab),
      .i_can_presb     (can_presb),
      .i_can_refsb     (can_refsb),
      .i_can_sre       (can_sre),
      .i_can_srx       (can_srx),
      .i_can_pde       (can_pde),
      .i_can_pdx       (can_pdx),
      .i_rank_idle     (rank_idle),
      .i_asleep        (rank_asleep),
      .i_ref_valid     (ref_valid),
      .i_ref_cmd       (ref_cmd),
      .i_ref_index     (ref_index),
      .i_ref_forced    (ref_forced),
      .i_pwr_valid     (pwr_valid),
      .i_pwr_urgent    (pwr_urgent),
      .i_pwr_cmd       (pwr_cmd),
      .i_pwr_rank      (pwr_rank),
      .o_rd_col_take   (o_rd_col_take),
      .o_rmw_col_take  (o_rmw_col_take),
      .o_wr_col_take   (o_wr_col_take),
      .o_rec_col_take  (o_rec_col_take),
      .o_scrub_col_take(o_scrub_col_take),
      .o_rd_row_take   (o_rd_row_take),
      .o_wq_row_take   (o_wq_row_take),
      .o_rh_row_take   (rh_row_pick),
      .o_rec_row_take  (rec_row_pick),
      .o_scrub_row_take(scrub_row_pick),
      .o_ref_take      (ref_take),
      .o_pwr_take      (pwr_take),
      .o_owned         (owned),
      .o_row_pick      (row_pick),
      .o_col_issue     (o_col_issue)
  );

  // Register the row command
  // The PHY, the tables and the queues all take the row command from here, a
  // cycle after its pick, so the pick path ends in this register. The
  // tracker, the recovery engine and the scrubber form their requests from
  // the bank table and tell their own commands from the broadcast, so their
  // row takes are given with row_issue_r. The queues' takes stay in the pick
  // cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_issue_r      <= '0;
      row_issue_r.cmd  <= ROW_NOP;
      host_row_r       <= 1'b0;
      o_rh_row_take    <= 1'b0;
      o_rec_row_take   <= 1'b0;
      o_scrub_row_take <= 1'b0;
    end else begin
      row_issue_r      <= row_pick;
      host_row_r       <= o_rd_row_take || o_wq_row_take;
      o_rh_row_take    <= rh_row_pick;
      o_rec_row_take   <= rec_row_pick;
      o_scrub_row_take <= scrub_row_pick;
    end
  end

  assign o_row_issue = row_issue_r;
  assign o_row_bcast_valid = (row_issue_r.cmd != ROW_NOP);
  assign o_row_bcast = row_issue_r;

`ifndef SYNTHESIS
  // Keep the column command as the PHY sees it
  // Both commands reach the PHY ports a cycle after their pick, so a checker
  // that watches the PHY's order takes row_issue_r beside this register. Only
  // its bank fields are read in this unit.
  /* verilator lint_off UNUSEDSIGNAL */
  col_issue_t col_issue_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_issue_r <= '0;
    end else begin
      col_issue_r <= o_col_issue;
    end
  end

`ifndef FORMAL
  // Bound a forced refresh step by the longest wait its banks can impose
  // The sum settles in two register steps, as the hardware limits do.
  logic [NUM_RANKS-1:0][FORCE_WAIT_W-1:0] force_wait_r;
  logic [2:0][FORCE_WAIT_W-1:0] force_part_r;
  logic [FORCE_WAIT_W-1:0] force_bound_r;

  always_ff @(posedge i_clk) begin
    force_part_r[0] <= FORCE_WAIT_W'(i_timing.ras) + FORCE_WAIT_W'(i_timing.rtp) +
        FORCE_WAIT_W'(i_timing.wr) + FORCE_WAIT_W'(i_timing.rp);
    force_part_r[1] <= FORCE_WAIT_W'(i_timing.rc) + FORCE_WAIT_W'(i_timing.rfc) +
        FORCE_WAIT_W'(i_timing.rfcsb) + FORCE_WAIT_W'(i_timing.refsbrd);
    force_part_r[2] <= FORCE_WAIT_W'(i_timing.cpded) + FORCE_WAIT_W'(i_timing.pd) +
        FORCE_WAIT_W'(i_timing.xp) + FORCE_WAIT_W'(16);
    force_bound_r <= force_part_r[0] + force_part_r[1] + force_part_r[2];
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!i_rst_n || !ref_forced[r] || ref_take[r] || (rank_asleep[r] && i_drain)) begin
        force_wait_r[r] <= '0;
      end else if (force_wait_r[r] != '1) begin
        force_wait_r[r] <= force_wait_r[r] + 1'b1;
      end
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_refresh_checks
    a_forced_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) force_wait_r[r] <= force_bound_r)
    else $error("forced refresh of rank %0d stalled for %0d cycles", r, force_wait_r[r]);

    // A rank leaves self-refresh with no refresh debt
    a_no_debt_after_self_refresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $fell(
        self_refresh[r]
    ) |-> !ref_owed[r] && !ref_forced[r])
    else $error("rank %0d left self-refresh with a refresh owed", r);
  end

  // Hold in row_issue_r only the command picked in the cycle before
  a_row_issue_from_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> row_issue_r == $past(
      row_pick
  ))
  else $error("row_issue_r differs from the row command picked in the cycle before");

  a_bcast_is_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_row_bcast == o_row_issue) && (o_row_bcast_valid == (o_row_issue.cmd != ROW_NOP)))
  else $error("row broadcast differs from the row issue");

  a_phy_row_col_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      col_issue_r.valid && ((row_issue_r.cmd == ROW_ACT) || (row_issue_r.cmd == ROW_PRE)) |->
      ({col_issue_r.rank, col_issue_r.bg, col_issue_r.bank} !=
       {row_issue_r.rank, row_issue_r.bg, row_issue_r.bank}))
  else $error("row and column command to one bank in one PHY cycle");

  // Start no earlier than two cycles after the enable, when every value two
  // settle registers behind the timing inputs has settled
  a_settled_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && (state_r != ST_IDLE) && (state_r != ST_INIT_WAIT) && ($past(
      state_r
  ) == ST_INIT_WAIT) |-> $past(
      i_enable, 2
  ))
  else $error("scheduler started before its derived timing values settled");

  // Run only with the write timings that the enable write checks
  // The register unit refuses an enable while T_WTR_S, T_WTR_L or T_WR lies
  // below the end of the write burst plus the JEDEC minimum.
  logic [TIMING_W+1:0] write_latency;
  logic write_timings_legal;

  assign write_latency = (TIMING_W + 2)'(i_timing.wl);
  assign write_timings_legal = ((TIMING_W + 2)'(i_timing.wtr_s) >= write_latency + 3) &&
      ((TIMING_W + 2)'(i_timing.wtr_l) >= write_latency + 6) &&
      ((TIMING_W + 2)'(i_timing.wr) >= write_latency + 13);

  a_write_timings :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_running |-> write_timings_legal)
  else
    $error(
        "running with T_WL %0d, T_WTR_S %0d, T_WTR_L %0d, T_WR %0d",
        i_timing.wl,
        i_timing.wtr_s,
        i_timing.wtr_l,
        i_timing.wr
    );

  // Keep every RD and precharge behind the write data of an earlier WR
  // The ages count cycles from the pick. A row and a column command of one
  // pick reach the PHY in the same cycle, so the ages are PHY distances. An
  // ACT after a WR to its bank comes after a precharge and T_RP.
  localparam int AGE_W = TIMING_W + 2;

  logic [NUM_RANKS-1:0][AGE_W-1:0] rank_wr_age_r;
  logic [NUM_BANKS-1:0][AGE_W-1:0] bank_wr_age_r;
  logic [AGE_W-1:0] read_floor_r;
  logic [AGE_W-1:0] precharge_floor_r;
  logic [AGE_W-1:0] act_floor_r;
  bank_idx_t pick_bank;
  bank_idx_t col_pick_bank;
  logic [NUM_BANKS-1:0] pick_closes;

  always_ff @(posedge i_clk) begin
    read_floor_r      <= AGE_W'(i_timing.wl) + AGE_W'(3);
    precharge_floor_r <= AGE_W'(i_timing.wl) + AGE_W'(13);
    act_floor_r       <= AGE_W'(i_timing.wl) + AGE_W'(13) + AGE_W'(i_timing.rp);
  end

  assign pick_bank = {row_pick.rank, row_pick.bg, row_pick.bank};
  assign col_pick_bank = {o_col_issue.rank, o_col_issue.bg, o_col_issue.bank};

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!i_rst_n) begin
        rank_wr_age_r[r] <= '1;
      end else if (o_col_issue.valid && (o_col_issue.cmd == COL_WR) &&
                   (o_col_issue.rank == RANK_W'(r))) begin
        rank_wr_age_r[r] <= AGE_W'(1);
      end else if (rank_wr_age_r[r] != '1) begin
        rank_wr_age_r[r] <= rank_wr_age_r[r] + 1'b1;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n) begin
        bank_wr_age_r[b] <= '1;
      end else if (o_col_issue.valid && (o_col_issue.cmd == COL_WR) &&
                   (col_pick_bank == bank_idx_t'(b))) begin
        bank_wr_age_r[b] <= AGE_W'(1);
      end else if (bank_wr_age_r[b] != '1) begin
        bank_wr_age_r[b] <= bank_wr_age_r[b] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic same_rank;
      same_rank = (row_pick.rank == RANK_W'(b / BANKS_PER_RANK));
      pick_closes[b] = same_rank && (((row_pick.cmd == ROW_PRE) && (pick_bank == bank_idx_t'(b))) ||
          ((row_pick.cmd == ROW_PRESB) && (row_pick.bank == BANK_W'(b % BANKS_PER_BG))) ||
          (row_pick.cmd == ROW_PREAB));
    end
  end

  a_write_to_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_col_issue.valid && (o_col_issue.cmd == COL_RD) |->
      (rank_wr_age_r[o_col_issue.rank] >= read_floor_r))
  else
    $error(
        "RD to rank %0d %0d cycles after a WR, before its write data",
        o_col_issue.rank,
        rank_wr_age_r[o_col_issue.rank]
    );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_write_recovery
    a_write_to_precharge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick_closes[b] |-> (bank_wr_age_r[b] >= precharge_floor_r))
    else
      $error(
          "precharge of bank %0d %0d cycles after a WR, within its write recovery",
          b,
          bank_wr_age_r[b]
      );

    a_write_to_activate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (row_pick.cmd == ROW_ACT) && (pick_bank == bank_idx_t'(b)) |->
        (bank_wr_age_r[b] >= act_floor_r))
    else
      $error(
          "ACT to bank %0d %0d cycles after a WR, within its write recovery", b, bank_wr_age_r[b]
      );
  end

  a_no_start_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain && !started |->
      (o_row_issue.cmd == ROW_NOP) && !o_col_issue.valid)
  else $error("command sent during an ADR before the controller started");

  // Run only once the tracker has cleared its tables
  logic rh_ready_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rh_ready_seen_r <= 1'b0;
    end else if (i_rh_ready) begin
      rh_ready_seen_r <= 1'b1;
    end
  end

  a_tracker_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_running |-> rh_ready_seen_r)
  else $error("running before the tracker was ready");

  // Send nothing while the ranks are reported asleep for an ADR
  a_quiet_when_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sr_done && started && i_drain |-> (o_row_issue.cmd == ROW_NOP) && !o_col_issue.valid)
  else $error("command sent while self-refresh is reported done");

  // Pick nothing while the ranks are reported asleep, and no SRX in the next
  // cycle either, so that o_adr_done never covers an SRX on its way
  a_asleep_nothing_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sr_done && started |=> (o_row_issue.cmd == ROW_NOP) ##1 (o_row_issue.cmd != ROW_SRX))
  else $error("command picked or SRX requested while self-refresh is reported done");

`endif

  // Bound the progress of a host request that has opened its bank
  // One watch per bank and queue follows the first request whose ACT opened
  // the bank, until its column command. The count skips cycles in which a
  // column command issues or the request's column command is not allowed.
  localparam int WATCH_W = 20;
  localparam int WATCH_QUEUES = 2;
  localparam int WATCH_RD = 0;
  localparam int WATCH_WQ = 1;

  logic [WATCH_W-1:0] progress_bound_r;
  logic [NUM_BANK_IDX-1:0] held_now;
  logic [WATCH_QUEUES-1:0][NUM_BANK_IDX-1:0] watch_valid_r;
  logic [WATCH_QUEUES-1:0][NUM_BANK_IDX-1:0][WQ_IDX_W-1:0] watch_idx_r;
  logic [WATCH_QUEUES-1:0][NUM_BANK_IDX-1:0][WATCH_W-1:0] watch_count_r;
  logic [WATCH_QUEUES-1:0][NUM_BANK_IDX-1:0] watch_counted;
  logic [WATCH_QUEUES-1:0][NUM_BANK_IDX-1:0] watch_done;
  bank_idx_t watch_row_bank;
  bank_idx_t watch_col_bank;

  always_ff @(posedge i_clk) begin
    progress_bound_r <= WATCH_W'(RQ_DEPTH + WQ_DEPTH + 1) *
        (WATCH_W'(6) * WATCH_W'(longest) + WATCH_W'(16)) +
        WATCH_W'((i_cfg.starve_cap > i_cfg.write_age_cap) ? i_cfg.starve_cap : i_cfg.write_age_cap);
  end

  assign watch_row_bank = {row_pick.rank, row_pick.bg, row_pick.bank};
  assign watch_col_bank = {o_col_issue.rank, o_col_issue.bg, o_col_issue.bank};

  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      logic stalled;
      held_now[b] = i_rh_act_block[b] || (i_rec_hold.valid &&
          ({i_rec_hold.addr.rank, i_rec_hold.addr.bg, i_rec_hold.addr.bank} == bank_idx_t'(b)));
      stalled = o_col_issue.valid || !i_rd_credit_ok || i_blk.valid || held_now[b] || reserve[b] ||
          ((b < NUM_BANKS) && rank_asleep[b/BANKS_PER_RANK]);
      watch_counted[WATCH_RD][b] = watch_valid_r[WATCH_RD][b] && !stalled && !write_mode_r &&
          !i_drain;
      watch_counted[WATCH_WQ][b] = watch_valid_r[WATCH_WQ][b] && !stalled &&
          (write_mode_r || i_rmw_col_cand.valid);
      watch_done[WATCH_RD][b] = o_rd_col_take && (watch_col_bank == bank_idx_t'(b)) &&
          (i_rd_col_cand.idx == watch_idx_r[WATCH_RD][b]);
      watch_done[WATCH_WQ][b] = (watch_col_bank == bank_idx_t'(b)) &&
          ((o_wr_col_take && (i_wr_col_cand.idx == watch_idx_r[WATCH_WQ][b])) ||
           (o_rmw_col_take && (i_rmw_col_cand.idx == watch_idx_r[WATCH_WQ][b])));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < WATCH_QUEUES; q++) begin
      for (int b = 0; b < NUM_BANK_IDX; b++) begin
        if (!i_rst_n || watch_done[q][b]) begin
          watch_valid_r[q][b] <= 1'b0;
          watch_count_r[q][b] <= '0;
        end else if ((row_pick.cmd == ROW_ACT) && (watch_row_bank == bank_idx_t'(b)) &&
                     ((q == WATCH_RD) ? o_rd_row_take : o_wq_row_take) && !watch_valid_r[q][b]) begin
          watch_valid_r[q][b] <= 1'b1;
          watch_idx_r[q][b]   <= (q == WATCH_RD) ? i_rd_row_cand.idx : i_wq_row_cand.idx;
          watch_count_r[q][b] <= '0;
        end else if (watch_counted[q][b] && (watch_count_r[q][b] != '1)) begin
          watch_count_r[q][b] <= watch_count_r[q][b] + 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < WATCH_QUEUES; q++) begin : g_progress_queue
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_progress_bank
`ifndef FORMAL
      a_bank_progress :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          watch_counted[q][b] |-> (watch_count_r[q][b] < progress_bound_r))
      else
        $error(
            "request %0d of queue %0d waited %0d counted cycles on bank %0d",
            watch_idx_r[q][b],
            q,
            watch_count_r[q][b],
            b
        );
`endif

      // The same bound as one expression, which the formal tools take
      // with FORMAL defined and SYNTHESIS undefined
      always_ff @(posedge i_clk) begin
        if (i_rst_n) begin
          a_bank_progress_formal : assert (watch_count_r[q][b] <= progress_bound_r);
        end
      end
    end
  end
`endif

endmodule
