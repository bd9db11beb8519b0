// Bank table and timing eligibility

module qz_bank_timing
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // The refresh interval and write latency are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t                                          i_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_issue_t                                       i_row_issue,
    input  col_issue_t                                       i_col_issue,
    input  logic        [   NUM_RANKS-1:0]                   i_sr_load,
    // The banks of an absent rank are never reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [NUM_BANK_IDX-1:0]                   i_reserve,
    /* verilator lint_on UNUSEDSIGNAL */
    output bank_state_t [NUM_BANK_IDX-1:0]                   o_bank_state,
    output logic        [NUM_BANK_IDX-1:0]                   o_can_act,
    output logic        [NUM_BANK_IDX-1:0]                   o_can_pre,
    output logic        [NUM_BANK_IDX-1:0]                   o_can_rd,
    output logic        [NUM_BANK_IDX-1:0]                   o_can_wr,
    output logic        [NUM_BANK_IDX-1:0]                   o_next_act,
    output logic        [NUM_BANK_IDX-1:0]                   o_next_pre,
    output logic        [NUM_BANK_IDX-1:0]                   o_next_rd,
    output logic        [NUM_BANK_IDX-1:0]                   o_next_wr,
    output logic        [NUM_BANK_IDX-1:0]                   o_ap_rd_ok,
    output logic        [NUM_BANK_IDX-1:0]                   o_ap_wr_ok,
    output logic        [   NUM_RANKS-1:0]                   o_can_preab,
    output logic        [   NUM_RANKS-1:0]                   o_can_refab,
    output logic        [   NUM_RANKS-1:0][BANKS_PER_BG-1:0] o_can_presb,
    output logic        [   NUM_RANKS-1:0][BANKS_PER_BG-1:0] o_can_refsb,
    output logic        [   NUM_RANKS-1:0]                   o_can_sre,
    output logic        [   NUM_RANKS-1:0]                   o_can_srx,
    output logic        [   NUM_RANKS-1:0]                   o_can_pde,
    output logic        [   NUM_RANKS-1:0]                   o_can_pdx,
    output logic        [   NUM_RANKS-1:0]                   o_rank_ready,
    output logic        [   NUM_RANKS-1:0]                   o_rank_open,
    output logic        [   NUM_RANKS-1:0][BANKS_PER_BG-1:0] o_index_open
);

  localparam int NUM_BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int ACT_WAIT_W = TIMING_W + 1;

  typedef logic [TIMING_W-1:0] wait_t;
  typedef logic [ACT_WAIT_W-1:0] act_wait_t;

  function automatic act_wait_t next_wait(input act_wait_t current, input logic load,
                                          input act_wait_t value);
    act_wait_t down;
    down = (current == '0) ? '0 : current - 1'b1;
    return (load && (value > down)) ? value : down;
  endfunction

  // Zero in this cycle, from last cycle's count and last cycle's load
  function automatic logic idle_now(input act_wait_t previous, input logic load,
                                    input act_wait_t value);
    return (previous <= act_wait_t'(1)) && !(load && (value != '0));
  endfunction

  // At most one in this cycle, so zero in the next one
  function automatic logic idle_next(input act_wait_t previous, input logic load,
                                     input act_wait_t value);
    return (previous <= act_wait_t'(2)) && !(load && (value > act_wait_t'(1)));
  endfunction

  function automatic wait_t minus_one(input wait_t value);
    return (value == '0) ? '0 : value - 1'b1;
  endfunction

  // The tracker counts one ACT per rank every two cycles, so ACTs of a rank
  // stay at least two cycles apart whatever tRRD holds
  function automatic wait_t rrd_floor(input wait_t value);
    return (value < wait_t'(2)) ? wait_t'(2) : value;
  endfunction

  // Register the timings that place an auto-precharge, and every timing less one
  wait_t   rp_r;
  wait_t   rtp_r;
  wait_t   wr_r;
  timing_t timing_m1_r;

  always_ff @(posedge i_clk) begin
    rp_r  <= i_timing.rp;
    rtp_r <= i_timing.rtp;
    wr_r  <= i_timing.wr;
  end

  // Precompute how an auto-precharge load compares with the idle limits
  // The reopen wait of an auto-precharge is a sum, and adding it up in the
  // cycle of the check put the adder on the pick path. Each check only needs
  // to know whether the sum passes one or two, which these flags give.
  logic  rtp_rp_over1_r;
  logic  rtp_rp_over2_r;
  logic  wr_rp_over1_r;
  logic  wr_rp_over2_r;
  wait_t ras_need1_r;
  wait_t ras_need2_r;

  // Settle the reopen waits of an auto-precharge, less one
  function automatic act_wait_t sum_minus_one(input wait_t a, input wait_t b);
    act_wait_t sum;
    sum = act_wait_t'(a) + act_wait_t'(b);
    return (sum == '0) ? '0 : sum - 1'b1;
  endfunction

  act_wait_t rtp_rp_m1_r;
  act_wait_t wr_rp_m1_r;

  always_ff @(posedge i_clk) begin
    rtp_rp_m1_r <= sum_minus_one(i_timing.rtp, i_timing.rp);
    wr_rp_m1_r  <= sum_minus_one(i_timing.wr, i_timing.rp);
  end

  always_ff @(posedge i_clk) begin
    rtp_rp_over1_r <= (ACT_WAIT_W'(i_timing.rtp) + ACT_WAIT_W'(i_timing.rp) > ACT_WAIT_W'(1));
    rtp_rp_over2_r <= (ACT_WAIT_W'(i_timing.rtp) + ACT_WAIT_W'(i_timing.rp) > ACT_WAIT_W'(2));
    wr_rp_over1_r  <= (ACT_WAIT_W'(i_timing.wr) + ACT_WAIT_W'(i_timing.rp) > ACT_WAIT_W'(1));
    wr_rp_over2_r  <= (ACT_WAIT_W'(i_timing.wr) + ACT_WAIT_W'(i_timing.rp) > ACT_WAIT_W'(2));
    ras_need1_r    <= (i_timing.rp > wait_t'(1)) ? '0 : wait_t'(2) - i_timing.rp;
    ras_need2_r    <= (i_timing.rp > wait_t'(2)) ? '0 : wait_t'(3) - i_timing.rp;
  end

  always_ff @(posedge i_clk) begin
    timing_m1_r          <= '0;
    timing_m1_r.rcd      <= minus_one(i_timing.rcd);
    timing_m1_r.rp       <= minus_one(i_timing.rp);
    timing_m1_r.ras      <= minus_one(i_timing.ras);
    timing_m1_r.rc       <= minus_one(i_timing.rc);
    timing_m1_r.rtp      <= minus_one(i_timing.rtp);
    timing_m1_r.wr       <= minus_one(i_timing.wr);
    timing_m1_r.rrd_s    <= minus_one(rrd_floor(i_timing.rrd_s));
    timing_m1_r.rrd_l    <= minus_one(rrd_floor(i_timing.rrd_l));
    timing_m1_r.faw      <= minus_one(i_timing.faw);
    timing_m1_r.ccd_s    <= minus_one(i_timing.ccd_s);
    timing_m1_r.ccd_l    <= minus_one(i_timing.ccd_l);
    timing_m1_r.ccd_l_wr <= minus_one(i_timing.ccd_l_wr);
    timing_m1_r.wtr_s    <= minus_one(i_timing.wtr_s);
    timing_m1_r.wtr_l    <= minus_one(i_timing.wtr_l);
    timing_m1_r.rtw      <= minus_one(i_timing.rtw);
    timing_m1_r.rtrs     <= minus_one(i_timing.rtrs);
    timing_m1_r.rfc      <= minus_one(i_timing.rfc);
    timing_m1_r.rfcsb    <= minus_one(i_timing.rfcsb);
    timing_m1_r.refsbrd  <= minus_one(i_timing.refsbrd);
    timing_m1_r.xp       <= minus_one(i_timing.xp);
    timing_m1_r.xs       <= minus_one(i_timing.xs);
    timing_m1_r.cksre    <= minus_one(i_timing.cksre);
    timing_m1_r.cpded    <= minus_one(i_timing.cpded);
    timing_m1_r.pd       <= minus_one(i_timing.pd);
  end

  // Flag the bank loads that pass the idle limits
  logic rc_over0_r;
  logic rc_over1_r;
  logic rp_over0_r;
  logic rp_over1_r;
  logic rfcsb_over0_r;
  logic rfcsb_over1_r;

  logic rtp_over0_r;
  logic rtp_over1_r;
  logic wr_over0_r;
  logic wr_over1_r;
  logic rtp_m1_over0_r;
  logic rtp_m1_over1_r;
  logic wr_m1_over0_r;
  logic wr_m1_over1_r;

  always_ff @(posedge i_clk) begin
    rtp_over0_r    <= (i_timing.rtp > wait_t'(0));
    rtp_over1_r    <= (i_timing.rtp > wait_t'(1));
    wr_over0_r     <= (i_timing.wr > wait_t'(0));
    wr_over1_r     <= (i_timing.wr > wait_t'(1));
    rtp_m1_over0_r <= (minus_one(i_timing.rtp) > wait_t'(0));
    rtp_m1_over1_r <= (minus_one(i_timing.rtp) > wait_t'(1));
    wr_m1_over0_r  <= (minus_one(i_timing.wr) > wait_t'(0));
    wr_m1_over1_r  <= (minus_one(i_timing.wr) > wait_t'(1));
  end

  always_ff @(posedge i_clk) begin
    rc_over0_r    <= (minus_one(i_timing.rc) > wait_t'(0));
    rc_over1_r    <= (minus_one(i_timing.rc) > wait_t'(1));
    rp_over0_r    <= (minus_one(i_timing.rp) > wait_t'(0));
    rp_over1_r    <= (minus_one(i_timing.rp) > wait_t'(1));
    rfcsb_over0_r <= (minus_one(i_timing.rfcsb) > wait_t'(0));
    rfcsb_over1_r <= (minus_one(i_timing.rfcsb) > wait_t'(1));
  end

  // Take the row command from row_issue_r and register the column command
  // Each counter register holds last cycle's count, and the command picked
  // last cycle is applied to it combinationally. The row command arrives
  // already registered, and the column command is registered here, so the pick
  // path ends in these registers rather than in every counter.
  col_issue_t col_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_prev_r <= '0;
    end else begin
      col_prev_r <= i_col_issue;
    end
  end

  // Rank counters
  logic [NUM_RANKS-1:0] rank_ready;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] rank_act_ok;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] rank_rd_ok;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] rank_wr_ok;
  logic [NUM_RANKS-1:0] rank_refab_ok;
  logic [NUM_RANKS-1:0] rank_refsb_ok;
  logic [NUM_RANKS-1:0] rank_sre_ok;
  logic [NUM_RANKS-1:0] rank_pdx_ok;
  logic [NUM_RANKS-1:0] rank_ready_next;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] rank_act_next;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] rank_rd_next;
  logic [NUM_RANKS-1:0][NUM_BG-1:0] rank_wr_next;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    qz_rank_timing #(
        .RANK(RANK_W'(r))
    ) u_rank_timing (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_timing_m1 (timing_m1_r),
        .i_row_issue (i_row_issue),
        .i_col_issue (i_col_issue),
        .i_col_prev  (col_prev_r),
        .i_sr_load   (i_sr_load[r]),
        .o_ready     (rank_ready[r]),
        .o_act_ok    (rank_act_ok[r]),
        .o_rd_ok     (rank_rd_ok[r]),
        .o_wr_ok     (rank_wr_ok[r]),
        .o_refab_ok  (rank_refab_ok[r]),
        .o_refsb_ok  (rank_refsb_ok[r]),
        .o_sre_ok    (rank_sre_ok[r]),
        .o_srx_ok    (o_can_srx[r]),
        .o_pdx_ok    (rank_pdx_ok[r]),
        .o_ready_next(rank_ready_next[r]),
        .o_act_next  (rank_act_next[r]),
        .o_rd_next   (rank_rd_next[r]),
        .o_wr_next   (rank_wr_next[r])
    );
  end

  // Per-bank state
  logic [NUM_BANKS-1:0] open_r;
  logic [NUM_BANKS-1:0] act_idle;
  logic [NUM_BANKS-1:0] pre_idle;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int BANK_RANK = b / BANKS_PER_RANK;
    localparam logic [RANK_W-1:0] RANK_FIELD = RANK_W'(BANK_RANK);
    localparam logic [BG_W-1:0] BG_FIELD = BG_W'((b / BANKS_PER_BG) % NUM_BG);
    localparam logic [BANK_W-1:0] BANK_FIELD = BANK_W'(b % BANKS_PER_BG);

    logic open_nxt;
    row_t row_r;
    row_t row_nxt;
    act_wait_t act_wait_r;
    act_wait_t act_wait;
    wait_t ras_wait_r;
    act_wait_t ras_wait;
    wait_t cas_pre_wait_r;
    act_wait_t cas_pre_wait;
    wait_t col_wait_r;
    wait_t col_wait;

    // Decode the registered row command and this cycle's column command
    logic row_rank;
    logic act_here;
    logic pre_here;
    logic col_here;
    logic close_pre;

    assign row_rank = (i_row_issue.rank == RANK_FIELD);
    assign act_here = row_rank && (i_row_issue.cmd == ROW_ACT) && (i_row_issue.bg == BG_FIELD) &&
        (i_row_issue.bank == BANK_FIELD);
    assign pre_here = row_rank && (((i_row_issue.cmd == ROW_PRE) && (i_row_issue.bg == BG_FIELD) &&
        (i_row_issue.bank == BANK_FIELD)) || ((i_row_issue.cmd == ROW_PRESB) &&
        (i_row_issue.bank == BANK_FIELD)) || (i_row_issue.cmd == ROW_PREAB));
    assign col_here = i_col_issue.valid && (i_col_issue.rank == RANK_FIELD) &&
        (i_col_issue.bg == BG_FIELD) && (i_col_issue.bank == BANK_FIELD);
    assign close_pre = pre_here && open_r[b];

    // Update the open row
    always_comb begin
      open_nxt = open_r[b];
      row_nxt  = row_r;
      if (act_here) begin
        open_nxt = 1'b1;
        row_nxt  = i_row_issue.row;
      end else if (close_pre || (col_here && i_col_issue.ap)) begin
        open_nxt = 1'b0;
      end
    end

    // Decode last cycle's picks
    logic act_prev;
    logic refsb_prev;
    logic col_prev;
    logic rd_prev;
    logic ap_prev;

    assign act_prev = act_here;
    assign refsb_prev = row_rank && (i_row_issue.cmd == ROW_REFSB) &&
        (i_row_issue.bank == BANK_FIELD);
    // Register this bank's decode of the column command, so the precharge
    // checks of the next cycle start at a flop of their own instead of at a
    // decode that fans out to every bank
    logic col_prev_hit_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        col_prev_hit_r <= 1'b0;
      end else begin
        col_prev_hit_r <= col_here;
      end
    end

    assign col_prev = col_prev_hit_r;
    assign rd_prev  = col_prev && (col_prev_r.cmd == COL_RD);
    assign ap_prev  = col_prev && col_prev_r.ap;

    // Place the implicit precharge of last cycle's auto-precharge
    // The tRAS count of last cycle is in its register, since no ACT can reach
    // a bank in the cycle of its column command.
    act_wait_t ap_delay;
    act_wait_t ap_reopen;

    // Tell whether the reopen wait of the auto-precharge passes one or two
    logic ap_over1;
    logic ap_over2;

    assign ap_over1 = rd_prev ? (rtp_rp_over1_r || (ras_wait_r >= ras_need1_r)) : wr_rp_over1_r;
    assign ap_over2 = rd_prev ? (rtp_rp_over2_r || (ras_wait_r >= ras_need2_r)) : wr_rp_over2_r;

    assign ap_delay = rd_prev ? ((rtp_r > ras_wait_r) ?
        act_wait_t'(rtp_r) : act_wait_t'(ras_wait_r)) : act_wait_t'(wr_r);
    act_wait_t ras_reopen;

    assign ras_reopen = sum_minus_one(ras_wait_r, rp_r);
    assign ap_reopen = !rd_prev ? wr_rp_m1_r : ((ras_reopen > rtp_rp_m1_r) ? ras_reopen : rtp_rp_m1_r);

    // Apply last cycle's commands to this cycle's counts
    logic act_loaded;
    act_wait_t act_load;
    act_wait_t cas_load;

    always_comb begin
      act_loaded = act_prev || close_pre || refsb_prev || ap_prev;
      act_load   = '0;
      if (act_prev) begin
        act_load = act_wait_t'(timing_m1_r.rc);
      end else if (close_pre) begin
        act_load = act_wait_t'(timing_m1_r.rp);
      end else if (refsb_prev) begin
        act_load = act_wait_t'(timing_m1_r.rfcsb);
      end
      if (ap_prev) begin
        act_load = ap_reopen;
      end
      act_wait = next_wait(act_wait_r, act_loaded, act_load);

      ras_wait = next_wait(act_wait_t'(ras_wait_r), act_prev, act_wait_t'(timing_m1_r.ras));
      col_wait =
          wait_t'(next_wait(act_wait_t'(col_wait_r), act_prev, act_wait_t'(timing_m1_r.rcd)));

      // Hold explicit precharges off until the implicit one has passed
      cas_load = rd_prev ? act_wait_t'(timing_m1_r.rtp) : act_wait_t'(timing_m1_r.wr);
      if (ap_prev) begin
        cas_load = ap_delay;
      end
      cas_pre_wait = next_wait(act_wait_t'(cas_pre_wait_r), col_prev, cas_load);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r[b]      <= 1'b0;
        act_wait_r     <= '0;
        ras_wait_r     <= '0;
        cas_pre_wait_r <= '0;
        col_wait_r     <= '0;
      end else begin
        open_r[b]      <= open_nxt;
        act_wait_r     <= act_wait;
        ras_wait_r     <= wait_t'(ras_wait);
        cas_pre_wait_r <= wait_t'(cas_pre_wait);
        col_wait_r     <= col_wait;
      end
    end

    // Keep the open row, which is only read while the bank is open
    always_ff @(posedge i_clk) begin
      row_r <= row_nxt;
    end

    // Eligibility of this bank in this cycle
    logic col_idle;

    // Compare the loads with the idle limits from flags
    logic act_load_over0;
    logic act_load_over1;

    always_comb begin
      act_load_over0 = 1'b0;
      act_load_over1 = 1'b0;
      if (act_prev) begin
        act_load_over0 = rc_over0_r;
        act_load_over1 = rc_over1_r;
      end else if (close_pre) begin
        act_load_over0 = rp_over0_r;
        act_load_over1 = rp_over1_r;
      end else if (refsb_prev) begin
        act_load_over0 = rfcsb_over0_r;
        act_load_over1 = rfcsb_over1_r;
      end
      if (ap_prev) begin
        act_load_over0 = ap_over1;
        act_load_over1 = ap_over2;
      end
    end

    assign act_idle[b] = (act_wait_r <= act_wait_t'(1)) && !(act_loaded && act_load_over0);
    // Compare the column command's precharge wait with the idle limits
    logic cas_over0;
    logic cas_over1;

    always_comb begin
      cas_over0 = rd_prev ? rtp_m1_over0_r : wr_m1_over0_r;
      cas_over1 = rd_prev ? rtp_m1_over1_r : wr_m1_over1_r;
      if (ap_prev) begin
        cas_over0 = rd_prev ? (rtp_over0_r || (ras_wait_r > wait_t'(0))) : wr_over0_r;
        cas_over1 = rd_prev ? (rtp_over1_r || (ras_wait_r > wait_t'(1))) : wr_over1_r;
      end
    end

    assign pre_idle[b] = idle_now(
        act_wait_t'(ras_wait_r), act_prev, act_wait_t'(timing_m1_r.ras)
    ) && (cas_pre_wait_r <= wait_t'(1)) && !(col_prev && cas_over0);
    assign col_idle = idle_now(act_wait_t'(col_wait_r), act_prev, act_wait_t'(timing_m1_r.rcd));

    assign o_bank_state[b].open = open_r[b];
    assign o_bank_state[b].row = row_r;
    assign o_can_act[b] = rank_act_ok[BANK_RANK][BG_FIELD] && !open_r[b] && act_idle[b] &&
        !i_reserve[b];
    assign o_can_pre[b] = rank_ready[BANK_RANK] && open_r[b] && pre_idle[b];
    assign o_can_rd[b] = rank_rd_ok[BANK_RANK][BG_FIELD] && open_r[b] && col_idle;
    assign o_can_wr[b] = rank_wr_ok[BANK_RANK][BG_FIELD] && open_r[b] && col_idle;

    // Eligibility in the next cycle, before this cycle's commands
    logic act_idle_next;
    logic pre_idle_next;
    logic col_idle_next;

    assign act_idle_next = (act_wait_r <= act_wait_t'(2)) && !(act_loaded && act_load_over1);
    assign pre_idle_next = idle_next(
        act_wait_t'(ras_wait_r), act_prev, act_wait_t'(timing_m1_r.ras)
    ) && (cas_pre_wait_r <= wait_t'(2)) && !(col_prev && cas_over1);
    assign col_idle_next = idle_next(
        act_wait_t'(col_wait_r), act_prev, act_wait_t'(timing_m1_r.rcd)
    );

    assign o_next_act[b] = rank_act_next[BANK_RANK][BG_FIELD] && !open_r[b] && act_idle_next &&
        !i_reserve[b];
    assign o_next_pre[b] = rank_ready_next[BANK_RANK] && open_r[b] && pre_idle_next;
    assign o_next_rd[b] = rank_rd_next[BANK_RANK][BG_FIELD] && open_r[b] && col_idle_next;
    assign o_next_wr[b] = rank_wr_next[BANK_RANK][BG_FIELD] && open_r[b] && col_idle_next;

    // The implicit precharge must also meet every earlier column command
    assign o_ap_rd_ok[b] = (cas_pre_wait <= ((act_wait_t'(rtp_r) > ras_wait) ?
        act_wait_t'(rtp_r) : ras_wait));
    assign o_ap_wr_ok[b] = (cas_pre_wait <= act_wait_t'(wr_r)) && (ras_wait <= act_wait_t'(wr_r));
  end

  // Banks of an absent rank
  for (genvar b = NUM_BANKS; b < NUM_BANK_IDX; b++) begin : g_absent
    assign o_bank_state[b] = '0;
    assign o_can_act[b] = 1'b0;
    assign o_can_pre[b] = 1'b0;
    assign o_can_rd[b] = 1'b0;
    assign o_can_wr[b] = 1'b0;
    assign o_next_act[b] = 1'b0;
    assign o_next_pre[b] = 1'b0;
    assign o_next_rd[b] = 1'b0;
    assign o_next_wr[b] = 1'b0;
    assign o_ap_rd_ok[b] = 1'b0;
    assign o_ap_wr_ok[b] = 1'b0;
  end

  // Rank and bank-index readiness
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_ready
    logic [BANKS_PER_RANK-1:0] rank_open;
    logic [BANKS_PER_RANK-1:0] rank_act_idle;
    logic [BANKS_PER_RANK-1:0] rank_pre_idle;

    assign rank_open = open_r[r*BANKS_PER_RANK+:BANKS_PER_RANK];
    assign rank_act_idle = act_idle[r*BANKS_PER_RANK+:BANKS_PER_RANK];
    assign rank_pre_idle = pre_idle[r*BANKS_PER_RANK+:BANKS_PER_RANK];

    assign o_rank_ready[r] = rank_ready[r];
    assign o_rank_open[r] = |rank_open;
    assign o_can_preab[r] = rank_ready[r] && (&rank_pre_idle);
    assign o_can_refab[r] = rank_refab_ok[r] && !(|rank_open) && (&rank_act_idle);
    assign o_can_sre[r] = rank_sre_ok[r] && !(|rank_open) && (&rank_act_idle);
    assign o_can_pde[r] = rank_sre_ok[r] && !(|rank_open) && (&rank_act_idle);
    assign o_can_pdx[r] = rank_pdx_ok[r];

    for (genvar i = 0; i < BANKS_PER_BG; i++) begin : g_index
      logic [NUM_BG-1:0] index_open;
      logic [NUM_BG-1:0] index_act_idle;
      logic [NUM_BG-1:0] index_pre_idle;

      for (genvar g = 0; g < NUM_BG; g++) begin : g_bg
        assign index_open[g] = rank_open[g*BANKS_PER_BG+i];
        assign index_act_idle[g] = rank_act_idle[g*BANKS_PER_BG+i];
        assign index_pre_idle[g] = rank_pre_idle[g*BANKS_PER_BG+i];
      end

      assign o_index_open[r][i] = |index_open;
      assign o_can_presb[r][i]  = rank_ready[r] && (&index_pre_idle);
      assign o_can_refsb[r][i]  = rank_refsb_ok[r] && !(|index_open) && (&index_act_idle);
    end
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  logic [BANK_IDX_W-1:0] row_bank;
  logic [BANK_IDX_W-1:0] col_bank;
  logic row_is_act;
  logic row_is_pre;
  logic col_is_rd;
  logic col_is_wr;

  assign row_bank   = {i_row_issue.rank, i_row_issue.bg, i_row_issue.bank};
  assign col_bank   = {i_col_issue.rank, i_col_issue.bg, i_col_issue.bank};
  assign row_is_act = (i_row_issue.cmd == ROW_ACT);
  assign row_is_pre = (i_row_issue.cmd == ROW_PRE);
  assign col_is_rd  = i_col_issue.valid && (i_col_issue.cmd == COL_RD);
  assign col_is_wr  = i_col_issue.valid && (i_col_issue.cmd == COL_WR);

  // Keep the eligibility of the pick cycle for the registered row command
  logic [NUM_BANK_IDX-1:0] can_act_r;
  logic [NUM_BANK_IDX-1:0] can_pre_r;
  logic [NUM_RANKS-1:0] can_preab_r;
  logic [NUM_RANKS-1:0] can_refab_r;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] can_presb_r;
  logic [NUM_RANKS-1:0][BANKS_PER_BG-1:0] can_refsb_r;
  logic [NUM_RANKS-1:0] can_sre_r;
  logic [NUM_RANKS-1:0] can_pde_r;
  logic [NUM_RANKS-1:0] can_pdx_r;

  always_ff @(posedge i_clk) begin
    can_act_r   <= o_can_act;
    can_pre_r   <= o_can_pre;
    can_preab_r <= o_can_preab;
    can_refab_r <= o_can_refab;
    can_presb_r <= o_can_presb;
    can_refsb_r <= o_can_refsb;
    can_sre_r   <= o_can_sre;
    can_pde_r   <= o_can_pde;
    can_pdx_r   <= o_can_pdx;
  end

  a_act_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_is_act |-> can_act_r[row_bank])
  else $error("ACT to bank %0d picked while can_act was low", row_bank);

  a_pre_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_is_pre |-> can_pre_r[row_bank])
  else $error("PRE to bank %0d picked while can_pre was low", row_bank);

  a_rd_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_is_rd |-> o_can_rd[col_bank])
  else $error("RD to bank %0d while can_rd is low", col_bank);

  a_wr_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_is_wr |-> o_can_wr[col_bank])
  else $error("WR to bank %0d while can_wr is low", col_bank);

  a_ap_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_issue.valid && i_col_issue.ap |->
      (col_is_rd ? o_ap_rd_ok[col_bank] : o_ap_wr_ok[col_bank]))
  else $error("auto-precharge on bank %0d would break a precharge timing", col_bank);

  a_preab_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_row_issue.cmd == ROW_PREAB) |-> can_preab_r[i_row_issue.rank])
  else $error("PREab while can_preab is low");

  a_refab_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_row_issue.cmd == ROW_REFAB) |-> can_refab_r[i_row_issue.rank])
  else $error("REFab while can_refab is low");

  a_presb_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_row_issue.cmd == ROW_PRESB) |-> can_presb_r[i_row_issue.rank][i_row_issue.bank])
  else $error("PREsb while can_presb is low");

  a_refsb_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_row_issue.cmd == ROW_REFSB) |-> can_refsb_r[i_row_issue.rank][i_row_issue.bank])
  else $error("REFsb while can_refsb is low");

  a_sre_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_row_issue.cmd == ROW_SRE) |-> can_sre_r[i_row_issue.rank])
  else $error("SRE while can_sre is low");

  a_pde_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_row_issue.cmd == ROW_PDE) |-> can_pde_r[i_row_issue.rank])
  else $error("PDE while can_pde is low");

  a_pdx_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_row_issue.cmd == ROW_PDX) |-> can_pdx_r[i_row_issue.rank])
  else $error("PDX while can_pdx is low");

  a_row_col_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_issue.valid && (row_is_act || row_is_pre) |-> (row_bank != col_bank))
  else $error("column command to bank %0d in the cycle after a row command to it", col_bank);

  // Without a command, this cycle's look-ahead is the next cycle's eligibility
  logic quiet_r;
  logic [NUM_BANK_IDX-1:0] next_act_r;
  logic [NUM_BANK_IDX-1:0] next_pre_r;
  logic [NUM_BANK_IDX-1:0] next_rd_r;
  logic [NUM_BANK_IDX-1:0] next_wr_r;
  logic [NUM_BANK_IDX-1:0] reserve_r;
  logic [NUM_BANK_IDX-1:0] reserve_either;

  always_ff @(posedge i_clk) begin
    quiet_r <= i_rst_n && (i_row_issue.cmd == ROW_NOP) && !i_col_issue.valid && !(|i_sr_load);
    next_act_r <= o_next_act;
    next_pre_r <= o_next_pre;
    next_rd_r <= o_next_rd;
    next_wr_r <= o_next_wr;
    reserve_r <= i_reserve;
  end

  assign reserve_either = i_reserve | reserve_r;

  a_look_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet_r && (i_row_issue.cmd == ROW_NOP) |-> (o_can_pre == next_pre_r) && (o_can_rd == next_rd_r) &&
      (o_can_wr == next_wr_r) && ((o_can_act | reserve_either) == (next_act_r | reserve_either)))
  else $error("look-ahead differs from the eligibility that followed");

  a_rank_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_row_issue.cmd == ROW_NOP) || (int'(i_row_issue.rank) < NUM_RANKS)) &&
      (!i_col_issue.valid || (int'(i_col_issue.rank) < NUM_RANKS)))
  else $error("command to an absent rank");
`endif
`endif

endmodule
