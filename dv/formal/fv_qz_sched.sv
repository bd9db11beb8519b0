// Scheduler proof harness

module fv_qz_sched
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 1,
    parameter timing_t TIMING = '{
        rcd: 2, rp: 2, ras: 3, rc: 5, rtp: 1, wr: 3, rrd_s: 2, rrd_l: 2, faw: 5,
        ccd_s: 1, ccd_l: 2, ccd_l_wr: 3, wtr_s: 2, wtr_l: 3, rtw: 2, rtrs: 2,
        rfc: 5, rfcsb: 3, refsbrd: 2, xp: 2, xs: 4, cksre: 2, cpded: 1, wl: 2,
        refi: 12, pd: 2},
    // T_RCD above T_RAS, the case of the livelock, and T_REFI beyond the depth
    parameter timing_t PROGRESS_TIMING = '{
        rcd: 5, rp: 2, ras: 2, rc: 4, rtp: 1, wr: 2, rrd_s: 2, rrd_l: 2, faw: 4,
        ccd_s: 1, ccd_l: 2, ccd_l_wr: 2, wtr_s: 1, wtr_l: 2, rtw: 2, rtrs: 1,
        rfc: 2, rfcsb: 2, refsbrd: 2, xp: 2, xs: 2, cksre: 2, cpded: 1, wl: 1,
        refi: 1000, pd: 2},
    // Requests served ahead of the watched one, and the age at which it is urgent
    parameter int AHEAD = 0,
    parameter int CAP = 2
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input timing_t                        i_timing,
    input sched_cfg_t                     i_cfg,
    input logic                           i_enable,
    input start_mode_e                    i_start_mode,
    input logic        [   NUM_RANKS-1:0] i_awake_ranks,
    input logic                           i_phy_init_done,
    input col_cand_t                      i_rd_col_cand,
    input row_cand_t                      i_rd_row_cand,
    input col_cand_t                      i_wr_col_cand,
    input col_cand_t                      i_rmw_col_cand,
    input row_cand_t                      i_wq_row_cand,
    input logic        [NUM_BANK_IDX-1:0] i_rq_hit_any,
    input logic        [NUM_BANK_IDX-1:0] i_rq_hit_multi,
    input logic        [NUM_BANK_IDX-1:0] i_wq_hit_any,
    input logic        [NUM_BANK_IDX-1:0] i_wq_hit_multi,
    input logic        [ QUEUE_CNT_W-1:0] i_rq_dram_reads,
    input logic                           i_rq_starved,
    input logic        [ QUEUE_CNT_W-1:0] i_wq_occupancy,
    input logic                           i_wq_aged,
    input aux_row_t                       i_rh_row,
    input logic        [NUM_BANK_IDX-1:0] i_rh_act_block,
    input logic                           i_rh_mitig_only,
    input logic                           i_rh_ready,
    input aux_row_t                       i_rec_row,
    input aux_col_t                       i_rec_col,
    input line_bcast_t                    i_rec_hold,
    input line_bcast_t                    i_blk,
    input aux_row_t                       i_scrub_row,
    input aux_col_t                       i_scrub_col,
    input logic                           i_drain,
    input logic                           i_drain_idle,
    input logic                           i_adr_hold,
    input logic        [   PD_IDLE_W-1:0] i_pd_idle,
    input logic        [   NUM_RANKS-1:0] i_phy_rank_idle,
    input logic        [   NUM_RANKS-1:0] i_rq_rank_pending,
    input logic        [   NUM_RANKS-1:0] i_wq_rank_pending,
    input logic                           i_rd_credit_ok,
    // Watched request of the progress task
    input logic                           i_watch_rmw,
    input logic                           i_watch_arrive
);

  logic o_running;
  logic o_rd_col_take;
  logic o_rd_row_take;
  logic o_wr_col_take;
  logic o_rmw_col_take;
  logic o_wq_row_take;
  logic [NUM_BANK_IDX-1:0] o_bank_has_hit;
  logic o_write_mode;
  bank_state_t [NUM_BANK_IDX-1:0] o_bank_state;
  logic [NUM_BANK_IDX-1:0] o_can_act;
  logic [NUM_BANK_IDX-1:0] o_can_pre;
  logic [NUM_BANK_IDX-1:0] o_can_rd;
  logic [NUM_BANK_IDX-1:0] o_can_wr;
  logic o_row_bcast_valid;
  row_issue_t o_row_bcast;
  logic o_rh_row_take;
  logic o_rec_row_take;
  logic o_rec_col_take;
  logic o_scrub_row_take;
  logic o_scrub_col_take;
  power_state_t o_power_state;
  logic o_sr_done;
  logic o_awake;
  row_issue_t o_row_issue;
  col_issue_t o_col_issue;

  logic init_r = 1'b1;
  sched_cfg_t cfg_r;
  start_mode_e start_mode_r;
  logic [NUM_RANKS-1:0] awake_ranks_r;
  logic phy_init_done_r;

  function automatic logic in_reach(input dram_addr_t addr);
    return addr.rank == '0 && addr.row[ROW_W-1:1] == '0 && addr.bg[BG_W-1:1] == '0 &&
        addr.bank[BANK_W-1:1] == '0;
  endfunction

`ifdef PROGRESS
  // Tie off at the ports what the progress environment leaves out
  // The solver reaches the bound only when the unused banks, requesters and
  // timing values fold away as constants, not as assumptions.
  col_cand_t rd_col_cand, wr_col_cand, rmw_col_cand;
  row_cand_t rd_row_cand, wq_row_cand;
  sched_cfg_t cfg;

  // Keep two banks, one in each of two bank groups, with two rows each
  localparam logic [NUM_BANK_IDX-1:0] REACH_BANKS =
      NUM_BANK_IDX'(1) | (NUM_BANK_IDX'(1) << BANKS_PER_BG);

  function automatic dram_addr_t reach(input dram_addr_t addr);
    dram_addr_t near;
    near = '0;
    near.row[0] = addr.row[0];
    near.bg[0] = addr.bg[0];
    return near;
  endfunction

  always_comb begin
    rd_col_cand = i_rd_col_cand;
    wr_col_cand = i_wr_col_cand;
    rmw_col_cand = i_rmw_col_cand;
    rd_row_cand = i_rd_row_cand;
    wq_row_cand = i_wq_row_cand;
    rd_col_cand.addr = reach(i_rd_col_cand.addr);
    wr_col_cand.addr = reach(i_wr_col_cand.addr);
    rmw_col_cand.addr = reach(i_rmw_col_cand.addr);
    rd_row_cand.addr = reach(i_rd_row_cand.addr);
    wq_row_cand.addr = reach(i_wq_row_cand.addr);
    rd_col_cand.idx = WQ_IDX_W'(i_rd_col_cand.idx[0]);
    wr_col_cand.idx = WQ_IDX_W'(i_wr_col_cand.idx[0]);
    rmw_col_cand.idx = WQ_IDX_W'(i_rmw_col_cand.idx[0]);
    rd_row_cand.idx = WQ_IDX_W'(i_rd_row_cand.idx[0]);
    wq_row_cand.idx = WQ_IDX_W'(i_wq_row_cand.idx[0]);
    cfg = '0;
    cfg.wm_high = i_cfg.wm_high;
    cfg.wm_low = i_cfg.wm_low;
    cfg.starve_cap = CAP_W'(CAP);
    cfg.write_age_cap = CAP_W'(CAP);
    cfg.ref_postpone = POSTPONE_W'(1);
    cfg.ref_pullin = POSTPONE_W'(1);
  end

  qz_sched #(
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .*,
      .i_timing         (PROGRESS_TIMING),
      .i_cfg            (cfg),
      .i_enable         (1'b1),
      .i_start_mode     (START_INIT),
      .i_awake_ranks    ('1),
      .i_phy_init_done  (1'b1),
      .i_rd_col_cand    (rd_col_cand),
      .i_rd_row_cand    (rd_row_cand),
      .i_wr_col_cand    (wr_col_cand),
      .i_rmw_col_cand   (rmw_col_cand),
      .i_wq_row_cand    (wq_row_cand),
      .i_rq_hit_any     (i_rq_hit_any & REACH_BANKS),
      .i_rq_hit_multi   (i_rq_hit_multi & REACH_BANKS),
      .i_wq_hit_any     (i_wq_hit_any & REACH_BANKS),
      .i_wq_hit_multi   (i_wq_hit_multi & REACH_BANKS),
      .i_rq_rank_pending('1),
      .i_wq_rank_pending('1),
      .i_rh_row         ('0),
      .i_rh_act_block   ('0),
      .i_rh_mitig_only  (1'b0),
      .i_rh_ready       (1'b1),
      .i_rec_row        ('0),
      .i_rec_col        ('0),
      .i_rec_hold       ('0),
      .i_blk            ('0),
      .i_scrub_row      ('0),
      .i_scrub_col      ('0),
      .i_drain          (1'b0),
      .i_drain_idle     (1'b0),
      .i_adr_hold       (1'b0),
      .i_pd_idle        (PD_IDLE_W'(6)),
      .i_rd_credit_ok   (1'b1)
  );
`else
  qz_sched #(.NUM_RANKS(NUM_RANKS)) u_dut (.*);
`endif

`ifndef PROGRESS
  // Check the commands in the order the PHY sees them
  // The row command is already registered at its port, so only the column
  // command of the same pick is registered here.
  col_issue_t col_issue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) col_issue_r <= '0;
    else col_issue_r <= o_col_issue;
  end

  qz_sched_check #(
      .NUM_RANKS(NUM_RANKS)
  ) u_check (
      .i_clk,
      .i_rst_n,
      .i_timing,
      .i_start_mode,
      .i_awake_ranks,
      .i_row_issue (o_row_issue),
      .i_col_issue (col_issue_r)
  );
`endif

  // Hold the settings of the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    cfg_r <= i_cfg;
    start_mode_r <= i_start_mode;
    awake_ranks_r <= i_awake_ranks;
    phy_init_done_r <= i_phy_init_done;
  end

  // Start in reset with the controller enabled, a scaled timing set and
  // requests to four banks of rank 0 on two rows, so that a short trace
  // reaches every command
  always_comb begin
    if (init_r) assume (!i_rst_n);
    else begin
      assume (i_rst_n);
      assume (i_cfg == cfg_r);
      assume (i_start_mode == start_mode_r);
      assume (i_awake_ranks == awake_ranks_r);
      assume (!phy_init_done_r || i_phy_init_done);
    end
    assume (i_enable);
    assume (i_timing == TIMING);
    assume (i_cfg.ref_postpone == 4'd1 && i_cfg.ref_pullin == 4'd1);
    assume (i_pd_idle == PD_IDLE_W'(6));
    assume (in_reach(i_rd_col_cand.addr) && in_reach(i_wr_col_cand.addr) && in_reach(i_rmw_col_cand.addr));
    assume (in_reach(i_rd_row_cand.addr) && in_reach(i_wq_row_cand.addr));
    assume (in_reach(i_rh_row.addr) && in_reach(i_rec_row.addr) && in_reach(i_rec_col.addr));
    assume (in_reach(i_scrub_row.addr) && in_reach(i_scrub_col.addr));
    assume (!i_drain_idle || i_drain);
    assume (!i_drain || i_adr_hold);
  end

`ifdef PROGRESS
  // Progress of one watched request
  // The watched request is the oldest of the subchannel. It arrives once, in
  // a cycle of the running controller, and waits until its column command.
  // The queues form a candidate from the look-ahead vectors of the cycle
  // before, as the real queues do, and offer the watched request whenever its
  // command is allowed there. A cycle is counted as the specification counts
  // it, and the harness counts from the request's arrival, so the wait for
  // its bank before its ACT is included.
  localparam int COUNT_W = 10;

  function automatic int longest_timing(input timing_t t);
    int value;
    value = 0;
    for (int k = 0; k < 25; k++) begin
      logic [TIMING_W-1:0] field;
      case (k)
        0: field = t.rcd;
        1: field = t.rp;
        2: field = t.ras;
        3: field = t.rc;
        4: field = t.rtp;
        5: field = t.wr;
        6: field = t.rrd_s;
        7: field = t.rrd_l;
        8: field = t.faw;
        9: field = t.ccd_s;
        10: field = t.ccd_l;
        11: field = t.ccd_l_wr;
        12: field = t.wtr_s;
        13: field = t.wtr_l;
        14: field = t.rtw;
        15: field = t.rtrs;
        16: field = t.rfc;
        17: field = t.rfcsb;
        18: field = t.refsbrd;
        19: field = t.xp;
        20: field = t.xs;
        21: field = t.cksre;
        22: field = t.cpded;
        23: field = t.wl;
        default: field = t.pd;
      endcase
      if (int'(field) > value) value = int'(field);
    end
    return value;
  endfunction

  localparam int T_MAX = longest_timing(PROGRESS_TIMING);
  localparam int BOUND = (AHEAD + 1) * (6 * T_MAX + 16) + CAP;

`ifdef PROGRESS_WQ
  localparam bit WATCH_WQ = 1'b1;
`else
  localparam bit WATCH_WQ = 1'b0;
`endif
  // Watch entry 0 of one queue on row 1 of bank 0; the other bank and the
  // other entry index are left to the competing requests
  localparam logic [WQ_IDX_W-1:0] WATCH_IDX = '0;
  localparam dram_addr_t WATCH_ADDR = '{rank: '0, row: ROW_W'(1), bg: '0, bank: '0, col: '0};
  localparam bank_idx_t WATCH_BANK = '0;

  logic watch_rmw_r;
  logic arrived_r;
  logic done_r;
  logic waiting;
  logic done_now;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] age_r;
  logic [COUNT_W-1:0] served_r;
  logic counted;
  logic opened;
  logic urgent;
  logic present;

  // Hold the watched request's kind from the first cycle
  always_ff @(posedge i_clk) begin
    watch_rmw_r <= i_watch_rmw;
  end

  assign waiting = arrived_r && !done_r;
  assign urgent = age_r >= COUNT_W'(CAP);
  assign present = waiting || done_r;

  // Find the watched request's column take
  always_comb begin
    if (!WATCH_WQ) done_now = o_rd_col_take && rd_col_cand.idx == WATCH_IDX;
    else if (i_watch_rmw) done_now = o_rmw_col_take && rmw_col_cand.idx == WATCH_IDX;
    else done_now = o_wr_col_take && wr_col_cand.idx == WATCH_IDX;
    done_now = done_now && waiting;
  end

  // Find an ACT of another request to the watched bank
  // The take and the candidate are used rather than the row issue, which
  // may reach the ports a cycle after the take.
  assign opened =
      (o_rd_row_take && rd_row_cand.cmd == ROW_ACT &&
       {rd_row_cand.addr.rank, rd_row_cand.addr.bg, rd_row_cand.addr.bank} == WATCH_BANK &&
       (WATCH_WQ || rd_row_cand.idx != WATCH_IDX)) ||
      (o_wq_row_take && wq_row_cand.cmd == ROW_ACT &&
       {wq_row_cand.addr.rank, wq_row_cand.addr.bg, wq_row_cand.addr.bank} == WATCH_BANK &&
       (!WATCH_WQ || wq_row_cand.idx != WATCH_IDX));

  // Count the cycles in which the request could issue and nothing else does
  assign counted = waiting && !o_col_issue.valid &&
      (WATCH_WQ ? (o_write_mode || rmw_col_cand.valid) : !o_write_mode);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_r <= 1'b0;
      done_r <= 1'b0;
      count_r <= '0;
      age_r <= '0;
      served_r <= '0;
    end else begin
      if (i_watch_arrive) arrived_r <= 1'b1;
      if (done_now) done_r <= 1'b1;
      if (counted && count_r != '1) count_r <= count_r + 1'b1;
      if (waiting && age_r != '1) age_r <= age_r + 1'b1;
      if (waiting && (o_col_issue.valid || opened) && !done_now && served_r != '1) begin
        served_r <= served_r + 1'b1;
      end
    end
  end

  // Keep the look-ahead of the cycle before, from which the queues pick
  bank_state_t [NUM_BANK_IDX-1:0] bank_state_r;
  logic [NUM_BANK_IDX-1:0] can_act_r;
  logic [NUM_BANK_IDX-1:0] can_pre_r;
  logic [NUM_BANK_IDX-1:0] can_rd_r;
  logic [NUM_BANK_IDX-1:0] can_wr_r;
  logic [NUM_BANK_IDX-1:0] has_hit_r;
  logic bcast_valid_r;
  row_issue_t bcast_r;
  logic running_r;
  logic waiting_r;
  col_cand_t rd_col_r, wr_col_r, rmw_col_r;
  row_cand_t rd_row_r, wq_row_r;
  logic rd_col_take_r, wr_col_take_r, rmw_col_take_r, rd_row_take_r, wq_row_take_r;

  always_ff @(posedge i_clk) begin
    bank_state_r <= o_bank_state;
    can_act_r <= o_can_act;
    can_pre_r <= o_can_pre;
    can_rd_r <= o_can_rd;
    can_wr_r <= o_can_wr;
    has_hit_r <= o_bank_has_hit;
    bcast_valid_r <= o_row_bcast_valid;
    bcast_r <= o_row_bcast;
    running_r <= o_running && i_rst_n;
    waiting_r <= waiting && !done_now && i_rst_n;
    rd_col_r <= rd_col_cand;
    wr_col_r <= wr_col_cand;
    rmw_col_r <= rmw_col_cand;
    rd_row_r <= rd_row_cand;
    wq_row_r <= wq_row_cand;
    rd_col_take_r <= o_rd_col_take;
    wr_col_take_r <= o_wr_col_take;
    rmw_col_take_r <= o_rmw_col_take;
    rd_row_take_r <= o_rd_row_take;
    wq_row_take_r <= o_wq_row_take;
  end

  function automatic bank_idx_t bank_of(input dram_addr_t addr);
    return {addr.rank, addr.bg, addr.bank};
  endfunction

  function automatic logic open_on(input dram_addr_t addr);
    return bank_state_r[bank_of(addr)].open && bank_state_r[bank_of(addr)].row == addr.row;
  endfunction

  // A broadcast of the cycle before that names the candidate's bank
  function automatic logic named(input dram_addr_t addr);
    return bcast_valid_r && bcast_r.rank == addr.rank &&
        (bcast_r.cmd inside {ROW_PREAB, ROW_REFAB, ROW_SRE, ROW_PDE, ROW_SRX, ROW_PDX} ||
         (bcast_r.bank == addr.bank &&
          (bcast_r.cmd inside {ROW_PRESB, ROW_REFSB} || bcast_r.bg == addr.bg)));
  endfunction

  function automatic logic col_legal(input col_cand_t cand, input logic [NUM_BANK_IDX-1:0] can);
    return open_on(cand.addr) && can[bank_of(cand.addr)];
  endfunction

  function automatic logic row_legal(input row_cand_t cand);
    bank_idx_t bank;
    bank = bank_of(cand.addr);
    if (cand.cmd == ROW_ACT) return !bank_state_r[bank].open && can_act_r[bank];
    return cand.cmd == ROW_PRE && bank_state_r[bank].open &&
        bank_state_r[bank].row != cand.addr.row && can_pre_r[bank] &&
        (!has_hit_r[bank] || cand.urgent);
  endfunction

  function automatic logic col_new(input col_cand_t cand, input col_cand_t last, input logic taken);
    return cand.valid && (!last.valid || taken || cand != last);
  endfunction

  function automatic logic row_new(input row_cand_t cand, input row_cand_t last, input logic taken);
    return cand.valid && (!last.valid || taken || cand != last);
  endfunction

  // A queue withdraws a candidate whose bank opened or closed since its pick
  function automatic logic col_live(input col_cand_t cand);
    bank_idx_t bank;
    bank = bank_of(cand.addr);
    return o_bank_state[bank].open && o_bank_state[bank].row == cand.addr.row;
  endfunction

  function automatic logic row_live(input row_cand_t cand);
    bank_idx_t bank;
    bank = bank_of(cand.addr);
    if (cand.cmd == ROW_ACT) return !o_bank_state[bank].open;
    return o_bank_state[bank].open && o_bank_state[bank].row != cand.addr.row;
  endfunction

  function automatic logic col_kept(input col_cand_t last, input logic taken);
    return running_r && last.valid && !taken && !named(last.addr) && col_live(last);
  endfunction

  function automatic logic row_kept(input row_cand_t last, input logic taken);
    return running_r && last.valid && !taken && !named(last.addr) && row_live(last);
  endfunction

  function automatic logic is_watch_col(input col_cand_t cand);
    return cand.valid && cand.idx == WATCH_IDX && cand.addr == WATCH_ADDR;
  endfunction

  function automatic logic is_watch_row(input row_cand_t cand, input row_cmd_e cmd);
    return cand.valid && cand.cmd == cmd && cand.idx == WATCH_IDX && cand.addr == WATCH_ADDR;
  endfunction

  // Find the commands of the watched request that the look-ahead allowed
  logic col_due;
  logic act_due;
  logic pre_due;
  col_cand_t watch_col_r;
  row_cand_t watch_row_r;
  logic [NUM_BANK_IDX-1:0] watch_can;
  bank_idx_t bank_r;

  always_comb begin
    bank_r = {WATCH_ADDR.rank, WATCH_ADDR.bg, WATCH_ADDR.bank};
    watch_can = !WATCH_WQ ? can_rd_r : (watch_rmw_r ? can_rd_r : can_wr_r);
    if (!WATCH_WQ) begin
      watch_col_r = rd_col_r;
      watch_row_r = rd_row_r;
    end else begin
      watch_col_r = watch_rmw_r ? rmw_col_r : wr_col_r;
      watch_row_r = wq_row_r;
    end
    col_due = waiting_r && open_on(WATCH_ADDR) && watch_can[bank_r] && !is_watch_col(watch_col_r) &&
        o_bank_state[bank_r].open && o_bank_state[bank_r].row == WATCH_ADDR.row;
    act_due = waiting_r && !bank_state_r[bank_r].open && can_act_r[bank_r] &&
        !is_watch_row(watch_row_r, ROW_ACT) && !o_bank_state[bank_r].open;
    pre_due = waiting_r && bank_state_r[bank_r].open &&
        bank_state_r[bank_r].row != WATCH_ADDR.row && can_pre_r[bank_r] &&
        (!has_hit_r[bank_r] || urgent) && !is_watch_row(watch_row_r, ROW_PRE) &&
        o_bank_state[bank_r].open && o_bank_state[bank_r].row != WATCH_ADDR.row;
  end

  always_comb begin
    if (!init_r) begin
      // The watched request keeps its name and arrives once while running
      assume (i_watch_rmw == watch_rmw_r);
      assume (!i_watch_arrive || (o_running && !arrived_r));

      // Keep candidates until taken or until a broadcast names their bank
      if (col_kept(rd_col_r, rd_col_take_r)) assume (rd_col_cand.valid);
      if (col_kept(wr_col_r, wr_col_take_r)) assume (wr_col_cand.valid);
      if (col_kept(rmw_col_r, rmw_col_take_r)) assume (rmw_col_cand.valid);
      if (row_kept(rd_row_r, rd_row_take_r)) assume (rd_row_cand.valid);
      if (row_kept(wq_row_r, wq_row_take_r)) assume (wq_row_cand.valid);

      // Offer no candidate whose bank changed since its pick
      if (rd_col_cand.valid) assume (col_live(rd_col_cand));
      if (wr_col_cand.valid) assume (col_live(wr_col_cand));
      if (rmw_col_cand.valid) assume (col_live(rmw_col_cand));
      if (rd_row_cand.valid) assume (row_live(rd_row_cand));
      if (wq_row_cand.valid) assume (row_live(wq_row_cand));

      // Form new candidates from the look-ahead of the cycle before
      if (col_new(rd_col_cand, rd_col_r, rd_col_take_r)) assume (col_legal(rd_col_cand, can_rd_r));
      if (col_new(wr_col_cand, wr_col_r, wr_col_take_r)) assume (col_legal(wr_col_cand, can_wr_r));
      if (col_new(rmw_col_cand, rmw_col_r, rmw_col_take_r)) begin
        assume (col_legal(rmw_col_cand, can_rd_r));
      end
      if (row_new(rd_row_cand, rd_row_r, rd_row_take_r)) assume (row_legal(rd_row_cand));
      if (row_new(wq_row_cand, wq_row_r, wq_row_take_r)) assume (row_legal(wq_row_cand));

      // The watched request's entry index names only that request
      if (!WATCH_WQ) begin
        assume (!(rd_col_cand.valid && rd_col_cand.idx == WATCH_IDX) ||
                (present && rd_col_cand.addr == WATCH_ADDR));
        assume (!(rd_row_cand.valid && rd_row_cand.idx == WATCH_IDX) ||
                (present && rd_row_cand.addr == WATCH_ADDR));
      end else begin
        assume (!(wq_row_cand.valid && wq_row_cand.idx == WATCH_IDX) ||
                (present && wq_row_cand.addr == WATCH_ADDR));
        if (i_watch_rmw) begin
          assume (!(rmw_col_cand.valid && rmw_col_cand.idx == WATCH_IDX) ||
                  (present && rmw_col_cand.addr == WATCH_ADDR));
          assume (!(wr_col_cand.valid && wr_col_cand.idx == WATCH_IDX));
        end else begin
          assume (!(wr_col_cand.valid && wr_col_cand.idx == WATCH_IDX) ||
                  (present && wr_col_cand.addr == WATCH_ADDR));
          assume (!(rmw_col_cand.valid && rmw_col_cand.idx == WATCH_IDX));
        end
      end

      // Offer the oldest request whenever the look-ahead allows its command
      if (col_due) begin
        if (!WATCH_WQ) assume (is_watch_col(rd_col_cand));
        else if (i_watch_rmw) assume (is_watch_col(rmw_col_cand));
        else assume (is_watch_col(wr_col_cand));
      end
      if (act_due || pre_due) begin
        if (!WATCH_WQ) assume (is_watch_row(rd_row_cand, act_due ? ROW_ACT : ROW_PRE));
        else assume (is_watch_row(wq_row_cand, act_due ? ROW_ACT : ROW_PRE));
      end

      // Tie the urgent reads to the starvation flag
      assume (!(rd_row_cand.valid && rd_row_cand.urgent) || i_rq_starved);
      assume (!(rd_col_cand.valid && rd_col_cand.urgent) || i_rq_starved);

      // Mark no request urgent and no queue pressing before the oldest one
      if (waiting && !urgent) begin
        assume (!i_rq_starved && !i_wq_aged);
        assume (!rd_col_cand.urgent && !wr_col_cand.urgent && !rmw_col_cand.urgent);
        assume (!rd_row_cand.urgent && !wq_row_cand.urgent);
      end

      // Mark the oldest request urgent and its queue pressing once it has
      // waited the cap
      if (waiting && urgent) begin
        if (!WATCH_WQ) begin
          assume (i_rq_starved);
          assume (!is_watch_col(rd_col_cand) || rd_col_cand.urgent);
          assume (!(rd_row_cand.valid && rd_row_cand.idx == WATCH_IDX) || rd_row_cand.urgent);
        end else begin
          assume (i_wq_aged && !i_rq_starved);
          assume (!(wq_row_cand.valid && wq_row_cand.idx == WATCH_IDX) || wq_row_cand.urgent);
        end
      end

      // Show the request's row hit while its row is open
      if (waiting && o_bank_state[WATCH_BANK].open &&
          o_bank_state[WATCH_BANK].row == WATCH_ADDR.row) begin
        if (!WATCH_WQ) assume (i_rq_hit_any[WATCH_BANK]);
        else assume (i_wq_hit_any[WATCH_BANK]);
      end

      // Serve no more than AHEAD other requests while it waits, counting an
      // ACT of another request to its bank as served
      if ((waiting || i_watch_arrive) && served_r >= COUNT_W'(AHEAD)) begin
        if (!(!WATCH_WQ && is_watch_row(rd_row_cand, ROW_ACT)) && rd_row_cand.cmd == ROW_ACT &&
            bank_of(rd_row_cand.addr) == WATCH_BANK) begin
          assume (!rd_row_cand.valid);
        end
        if (!(WATCH_WQ && is_watch_row(wq_row_cand, ROW_ACT)) && wq_row_cand.cmd == ROW_ACT &&
            bank_of(wq_row_cand.addr) == WATCH_BANK) begin
          assume (!wq_row_cand.valid);
        end
        if (!(!WATCH_WQ && is_watch_col(rd_col_cand))) assume (!rd_col_cand.valid);
        if (!(WATCH_WQ && !i_watch_rmw && is_watch_col(wr_col_cand))) assume (!wr_col_cand.valid);
        if (!(WATCH_WQ && i_watch_rmw && is_watch_col(rmw_col_cand))) assume (!rmw_col_cand.valid);
      end
    end
  end

  // Check the wait against the bound at the harness's queue sizes
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (!waiting || count_r <= COUNT_W'(BOUND));
      cover (waiting && count_r == COUNT_W'(BOUND / 2));
      cover (done_now && count_r >= COUNT_W'(BOUND / 4));
    end
  end
`endif

endmodule
