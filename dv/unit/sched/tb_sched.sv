// Scheduler unit testbench

module tb_sched;
  import qz_pkg::*;

  // Checker tasks take whole commands and read only some fields, and the cycle
  // process updates testbench variables with blocking assignments
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off BLKSEQ */

  localparam int NUM_RANKS = 2;
  localparam int SLOTS = 16;
  localparam int NUM_TESTS = 34;
  localparam longint NEVER = -64'sd1000000000;
  localparam int DRAIN_LIMIT = 400000;
  localparam longint WATCHDOG_CYCLES = 64'd20000000;
  localparam longint PROGRESS_EVERY = 20000;
  localparam int STREAM_WARMUP = 200;
  localparam int STREAM_WINDOW = 2000;
  localparam int PULLIN_WATCH = 5000;
  localparam int PULLIN_QUIET = 264;
  localparam int SR_HOLD_MAX = 600;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design under test
  timing_t timing;
  sched_cfg_t cfg;
  logic enable;
  start_mode_e start_mode;
  logic [NUM_RANKS-1:0] awake_ranks;
  logic phy_init_done;
  logic running;
  col_cand_t rd_col_cand;
  row_cand_t rd_row_cand;
  col_cand_t wr_col_cand;
  col_cand_t rmw_col_cand;
  row_cand_t wq_row_cand;
  logic rd_col_take;
  logic rd_row_take;
  logic wr_col_take;
  logic rmw_col_take;
  logic wq_row_take;
  logic [NUM_BANK_IDX-1:0] rq_hit_any;
  logic [NUM_BANK_IDX-1:0] rq_hit_multi;
  logic [NUM_BANK_IDX-1:0] wq_hit_any;
  logic [NUM_BANK_IDX-1:0] wq_hit_multi;
  logic [NUM_BANK_IDX-1:0] bank_has_hit;
  logic [QUEUE_CNT_W-1:0] rq_dram_reads;
  logic rq_starved;
  logic [QUEUE_CNT_W-1:0] wq_occupancy;
  logic wq_aged;
  logic [NUM_RANKS-1:0] rq_rank_pending;
  logic [NUM_RANKS-1:0] wq_rank_pending;
  logic write_mode;
  bank_state_t [NUM_BANK_IDX-1:0] bank_state;
  logic [NUM_BANK_IDX-1:0] can_act;
  logic [NUM_BANK_IDX-1:0] can_pre;
  logic [NUM_BANK_IDX-1:0] can_rd;
  logic [NUM_BANK_IDX-1:0] can_wr;
  logic row_bcast_valid;
  row_issue_t row_bcast;
  logic rd_credit_ok;
  row_issue_t row_issue;
  row_issue_t row_issue_port;
  row_issue_t row_pick_prev;
  col_issue_t col_issue;
  aux_row_t rh_row;
  logic rh_row_take;
  logic rh_row_take_port;
  logic rh_pick_prev;
  logic [NUM_BANK_IDX-1:0] rh_act_block;
  logic rh_mitig_only;
  logic rh_ready;
  aux_row_t rec_row;
  logic rec_row_take;
  logic rec_row_take_port;
  logic rec_pick_prev;
  aux_col_t rec_col;
  logic rec_col_take;
  line_bcast_t rec_hold;
  aux_row_t scrub_row;
  logic scrub_row_take;
  logic scrub_row_take_port;
  logic scrub_pick_prev;
  aux_col_t scrub_col;
  logic scrub_col_take;
  line_bcast_t blk;
  logic drain;
  logic drain_idle;
  logic [PD_IDLE_W-1:0] pd_idle;
  logic phy_idle;
  power_state_t power_state;
  logic sr_done;
  logic awake;

  qz_sched #(
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_timing         (timing),
      .i_cfg            (cfg),
      .i_enable         (enable),
      .i_start_mode     (start_mode),
      .i_awake_ranks    (awake_ranks),
      .i_phy_init_done  (phy_init_done),
      .o_running        (running),
      .i_rd_col_cand    (rd_col_cand),
      .i_rd_row_cand    (rd_row_cand),
      .i_wr_col_cand    (wr_col_cand),
      .i_rmw_col_cand   (rmw_col_cand),
      .i_wq_row_cand    (wq_row_cand),
      .o_rd_col_take    (rd_col_take),
      .o_rd_row_take    (rd_row_take),
      .o_wr_col_take    (wr_col_take),
      .o_rmw_col_take   (rmw_col_take),
      .o_wq_row_take    (wq_row_take),
      .i_rq_hit_any     (rq_hit_any),
      .i_rq_hit_multi   (rq_hit_multi),
      .i_wq_hit_any     (wq_hit_any),
      .i_wq_hit_multi   (wq_hit_multi),
      .o_bank_has_hit   (bank_has_hit),
      .i_rq_dram_reads  (rq_dram_reads),
      .i_rq_starved     (rq_starved),
      .i_wq_occupancy   (wq_occupancy),
      .i_wq_aged        (wq_aged),
      .i_rq_rank_pending(rq_rank_pending),
      .i_wq_rank_pending(wq_rank_pending),
      .o_write_mode     (write_mode),
      .o_bank_state     (bank_state),
      .o_can_act        (can_act),
      .o_can_pre        (can_pre),
      .o_can_rd         (can_rd),
      .o_can_wr         (can_wr),
      .o_row_bcast_valid(row_bcast_valid),
      .o_row_bcast      (row_bcast),
      .i_rd_credit_ok   (rd_credit_ok),
      .o_row_issue      (row_issue_port),
      .o_col_issue      (col_issue),
      .i_rh_row         (rh_row),
      .o_rh_row_take    (rh_row_take_port),
      .i_rh_act_block   (rh_act_block),
      .i_rh_mitig_only  (rh_mitig_only),
      .i_rh_ready       (rh_ready),
      .i_rec_row        (rec_row),
      .o_rec_row_take   (rec_row_take_port),
      .i_rec_col        (rec_col),
      .o_rec_col_take   (rec_col_take),
      .i_rec_hold       (rec_hold),
      .i_scrub_row      (scrub_row),
      .o_scrub_row_take (scrub_row_take_port),
      .i_scrub_col      (scrub_col),
      .o_scrub_col_take (scrub_col_take),
      .i_blk            (blk),
      .i_drain          (drain),
      .i_drain_idle     (drain_idle),
      .i_adr_hold       (drain || !awake),
      .i_pd_idle        (pd_idle),
      .i_phy_rank_idle  ({NUM_RANKS{phy_idle}}),
      .o_power_state    (power_state),
      .o_sr_done        (sr_done),
      .o_awake          (awake)
  );

  // Check the picks of each cycle
  // The row command reaches row_issue_r, and so the PHY, a cycle after its
  // pick, beside the column command of the same pick, so the timing checks
  // below follow the picks and the port is checked against the pick before.
  // The row takes of the tracker, the recovery engine and the scrubber are
  // given with row_issue_r, so these picks are read inside the DUT as well
  assign row_issue = u_dut.row_pick;
  assign rh_row_take = u_dut.rh_row_pick;
  assign rec_row_take = u_dut.rec_row_pick;
  assign scrub_row_take = u_dut.scrub_row_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_pick_prev   <= '0;
      rh_pick_prev    <= 1'b0;
      rec_pick_prev   <= 1'b0;
      scrub_pick_prev <= 1'b0;
    end else begin
      row_pick_prev   <= row_issue;
      rh_pick_prev    <= rh_row_take;
      rec_pick_prev   <= rec_row_take;
      scrub_pick_prev <= scrub_row_take;
    end
  end

  // Random numbers, the same in every simulator
  int unsigned rng_state;

  function automatic int unsigned rand_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand_next() % $unsigned(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return rand_range(0, 99) < percent;
  endfunction

  // The requester and power stand-ins draw from a stream of their own, so the
  // host traffic of a seed stays the same whatever they do
  int unsigned aux_rng_state;

  function automatic int aux_range(input int low, input int high);
    aux_rng_state = aux_rng_state ^ (aux_rng_state << 13);
    aux_rng_state = aux_rng_state ^ (aux_rng_state >> 17);
    aux_rng_state = aux_rng_state ^ (aux_rng_state << 5);
    return low + int'(aux_rng_state % $unsigned(high - low + 1));
  endfunction

  function automatic bit aux_chance(input int percent);
    return aux_range(0, 99) < percent;
  endfunction

  // Test settings
  typedef struct {
    int unsigned seed;
    string name;
    int timing_style;
    bit samebank;
    bit resume;
    bit one_index;
    bit stream;
    int rd_rate;
    int wr_rate;
    int partial_rate;
    int traffic_cycles;
    int aux_rate;
    int pd_idle;
    int drains;
    bit gaps;
    bit early_writes;
    bit end_drain;
    bit split_ranks;
    bit act_spacing;
    int rh_wait;
    bit one_bank;
    bit urgent_pre_any;
    bit rcd_over_ras;
    longint watchdog;
    int drain_bound;
    int caps;
    bit rank0_only;
    bit row_floor;
    int write_least;
    int act_ranks;
    bit trigger_edge;
  } test_t;

  test_t test;
  int errors;
  int passed;
  int failed;
  longint cycle;
  longint total_cycles;
  bit active;
  bit traffic_on;
  longint first_run_cycle;
  int hot_index;
  int stream_next;
  int stream_cas;

  // Stop the run once a test has shown enough errors, so a broken design
  // fails in seconds rather than running every test to its limits
  localparam int ERROR_LIMIT = 10;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors == ERROR_LIMIT) begin
      $display("test %s FAILED with %0d errors, stopping", test.name, errors);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(0);
    end
  endtask

  // Queue stand-ins
  typedef struct {
    bit valid;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    longint born;
    bit partial;
    bit rmw_sent;
    longint rmw_ready_at;
    bit urgent;
  } entry_t;

  entry_t rq[SLOTS];
  entry_t wq[SLOTS];
  int rows_pool[NUM_BANK_IDX][3];
  int generated;
  int completed;

  function automatic int bank_index(input int rank, input int bg, input int bank);
    return rank * BANKS_PER_RANK + bg * BANKS_PER_BG + bank;
  endfunction

  function automatic bit row_hit(input entry_t e);
    int b;
    b = bank_index(e.rank, e.bg, e.bank);
    return bank_state[b].open && (int'(bank_state[b].row) == e.row);
  endfunction

  function automatic dram_addr_t addr_of(input entry_t e);
    dram_addr_t a;
    a.rank = RANK_W'(e.rank);
    a.bg   = BG_W'(e.bg);
    a.bank = BANK_W'(e.bank);
    a.row  = ROW_W'(e.row);
    a.col  = COL_W'(e.col);
    return a;
  endfunction

  function automatic void new_entry(output entry_t e, input bit is_write);
    e.valid = 1'b1;
    e.rank = rand_range(0, NUM_RANKS - 1);
    e.bg = rand_range(0, NUM_BG - 1);
    e.bank = test.one_index ? hot_index : rand_range(0, BANKS_PER_BG - 1);
    e.row = rows_pool[bank_index(e.rank, e.bg, e.bank)][rand_range(0, 2)];

    // Stream reads over the bank groups of rank 0, one row per bank
    if (test.stream) begin
      e.rank = 0;
      e.bg   = stream_next % NUM_BG;
      e.bank = 0;
      e.row  = rows_pool[bank_index(e.rank, e.bg, e.bank)][0];
      stream_next++;
    end
    e.col  = rand_range(0, (1 << COL_W) - 1);
    e.born = cycle;

    // Every request of the test goes to one bank
    if (test.one_bank) begin
      e.rank = 0;
      e.bg   = 0;
      e.bank = hot_index;
      e.row  = rows_pool[bank_index(e.rank, e.bg, e.bank)][rand_range(0, 2)];
    end

    // Host traffic of rank 0 alone
    if (test.rank0_only) begin
      e.rank = 0;
      e.row  = rows_pool[bank_index(e.rank, e.bg, e.bank)][rand_range(0, 2)];
    end

    // Reads to rank 0 keep read mode while the writes of rank 1 wait unseen
    if (test.split_ranks) begin
      e.rank = is_write ? NUM_RANKS - 1 : 0;
      e.row  = rows_pool[bank_index(e.rank, e.bg, e.bank)][0];
    end
    e.partial = is_write && chance(test.partial_rate);
    e.rmw_sent = 1'b0;
    e.rmw_ready_at = 0;
    e.urgent = e.partial && chance(30);
  endfunction

  // Independent timing checker, all times in DRAM clocks
  typedef struct {
    bit open;
    int row;
    longint t_act;
    longint t_rd;
    longint t_wr;
    longint t_pre;
    longint ap_until;
  } chk_bank_t;

  typedef struct {
    bit in_sr;
    longint t_sre;
    longint t_srx;
    longint t_refab;
    longint t_refsb[BANKS_PER_BG];
    longint t_refsb_any;
    longint act_hist[4];
    int act_count;
    longint t_act_bg[NUM_BG];
    longint t_rd_bg[NUM_BG];
    longint t_wr_bg[NUM_BG];
    longint t_rd_any;
    longint t_wr_any;
    int refsb_count;
    int debt;
    int interval_count;
    int owed_cycles;
    bit in_pd;
    longint t_pde;
    longint t_pdx;
    longint sre_cycle;
    bit refresh_on;
    longint refi_left;
    longint restart_at;
    int spec_idle_run;
    int pd_ready_run;
    int pd_wake_run;
  } chk_rank_t;

  chk_bank_t cb[NUM_BANK_IDX];
  chk_rank_t cr[NUM_RANKS];

  // RDs exactly T_WTR_L after a WR of their bank group, and precharges
  // exactly T_WR after a WR to their bank
  int wtr_rd_exact;
  int wr_pre_exact;

  // Rank states of the cycle before, which power control reports
  bit prev_started;
  bit prev_in_sr[NUM_RANKS];
  bit prev_in_pd[NUM_RANKS];

  // Minimum distance in DRAM clocks that a register value guarantees
  function automatic longint min_clocks(input int value, input bit earlier_col,
                                        input bit later_col);
    longint n;
    n = 4 * longint'(value);
    if (!earlier_col && later_col) n = n + 2;
    if (earlier_col && !later_col) n = n - 2;
    return n;
  endfunction

  task automatic need(input string rule, input longint later, input longint earlier,
                      input int value, input bit earlier_col, input bit later_col);
    if (later - earlier < min_clocks(value, earlier_col, later_col)) begin
      fail($sformatf(
           "%s violated: %0d DRAM clocks apart, register %0d", rule, later - earlier, value));
    end
  endtask

  task automatic chk_reset(input bit resume);
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      cb[b].open = 1'b0;
      cb[b].row = 0;
      cb[b].t_act = NEVER;
      cb[b].t_rd = NEVER;
      cb[b].t_wr = NEVER;
      cb[b].t_pre = NEVER;
      cb[b].ap_until = NEVER;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      cr[r].in_sr   = resume && !awake_ranks[r];
      cr[r].t_sre   = NEVER;
      cr[r].t_srx   = NEVER;
      cr[r].t_refab = NEVER;
      for (int i = 0; i < BANKS_PER_BG; i++) cr[r].t_refsb[i] = NEVER;
      cr[r].t_refsb_any = NEVER;
      for (int k = 0; k < 4; k++) cr[r].act_hist[k] = NEVER;
      cr[r].act_count = 0;
      for (int g = 0; g < NUM_BG; g++) begin
        cr[r].t_act_bg[g] = NEVER;
        cr[r].t_rd_bg[g]  = NEVER;
        cr[r].t_wr_bg[g]  = NEVER;
      end
      cr[r].t_rd_any = NEVER;
      cr[r].t_wr_any = NEVER;
      cr[r].refsb_count = 0;
      cr[r].debt = 0;
      cr[r].interval_count = 0;
      cr[r].owed_cycles = 0;
      cr[r].in_pd = 1'b0;
      cr[r].t_pde = NEVER;
      cr[r].t_pdx = NEVER;
      cr[r].sre_cycle = NEVER;
      cr[r].refresh_on = 1'b0;
      cr[r].refi_left = 0;
      cr[r].restart_at = -1;
      cr[r].spec_idle_run = 0;
      cr[r].pd_ready_run = 0;
      cr[r].pd_wake_run = 0;
      prev_in_sr[r] = cr[r].in_sr;
      prev_in_pd[r] = 1'b0;
    end
    prev_started = 1'b0;
  endtask

  // Every command needs a rank out of self-refresh and power-down and past its exit time
  task automatic rank_awake(input int r, input longint d, input bit is_col);
    if (cr[r].in_sr) fail($sformatf("command to rank %0d in self-refresh", r));
    if (cr[r].in_pd) fail($sformatf("command to rank %0d in power-down", r));
    need("tXS", d, cr[r].t_srx, int'(timing.xs), 1'b0, is_col);
    need("tXP", d, cr[r].t_pdx, int'(timing.xp), 1'b0, is_col);
  endtask

  // The tracker counts one ACT per rank every two cycles
  function automatic int rrd_floor(input int value);
    return (value < 2) ? 2 : value;
  endfunction

  // A refresh below its postponement limit is not forced
  function automatic bit refresh_forced(input int r);
    return cr[r].debt > 0 && cr[r].debt >= int'(cfg.ref_postpone);
  endfunction

  // Banks that the tracker or the recovery engine hold in this cycle
  function automatic bit held_bank(input int b);
    return rh_act_block[b] || (rec_hold.valid &&
                               (int'({rec_hold.addr.rank, rec_hold.addr.bg, rec_hold.addr.bank}) == b));
  endfunction

  // Held banks that keep auto-precharge off: while the tracker counts the ACT
  // of another requester to a bank, it has no row of its own there
  function automatic bit ap_held_bank(input int b);
    return (rh_hold_ap[b] && !rh_host_count[b]) || (rec_hold.valid &&
                             (int'({rec_hold.addr.rank, rec_hold.addr.bg, rec_hold.addr.bank}) == b));
  endfunction

  function automatic int host_entries_of_rank(input int r);
    int n;
    n = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (rq[s].valid && rq[s].rank == r) n++;
      if (wq[s].valid && wq[s].rank == r) n++;
    end
    return n;
  endfunction

  task automatic close_by_pre(input int b, input longint d, input string kind);
    if (cb[b].open) begin
      need({kind, " tRAS"}, d, cb[b].t_act, int'(timing.ras), 1'b0, 1'b0);
      need({kind, " tRTP"}, d, cb[b].t_rd, int'(timing.rtp), 1'b1, 1'b0);
      need({kind, " tWR"}, d, cb[b].t_wr, int'(timing.wr), 1'b1, 1'b0);
      if (d - cb[b].t_wr == min_clocks(int'(timing.wr), 1'b1, 1'b0)) wr_pre_exact++;
      cb[b].open  = 1'b0;
      cb[b].t_pre = d;
    end else if (cb[b].ap_until >= d) begin
      fail($sformatf("%s to bank %0d before its auto-precharge", kind, b));
    end
  endtask

  task automatic refresh_ready(input int b, input longint d, input string kind);
    if (cb[b].open) fail($sformatf("%s with bank %0d open", kind, b));
    need({kind, " tRP"}, d, cb[b].t_pre, int'(timing.rp), 1'b0, 1'b0);
  endtask

  // Set by the first command or queued write, after which an ADR must drain
  bit cmd_seen;

  task automatic check_row(input row_issue_t ri, input longint c);
    longint d;
    int r;
    int b;
    d = 4 * c;
    cmd_seen = 1'b1;
    r = int'(ri.rank);
    b = bank_index(r, int'(ri.bg), int'(ri.bank));
    if (r >= NUM_RANKS) begin
      fail("row command to an absent rank");
      return;
    end
    if (first_run_cycle < 0 && ri.cmd != ROW_SRX) begin
      fail($sformatf("row command %s before running", ri.cmd.name()));
    end
    case (ri.cmd)
      ROW_ACT: begin
        rank_awake(r, d, 1'b0);
        if (cb[b].open) fail($sformatf("ACT to open bank %0d", b));
        need("tRP", d, cb[b].t_pre, int'(timing.rp), 1'b0, 1'b0);
        need("tRC", d, cb[b].t_act, int'(timing.rc), 1'b0, 1'b0);
        for (int g = 0; g < NUM_BG; g++) begin
          need((g == int'(ri.bg)) ? "tRRD_L" : "tRRD_S", d, cr[r].t_act_bg[g], rrd_floor(
               (g == int'(ri.bg)) ? int'(timing.rrd_l) : int'(timing.rrd_s)), 1'b0, 1'b0);
        end
        need("tFAW", d, cr[r].act_hist[3], int'(timing.faw), 1'b0, 1'b0);
        need("tRFC", d, cr[r].t_refab, int'(timing.rfc), 1'b0, 1'b0);
        for (int i = 0; i < BANKS_PER_BG; i++) begin
          if (i == int'(ri.bank))
            need("tRFCsb", d, cr[r].t_refsb[i], int'(timing.rfcsb), 1'b0, 1'b0);
          else need("tREFSBRD", d, cr[r].t_refsb[i], int'(timing.refsbrd), 1'b0, 1'b0);
        end
        cb[b].open  = 1'b1;
        cb[b].row   = int'(ri.row);
        cb[b].t_act = d;
        for (int k = 3; k > 0; k--) cr[r].act_hist[k] = cr[r].act_hist[k-1];
        cr[r].act_hist[0] = d;
        cr[r].t_act_bg[ri.bg] = d;
      end
      ROW_PRE: begin
        rank_awake(r, d, 1'b0);
        if (!cb[b].open) fail($sformatf("PRE to closed bank %0d", b));
        close_by_pre(b, d, "PRE");
      end
      ROW_PRESB: begin
        rank_awake(r, d, 1'b0);
        for (int g = 0; g < NUM_BG; g++) close_by_pre(bank_index(r, g, int'(ri.bank)), d, "PREsb");
      end
      ROW_PREAB: begin
        rank_awake(r, d, 1'b0);
        for (int k = 0; k < BANKS_PER_RANK; k++) close_by_pre(r * BANKS_PER_RANK + k, d, "PREab");
      end
      ROW_REFAB: begin
        rank_awake(r, d, 1'b0);
        for (int k = 0; k < BANKS_PER_RANK; k++) refresh_ready(r * BANKS_PER_RANK + k, d, "REFab");
        need("tRFC", d, cr[r].t_refab, int'(timing.rfc), 1'b0, 1'b0);
        if (cfg.ref_samebank) fail("REFab in same-bank mode");
        check_pullin(r);
        cr[r].t_refab = d;
        cr[r].debt--;
      end
      ROW_REFSB: begin
        rank_awake(r, d, 1'b0);
        for (int g = 0; g < NUM_BG; g++) refresh_ready(bank_index(r, g, int'(ri.bank)), d, "REFsb");
        need("tRFC", d, cr[r].t_refab, int'(timing.rfc), 1'b0, 1'b0);
        need("tREFSBRD", d, cr[r].t_refsb_any, int'(timing.refsbrd), 1'b0, 1'b0);
        if (!cfg.ref_samebank) fail("REFsb in all-bank mode");
        if (int'(ri.bank) != cr[r].refsb_count % BANKS_PER_BG) begin
          fail($sformatf("REFsb to bank index %0d out of turn", ri.bank));
        end
        if (cr[r].refsb_count % BANKS_PER_BG == 0) begin
          check_pullin(r);
          if (cr[r].debt <= -int'(cfg.ref_pullin)) begin
            fail($sformatf(
                 "REFsb round of rank %0d pulled in past the limit, debt %0d", r, cr[r].debt));
          end
        end
        cr[r].refsb_count++;
        if (cr[r].refsb_count % BANKS_PER_BG == 0) cr[r].debt--;
        cr[r].t_refsb[ri.bank] = d;
        cr[r].t_refsb_any = d;
      end
      ROW_SRE: begin
        rank_awake(r, d, 1'b0);
        for (int k = 0; k < BANKS_PER_RANK; k++) refresh_ready(r * BANKS_PER_RANK + k, d, "SRE");
        need("SRE tRFC", d, cr[r].t_refab, int'(timing.rfc), 1'b0, 1'b0);
        for (int i = 0; i < BANKS_PER_BG; i++) begin
          need("SRE tRFCsb", d, cr[r].t_refsb[i], int'(timing.rfcsb), 1'b0, 1'b0);
        end
        if (!drain || !drain_idle) fail($sformatf("SRE to rank %0d outside a drained ADR", r));
        cr[r].in_sr = 1'b1;
        cr[r].t_sre = d;
        cr[r].sre_cycle = c;
        cr[r].refresh_on = 1'b0;
        cr[r].debt = 0;
        cr[r].refsb_count = 0;
      end
      ROW_SRX: begin
        if (!cr[r].in_sr) fail($sformatf("SRX to rank %0d outside self-refresh", r));
        if (drain) fail($sformatf("SRX to rank %0d during an ADR drain", r));
        need("tCKSRE", d, cr[r].t_sre, int'(timing.cksre), 1'b0, 1'b0);
        cr[r].in_sr = 1'b0;
        cr[r].t_srx = d;
        if (first_run_cycle >= 0) cr[r].restart_at = c + 1;
      end
      ROW_PDE: begin
        rank_awake(r, d, 1'b0);
        for (int k = 0; k < BANKS_PER_RANK; k++) refresh_ready(r * BANKS_PER_RANK + k, d, "PDE");
        need("PDE tRFC", d, cr[r].t_refab, int'(timing.rfc), 1'b0, 1'b0);
        for (int i = 0; i < BANKS_PER_BG; i++) begin
          need("PDE tRFCsb", d, cr[r].t_refsb[i], int'(timing.rfcsb), 1'b0, 1'b0);
        end
        if (pd_idle == '0) fail("PDE with power-down off");
        if (drain) fail("PDE during an ADR drain");
        if (!phy_idle) fail("PDE with reads or write data at the PHY");
        if (!spec_idle_now(r) || cr[r].spec_idle_run < int'(pd_idle)) begin
          fail($sformatf(
               "PDE to rank %0d after %0d idle cycles, PD_IDLE %0d", r, cr[r].spec_idle_run, pd_idle
               ));
        end
        cr[r].in_pd = 1'b1;
        cr[r].t_pde = d;
      end
      ROW_PDX: begin
        if (!cr[r].in_pd) fail($sformatf("PDX to rank %0d outside power-down", r));

        // Only the rank that work needs is woken
        if (!wake_wanted(r)) fail($sformatf("PDX to rank %0d with nothing for it", r));
        need("tCPDED", d, cr[r].t_pde, int'(timing.cpded), 1'b0, 1'b0);
        need("tPD", d, cr[r].t_pde, int'(timing.pd), 1'b0, 1'b0);
        cr[r].in_pd = 1'b0;
        cr[r].t_pdx = d;
      end
      default: begin
        fail($sformatf("unexpected row command %0d", ri.cmd));
      end
    endcase
  endtask

  task automatic check_col(input col_issue_t ci, input row_issue_t ri, input longint c,
                           input int entry_row, input bit other_hit);
    longint d;
    int r;
    int g;
    int b;
    d = 4 * c + 2;
    r = int'(ci.rank);
    g = int'(ci.bg);
    b = bank_index(r, g, int'(ci.bank));
    if (r >= NUM_RANKS) begin
      fail("column command to an absent rank");
      return;
    end
    rank_awake(r, d, 1'b1);

    // Same-cycle exclusions
    if ((ri.cmd == ROW_ACT || ri.cmd == ROW_PRE) && (bank_index(
            int'(ri.rank), int'(ri.bg), int'(ri.bank)
        ) == b)) begin
      fail("row and column command to one bank in one cycle");
    end
    if ((ri.cmd == ROW_PRESB || ri.cmd == ROW_REFSB) && (int'(ri.rank) == r) &&
        (ri.bank == ci.bank)) begin
      fail("column command to a bank index that takes PREsb or REFsb");
    end
    if ((ri.cmd == ROW_PREAB || ri.cmd == ROW_REFAB || ri.cmd == ROW_SRE || ri.cmd == ROW_PDE ||
         ri.cmd == ROW_PDX || ri.cmd == ROW_SRX) && (int'(ri.rank) == r)) begin
      fail("column command to a rank that takes a rank-wide command");
    end

    if (!cb[b].open) begin
      fail($sformatf("%s to closed bank %0d", ci.cmd.name(), b));
    end else if (cb[b].row != entry_row) begin
      fail($sformatf(
           "%s to bank %0d reaches row %0d, wanted %0d", ci.cmd.name(), b, cb[b].row, entry_row));
    end
    need("tRCD", d, cb[b].t_act, int'(timing.rcd), 1'b0, 1'b1);

    if (ci.cmd == COL_RD) begin
      for (int h = 0; h < NUM_BG; h++) begin
        need((h == g) ? "tCCD_L" : "tCCD_S", d, cr[r].t_rd_bg[h],
             ((h == g) ? int'(timing.ccd_l) : int'(timing.ccd_s)), 1'b1, 1'b1);
        need((h == g) ? "tWTR_L" : "tWTR_S", d, cr[r].t_wr_bg[h],
             ((h == g) ? int'(timing.wtr_l) : int'(timing.wtr_s)), 1'b1, 1'b1);
        if (h == g && d - cr[r].t_wr_bg[h] == min_clocks(int'(timing.wtr_l), 1'b1, 1'b1)) begin
          wtr_rd_exact++;
        end
      end
      for (int q = 0; q < NUM_RANKS; q++) begin
        if (q != r) begin
          need("tRTRS RD-RD", d, cr[q].t_rd_any, int'(timing.rtrs), 1'b1, 1'b1);
          need("tRTRS WR-RD", d, cr[q].t_wr_any, int'(timing.rtrs), 1'b1, 1'b1);
        end
      end
      cr[r].t_rd_bg[g] = d;
      cr[r].t_rd_any = d;
      cb[b].t_rd = d;
    end else begin
      for (int h = 0; h < NUM_BG; h++) begin
        need((h == g) ? "tCCD_L_WR" : "tCCD_S", d, cr[r].t_wr_bg[h],
             ((h == g) ? int'(timing.ccd_l_wr) : int'(timing.ccd_s)), 1'b1, 1'b1);
      end
      for (int q = 0; q < NUM_RANKS; q++) begin
        need("tRTW", d, cr[q].t_rd_any, int'(timing.rtw), 1'b1, 1'b1);
        if (q != r) need("tRTRS WR-WR", d, cr[q].t_wr_any, int'(timing.rtrs), 1'b1, 1'b1);
      end
      cr[r].t_wr_bg[g] = d;
      cr[r].t_wr_any = d;
      cb[b].t_wr = d;
    end

    // Auto-precharge acts as a PRE at the earliest cycle tRTP or tWR and tRAS allow
    if (cb[b].open) begin
      longint pre_cycle;
      longint p;
      bit ap_legal;
      if (ci.cmd == COL_RD) begin
        pre_cycle = c + longint'(timing.rtp);
        if (cb[b].t_act / 4 + longint'(timing.ras) > pre_cycle) begin
          pre_cycle = cb[b].t_act / 4 + longint'(timing.ras);
        end
      end else begin
        pre_cycle = c + longint'(int'(timing.wr));
      end
      p = 4 * pre_cycle;
      ap_legal = (p - cb[b].t_act >= min_clocks(int'(timing.ras), 1'b0, 1'b0)) &&
          (p - cb[b].t_rd >= min_clocks(int'(timing.rtp), 1'b1, 1'b0)) &&
          (p - cb[b].t_wr >= min_clocks(int'(timing.wr), 1'b1, 1'b0));

      // Close the row exactly when no other queued request hits it
      // A held bank stays as its owner left it
      if (ci.ap && other_hit) fail($sformatf("auto-precharge on bank %0d with other hits", b));
      if (ci.ap && ap_held_bank(b)) fail($sformatf("auto-precharge on held bank %0d", b));
      if (ci.ap && scrub_owned(b)) fail($sformatf("auto-precharge on bank %0d that a scrub read owns", b));
      if (!ci.ap && !other_hit && ap_legal && !ap_held_bank(b) && !scrub_owned(b)) begin
        fail($sformatf("auto-precharge missed on bank %0d", b));
      end
      if (ci.ap) begin
        need("auto-precharge tRAS", p, cb[b].t_act, int'(timing.ras), 1'b0, 1'b0);
        need("auto-precharge tRTP", p, cb[b].t_rd, int'(timing.rtp), 1'b1, 1'b0);
        need("auto-precharge tWR", p, cb[b].t_wr, int'(timing.wr), 1'b1, 1'b0);
        cb[b].open = 1'b0;
        cb[b].t_pre = p;
        cb[b].ap_until = p;
      end
    end
  endtask

  // Refresh debt, counted from the first running cycle
  // A rank at its postponement limit must see a REF within one refresh step,
  // whatever the traffic.
  int step_bound;

  task automatic check_debt(input row_issue_t ri);
    for (int r = 0; r < NUM_RANKS; r++) begin
      bit refreshed;
      refreshed = (ri.cmd == ROW_REFAB || ri.cmd == ROW_REFSB) && (int'(ri.rank) == r);
      if (refreshed || cr[r].debt < ((cfg.ref_postpone == 0) ? 1 : int'(cfg.ref_postpone))) begin
        cr[r].owed_cycles = 0;
      end else begin
        cr[r].owed_cycles++;
        if (cr[r].owed_cycles == step_bound) begin
          fail($sformatf("rank %0d at its refresh limit for %0d cycles without a REF", r, step_bound
               ));
        end
      end
      if (cr[r].debt > int'(cfg.ref_postpone) + 1) begin
        fail($sformatf(
             "rank %0d refresh debt %0d past the limit %0d", r, cr[r].debt, cfg.ref_postpone));
      end
      if (cr[r].debt < -int'(cfg.ref_pullin)) begin
        fail($sformatf("rank %0d refresh pulled in to debt %0d", r, cr[r].debt));
      end
    end
  endtask

  // Candidate registers of the queue stand-ins
  col_cand_t rd_col_nxt;
  row_cand_t rd_row_nxt;
  col_cand_t wr_col_nxt;
  col_cand_t rmw_col_nxt;
  row_cand_t wq_row_nxt;
  logic [NUM_BANK_IDX-1:0] rq_hit_any_nxt;
  logic [NUM_BANK_IDX-1:0] rq_hit_multi_nxt;
  logic [NUM_BANK_IDX-1:0] wq_hit_any_nxt;
  logic [NUM_BANK_IDX-1:0] wq_hit_multi_nxt;
  logic [QUEUE_CNT_W-1:0] rq_dram_reads_nxt;
  logic rq_starved_nxt;
  logic [QUEUE_CNT_W-1:0] wq_occupancy_nxt;
  logic wq_aged_nxt;
  logic [NUM_RANKS-1:0] rq_rank_pending_nxt;
  logic [NUM_RANKS-1:0] wq_rank_pending_nxt;
  logic rd_credit_nxt;

  function automatic bit wq_needs_dram(input entry_t e);
    return e.valid && !(e.partial && e.rmw_sent);
  endfunction

  // Other queued hits on the row of this cycle's column command
  // The reads that an ADR drain holds do not count
  function automatic bit col_other_hit();
    int b;
    bit rq_any;
    b = int'({col_issue.rank, col_issue.bg, col_issue.bank});
    rq_any = rq_hit_any[b] && !drain;
    if (rd_col_take) return rq_hit_multi[b] || wq_hit_any[b];
    if (rec_col_take || scrub_col_take) return rq_any || wq_hit_any[b];
    return wq_hit_multi[b] || rq_any;
  endfunction

  // A row that a scrub read has opened stays open for it
  function automatic bit scrub_owned(input int b);
    return u_dut.owned[b] && (u_dut.u_arb.own_src_r[b] == 2'd2) && !scrub_col_take && !drain;
  endfunction

  // Check that a take issues exactly its candidate
  task automatic check_takes(output int col_row);
    int takes;
    col_row = -1;
    takes = int'(rd_col_take) + int'(wr_col_take) + int'(rmw_col_take) + int'(rec_col_take) +
        int'(scrub_col_take);
    if (takes > 1) fail("two column takes");
    if (col_issue.valid != (takes == 1)) fail("column command without exactly one take");
    if (rd_col_take) begin
      if (!rd_col_cand.valid || col_issue.cmd != COL_RD || col_issue.src != SRC_HOST ||
          col_issue.idx != rd_col_cand.idx || col_issue.col != rd_col_cand.addr.col ||
          {col_issue.rank, col_issue.bg, col_issue.bank} !=
          {rd_col_cand.addr.rank, rd_col_cand.addr.bg, rd_col_cand.addr.bank}) begin
        fail("RD does not match its candidate");
      end
      if (write_mode) fail("host RD in write mode");
      if (!rd_credit_ok) fail("RD without read credit");
      col_row = rq[int'(rd_col_cand.idx)].row;
    end
    if (rmw_col_take) begin
      if (!rmw_col_cand.valid || col_issue.cmd != COL_RD || col_issue.src != SRC_RMW ||
          col_issue.idx != rmw_col_cand.idx ||
          {col_issue.rank, col_issue.bg, col_issue.bank} !=
          {rmw_col_cand.addr.rank, rmw_col_cand.addr.bg, rmw_col_cand.addr.bank}) begin
        fail("RMW RD does not match its candidate");
      end
      if (!rd_credit_ok) fail("RMW RD without read credit");
      col_row = wq[int'(rmw_col_cand.idx)].row;
    end
    if (wr_col_take) begin
      if (!wr_col_cand.valid || col_issue.cmd != COL_WR || col_issue.idx != wr_col_cand.idx ||
          {col_issue.rank, col_issue.bg, col_issue.bank} !=
          {wr_col_cand.addr.rank, wr_col_cand.addr.bg, wr_col_cand.addr.bank}) begin
        fail("WR does not match its candidate");
      end
      if (!write_mode) fail("WR in read mode");
      col_row = wq[int'(wr_col_cand.idx)].row;
    end
    if (rec_col_take) begin
      if (!rec_col.valid || col_issue.cmd != rec_col.cmd || col_issue.src != SRC_RECOVERY ||
          col_issue.raw != rec_col.raw || col_issue.col != rec_col.addr.col ||
          {col_issue.rank, col_issue.bg, col_issue.bank} !=
          {rec_col.addr.rank, rec_col.addr.bg, rec_col.addr.bank}) begin
        fail("recovery column command does not match its request");
      end
      if (rec_col.cmd == COL_RD && !rd_credit_ok) fail("recovery RD without read credit");
      col_row = int'(rec_col.addr.row);
    end
    if (scrub_col_take) begin
      if (!scrub_col.valid || col_issue.cmd != COL_RD || col_issue.src != SRC_SCRUB ||
          col_issue.raw || col_issue.col != scrub_col.addr.col ||
          {col_issue.rank, col_issue.bg, col_issue.bank} !=
          {scrub_col.addr.rank, scrub_col.addr.bg, scrub_col.addr.bank}) begin
        fail("scrub RD does not match its request");
      end
      if (!rd_credit_ok) fail("scrub RD without read credit");
      if (drain) fail("scrub RD during an ADR drain");
      col_row = int'(scrub_col.addr.row);
    end
    if ((rd_col_take || wr_col_take || rmw_col_take) && col_issue.raw) begin
      fail("host column command marked raw");
    end
    if (drain && (rd_col_take || rd_row_take)) fail("host read command during an ADR drain");
    if (drain && scrub_row_take) fail("scrub row command during an ADR drain");
    if (blk.valid && col_issue.valid && (rd_col_take || wr_col_take || rmw_col_take)) begin
      if ((rd_col_take && rd_col_cand.addr == blk.addr) ||
          (wr_col_take && wr_col_cand.addr == blk.addr) ||
          (rmw_col_take && rmw_col_cand.addr == blk.addr)) begin
        fail("host column command on the blocked line");
      end
    end
    if (int'(rd_row_take) + int'(wq_row_take) + int'(rh_row_take) + int'(rec_row_take) +
        int'(scrub_row_take) > 1) begin
      fail("two row takes");
    end
    check_aux_row("tracker", rh_row_take_port, rh_row);
    check_aux_row("recovery", rec_row_take_port, rec_row);
    check_aux_row("scrub", scrub_row_take_port, scrub_row);
    if (rh_row_take_port != rh_pick_prev || rec_row_take_port != rec_pick_prev ||
        scrub_row_take_port != scrub_pick_prev) begin
      fail("requester row take differs from the row pick of the cycle before");
    end
    if (rd_row_take && (row_issue.cmd != rd_row_cand.cmd || row_issue.row != rd_row_cand.addr.row ||
                        {row_issue.rank, row_issue.bg, row_issue.bank} !=
                        {rd_row_cand.addr.rank, rd_row_cand.addr.bg, rd_row_cand.addr.bank})) begin
      fail("read-queue row command does not match its candidate");
    end
    if (wq_row_take && (row_issue.cmd != wq_row_cand.cmd || row_issue.row != wq_row_cand.addr.row ||
                        {row_issue.rank, row_issue.bg, row_issue.bank} !=
                        {wq_row_cand.addr.rank, wq_row_cand.addr.bg, wq_row_cand.addr.bank})) begin
      fail("write-queue row command does not match its candidate");
    end
    if ((row_issue.cmd == ROW_ACT || row_issue.cmd == ROW_PRE) && !rd_row_take && !wq_row_take &&
        !rh_row_take && !rec_row_take && !scrub_row_take) begin
      fail("ACT or PRE without a take");
    end
    if (row_bcast_valid != (row_issue_port.cmd != ROW_NOP) ||
        (row_bcast_valid && row_bcast != row_issue_port)) begin
      fail("row broadcast differs from the row issue port");
    end
    if (row_issue_port != row_pick_prev) begin
      fail("row issue port differs from the row command picked in the cycle before");
    end
  endtask

  // A requester's take comes with its command in row_issue_r, while it still
  // presents the request that was picked
  task automatic check_aux_row(input string who, input logic take, input aux_row_t req);
    if (take && (!req.valid || row_issue_port.cmd != req.cmd ||
                 row_issue_port.row != req.addr.row ||
                 {row_issue_port.rank, row_issue_port.bg, row_issue_port.bank} !=
                 {req.addr.rank, req.addr.bg, req.addr.bank})) begin
      fail({who, " row command does not match its request"});
    end
  endtask

  // Retire taken candidates
  task automatic apply_takes();
    if (rd_col_take) begin
      rq[int'(rd_col_cand.idx)].valid = 1'b0;
      completed++;
    end
    if (wr_col_take) begin
      wq[int'(wr_col_cand.idx)].valid = 1'b0;
      completed++;
    end
    if (rmw_col_take) begin
      wq[int'(rmw_col_cand.idx)].rmw_sent = 1'b1;
      wq[int'(rmw_col_cand.idx)].rmw_ready_at = cycle + longint'(rand_range(4, 30));
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (wq[s].valid && wq[s].partial && wq[s].rmw_sent && cycle >= wq[s].rmw_ready_at) begin
        wq[s].partial = 1'b0;
      end
    end
  endtask

  // Offer new requests
  task automatic insert_requests();
    if (!traffic_on) return;
    if (chance(test.rd_rate)) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!rq[s].valid && !(rd_col_cand.valid && rd_col_cand.idx == WQ_IDX_W'(s)) &&
            !(rd_row_cand.valid && rd_row_cand.idx == WQ_IDX_W'(s))) begin
          new_entry(rq[s], 1'b0);
          generated++;
          break;
        end
      end
    end
    if (chance(test.wr_rate)) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!wq[s].valid && !(wr_col_cand.valid && wr_col_cand.idx == WQ_IDX_W'(s)) &&
            !(rmw_col_cand.valid && rmw_col_cand.idx == WQ_IDX_W'(s)) &&
            !(wq_row_cand.valid && wq_row_cand.idx == WQ_IDX_W'(s))) begin
          new_entry(wq[s], 1'b1);
          generated++;
          break;
        end
      end
    end
  endtask

  // Pick the oldest eligible entry of each kind, skipping the registered pick
  task automatic pick_candidates();
    longint best_rd_col;
    longint best_rd_row;
    longint best_wr_col;
    longint best_rmw_col;
    longint best_wq_row;
    int hits_rq[NUM_BANK_IDX];
    int hits_wq[NUM_BANK_IDX];
    longint oldest_hit[NUM_BANK_IDX];
    int rq_count;
    int wq_count;
    bit starved;
    bit aged;

    rd_col_nxt   = '0;
    rd_row_nxt   = '0;
    wr_col_nxt   = '0;
    rmw_col_nxt  = '0;
    wq_row_nxt   = '0;
    best_rd_col  = 64'h7fffffffffffffff;
    best_rd_row  = best_rd_col;
    best_wr_col  = best_rd_col;
    best_rmw_col = best_rd_col;
    best_wq_row  = best_rd_col;
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      hits_rq[b] = 0;
      hits_wq[b] = 0;
      oldest_hit[b] = 64'h7fffffffffffffff;
    end

    // An urgent entry may precharge past pending hits, but never past an older hit,
    // or two starved entries of one bank would take turns closing each other's row.
    // Tests with urgent_pre_any take the rule of the real queues, past any hit.
    for (int s = 0; s < SLOTS; s++) begin
      int b;
      if (rq[s].valid && row_hit(rq[s])) begin
        b = bank_index(rq[s].rank, rq[s].bg, rq[s].bank);
        if (rq[s].born < oldest_hit[b]) oldest_hit[b] = rq[s].born;
      end
      if (wq[s].valid && row_hit(wq[s])) begin
        b = bank_index(wq[s].rank, wq[s].bg, wq[s].bank);
        if (wq[s].born < oldest_hit[b]) oldest_hit[b] = wq[s].born;
      end
    end
    rq_count = 0;
    wq_count = 0;
    starved = 1'b0;
    aged = 1'b0;

    for (int s = 0; s < SLOTS; s++) begin
      entry_t e;
      int b;
      bit hit;
      bit urgent;
      e = rq[s];
      if (!e.valid) continue;
      b = bank_index(e.rank, e.bg, e.bank);
      hit = row_hit(e);
      urgent = (cycle - e.born) > longint'(cfg.starve_cap);
      rq_count++;
      starved |= urgent;
      if (hit) hits_rq[b]++;
      if (rd_col_cand.valid && rd_col_cand.idx == WQ_IDX_W'(s)) continue;
      if (rd_row_cand.valid && rd_row_cand.idx == WQ_IDX_W'(s)) continue;
      if (hit && can_rd[b] && e.born < best_rd_col) begin
        best_rd_col = e.born;
        rd_col_nxt.valid = 1'b1;
        rd_col_nxt.idx = WQ_IDX_W'(s);
        rd_col_nxt.addr = addr_of(e);
        rd_col_nxt.urgent = urgent;
      end
      if (!hit && e.born < best_rd_row) begin
        if (!bank_state[b].open && can_act[b]) begin
          best_rd_row = e.born;
          rd_row_nxt.valid = 1'b1;
          rd_row_nxt.cmd = ROW_ACT;
        end else if (bank_state[b].open && can_pre[b] && (!bank_has_hit[b] ||
                     (urgent && (test.urgent_pre_any || e.born < oldest_hit[b])))) begin
          best_rd_row = e.born;
          rd_row_nxt.valid = 1'b1;
          rd_row_nxt.cmd = ROW_PRE;
        end
        if (best_rd_row == e.born) begin
          rd_row_nxt.idx = WQ_IDX_W'(s);
          rd_row_nxt.addr = addr_of(e);
          rd_row_nxt.urgent = urgent;
        end
      end
    end

    for (int s = 0; s < SLOTS; s++) begin
      entry_t e;
      int b;
      bit hit;
      bit wr_urgent;
      bit row_needed;
      e = wq[s];
      if (!e.valid) continue;
      b = bank_index(e.rank, e.bg, e.bank);
      hit = row_hit(e);
      wr_urgent = (cycle - e.born) > longint'(cfg.write_age_cap);
      wq_count++;
      aged |= wr_urgent;
      if (hit) hits_wq[b]++;
      if (!wq_needs_dram(e)) continue;
      if (wr_col_cand.valid && wr_col_cand.idx == WQ_IDX_W'(s)) continue;
      if (rmw_col_cand.valid && rmw_col_cand.idx == WQ_IDX_W'(s)) continue;
      if (wq_row_cand.valid && wq_row_cand.idx == WQ_IDX_W'(s)) continue;
      if (hit && !e.partial && can_wr[b] && e.born < best_wr_col) begin
        best_wr_col = e.born;
        wr_col_nxt.valid = 1'b1;
        wr_col_nxt.idx = WQ_IDX_W'(s);
        wr_col_nxt.addr = addr_of(e);
        wr_col_nxt.urgent = wr_urgent;
      end
      if (hit && e.partial && can_rd[b] && e.born < best_rmw_col) begin
        best_rmw_col = e.born;
        rmw_col_nxt.valid = 1'b1;
        rmw_col_nxt.idx = WQ_IDX_W'(s);
        rmw_col_nxt.addr = addr_of(e);
        rmw_col_nxt.urgent = e.urgent;
      end
      row_needed = !hit && (write_mode || e.partial);
      if (row_needed && e.born < best_wq_row) begin
        bit urgent;
        urgent = e.partial ? e.urgent : wr_urgent;
        if (!bank_state[b].open && can_act[b]) begin
          best_wq_row = e.born;
          wq_row_nxt.valid = 1'b1;
          wq_row_nxt.cmd = ROW_ACT;
        end else if (bank_state[b].open && can_pre[b] && (!bank_has_hit[b] ||
                     (urgent && (test.urgent_pre_any || e.born < oldest_hit[b])))) begin
          best_wq_row = e.born;
          wq_row_nxt.valid = 1'b1;
          wq_row_nxt.cmd = ROW_PRE;
        end
        if (best_wq_row == e.born) begin
          wq_row_nxt.idx = WQ_IDX_W'(s);
          wq_row_nxt.addr = addr_of(e);
          wq_row_nxt.urgent = urgent;
        end
      end
    end

    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      rq_hit_any_nxt[b]   = hits_rq[b] > 0;
      rq_hit_multi_nxt[b] = hits_rq[b] > 1;
      wq_hit_any_nxt[b]   = hits_wq[b] > 0;
      wq_hit_multi_nxt[b] = hits_wq[b] > 1;
    end
    // Requests held per rank, RMW reads in flight included
    rq_rank_pending_nxt = '0;
    wq_rank_pending_nxt = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (rq[s].valid) rq_rank_pending_nxt[rq[s].rank] = 1'b1;
      if (wq[s].valid) wq_rank_pending_nxt[wq[s].rank] = 1'b1;
    end
    rq_dram_reads_nxt = QUEUE_CNT_W'(rq_count);
    rq_starved_nxt = starved;
    wq_occupancy_nxt = QUEUE_CNT_W'(wq_count);
    wq_aged_nxt = aged;
    rd_credit_nxt = test.stream || chance(85);
  endtask

  // Tracker, recovery and scrub stand-ins
  // Each keeps one job and derives its request from the checker's bank table,
  // which already holds the commands of this cycle.
  typedef struct {
    bit active;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    int step;
    int steps;
    bit flag;
    longint wait_until;
  } job_t;

  localparam int REC_STEPS = 6;

  job_t rh_job;
  job_t rec_job;
  job_t scrub_job;
  longint counted_until[NUM_BANK_IDX];
  longint counted_rh_until[NUM_BANK_IDX];
  longint counted_host_until[NUM_BANK_IDX];
  logic [NUM_BANK_IDX-1:0] rh_host_count;
  logic [NUM_BANK_IDX-1:0] rh_host_count_nxt;
  logic [NUM_BANK_IDX-1:0] rh_hold_ap;
  logic [NUM_BANK_IDX-1:0] rh_hold_ap_nxt;
  aux_row_t rh_row_nxt;
  aux_row_t rec_row_nxt;
  aux_col_t rec_col_nxt;
  aux_row_t scrub_row_nxt;
  aux_col_t scrub_col_nxt;
  line_bcast_t rec_hold_nxt;
  logic [NUM_BANK_IDX-1:0] rh_act_block_nxt;
  logic rh_mitig_only_nxt;
  logic drain_idle_nxt;
  logic phy_idle_nxt;
  longint phy_busy_until;
  longint last_wr_cycle;
  int jobs_done;
  int pullins;
  int pullins_early;
  int power_downs;
  int adr_run;
  int pd_kept;

  function automatic int job_bank(input job_t j);
    return bank_index(j.rank, j.bg, j.bank);
  endfunction

  function automatic bit job_on_rank(input job_t j, input int r);
    return j.active && j.rank == r;
  endfunction

  function automatic dram_addr_t job_addr(input job_t j);
    dram_addr_t a;
    a.rank = RANK_W'(j.rank);
    a.bg   = BG_W'(j.bg);
    a.bank = BANK_W'(j.bank);
    a.row  = ROW_W'(j.row);
    a.col  = COL_W'(j.col);
    return a;
  endfunction

  function automatic void new_job(output job_t j, input int steps);
    j.active = 1'b1;
    j.rank = aux_range(0, NUM_RANKS - 1);
    j.bg = aux_range(0, NUM_BG - 1);
    j.bank = aux_range(0, BANKS_PER_BG - 1);
    j.row = rows_pool[bank_index(j.rank, j.bg, j.bank)][aux_range(0, 2)];
    j.col = aux_range(0, (1 << COL_W) - 1);
    j.step = 0;
    j.steps = steps;
    j.flag = aux_chance(30);
    j.wait_until = cycle;
  endfunction

  // Recovery steps: RD, raw WR, raw RD, raw WR, raw RD, restore WR
  function automatic bit rec_raw(input job_t j);
    return (j.step >= 1 && j.step <= 4) || (j.step == REC_STEPS - 1 && j.flag);
  endfunction

  // Queue host requests on the line that an isolation blocks
  task automatic put_host_on_line(input job_t j);
    for (int s = 0; s < SLOTS; s++) begin
      if (aux_chance(
              50
          ) && !rq[s].valid && !(rd_col_cand.valid && rd_col_cand.idx == WQ_IDX_W'(s)) &&
              !(rd_row_cand.valid && rd_row_cand.idx == WQ_IDX_W'(s))) begin
        new_entry(rq[s], 1'b0);
        {rq[s].rank, rq[s].bg, rq[s].bank, rq[s].row, rq[s].col} = {
          j.rank, j.bg, j.bank, j.row, j.col
        };
        generated++;
        break;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (aux_chance(
              50
          ) && !wq[s].valid && !(wr_col_cand.valid && wr_col_cand.idx == WQ_IDX_W'(s)) &&
              !(rmw_col_cand.valid && rmw_col_cand.idx == WQ_IDX_W'(s)) &&
              !(wq_row_cand.valid && wq_row_cand.idx == WQ_IDX_W'(s))) begin
        new_entry(wq[s], 1'b1);
        {wq[s].rank, wq[s].bg, wq[s].bank, wq[s].row, wq[s].col} = {
          j.rank, j.bg, j.bank, j.row, j.col
        };
        generated++;
        break;
      end
    end
  endtask

  task automatic start_jobs();
    if (!traffic_on || test.aux_rate == 0) return;
    if (!rh_job.active && aux_range(0, 999) < test.aux_rate) begin
      new_job(rh_job, 2 * aux_range(1, 4));
    end
    if (!rec_job.active && aux_range(0, 999) < test.aux_rate) begin
      new_job(rec_job, REC_STEPS);
      rec_job.wait_until = cycle + longint'(timing.wl) + 2;
      put_host_on_line(rec_job);
    end
    if (!scrub_job.active && aux_range(0, 999) < test.aux_rate) new_job(scrub_job, 1);
  endtask

  // Advance the jobs by their takes
  task automatic apply_aux_takes();
    // The tracker counts an ACT from its broadcast and holds the bank until
    // its verdict, four cycles later
    if (row_issue_port.cmd == ROW_ACT) begin
      int k;
      k = bank_index(int'(row_issue_port.rank), int'(row_issue_port.bg), int'(row_issue_port.bank));
      counted_until[k] = cycle + 4;
      if (rh_row_take_port) counted_rh_until[k] = cycle + 4;
      else counted_host_until[k] = cycle + 4;
    end
    if (rh_row_take_port && (rh_row.cmd == ROW_ACT || rh_job.step % 2 == 1)) rh_job.step++;
    if (rec_col_take) begin
      rec_job.wait_until = cycle +
          ((rec_col.cmd == COL_RD) ? longint'(aux_range(3, 12)) : longint'(timing.wl) + 2);
      rec_job.step++;
      if (rec_job.step == REC_STEPS) begin
        rec_job.active = 1'b0;
        jobs_done++;
      end
    end
    if (scrub_col_take) begin
      scrub_job.active = 1'b0;
      jobs_done++;
    end
    if (col_issue.valid) begin
      longint busy;
      busy = (col_issue.cmd == COL_RD) ? cycle + longint'(aux_range(4, 20)) :
          cycle + longint'(timing.wl) + 2;
      if (busy > phy_busy_until) phy_busy_until = busy;
      if (col_issue.cmd == COL_WR) last_wr_cycle = cycle;
    end
  endtask

  // A column request goes out now and then on a stale row, which must not issue
  function automatic aux_col_t line_col_req(input job_t j, input col_cmd_e cmd, input bit raw);
    aux_col_t q;
    int b;
    q = '0;
    b = job_bank(j);
    if (cb[b].open && (cb[b].row == j.row || aux_chance(20))) begin
      q.valid = 1'b1;
      q.cmd   = cmd;
      q.raw   = raw;
      q.addr  = job_addr(j);
    end
    return q;
  endfunction

  // Trigger queue of the tracker at its edge
  // The stand-in keeps two or three triggers queued, in turns, and counts
  // every ACT of another requester as a possible trigger for the four stages
  // of the count pipeline, from the second cycle after its pick. It raises
  // rh_mitig_only as the tracker does: above three used places, or at three
  // with a counted ACT in the broadcast. An ACT of the other rank picked
  // while that ACT is still in the broadcast must then find room, counted
  // with the triggers queued in its pick cycle.
  localparam int TRIGGER_TURN = 400;
  localparam int HIST = 8;

  bit counted_pick[HIST];
  int edge_acts;

  function automatic int queued_triggers(input longint c);
    return ((c / TRIGGER_TURN) % 2 == 0) ? 2 : 3;
  endfunction

  function automatic int counted_between(input longint first, input longint last);
    int n;
    n = 0;
    for (longint c = first; c <= last; c++) begin
      if (c >= 0 && counted_pick[c%HIST]) n++;
    end
    return n;
  endfunction

  task automatic check_trigger_room();
    int used;
    if (!test.trigger_edge || row_issue.cmd != ROW_ACT || rh_row_take) return;
    used = queued_triggers(cycle) + counted_between(cycle - 3, cycle - 1);
    if (counted_pick[(cycle-1)%HIST]) edge_acts++;
    if (used > 3) begin
      fail($sformatf("ACT counted with %0d trigger places used before it", used));
    end
  endtask

  task automatic form_aux_requests();
    int b;
    rh_row_nxt = '0;
    rec_row_nxt = '0;
    rec_col_nxt = '0;
    scrub_row_nxt = '0;
    scrub_col_nxt = '0;
    rec_hold_nxt = '0;
    rh_mitig_only_nxt = 1'b0;
    for (int k = 0; k < NUM_BANK_IDX; k++) begin
      rh_act_block_nxt[k] = cycle < counted_until[k];
      rh_hold_ap_nxt[k] = cycle < counted_rh_until[k];
      rh_host_count_nxt[k] = cycle < counted_host_until[k];
    end

    // Trigger queue at its edge, with the pick of this cycle in the broadcast
    if (test.trigger_edge) begin
      int used;
      used = queued_triggers(cycle + 1) + counted_between(cycle - 4, cycle - 1);
      if (used > 3 || (used == 3 && counted_pick[cycle%HIST])) rh_mitig_only_nxt = 1'b1;
    end

    // Tracker: ACT and PRE pairs on neighbour rows, bank held throughout
    if (rh_job.active) begin
      b = job_bank(rh_job);
      if (rh_job.step % 2 == 1 && !cb[b].open) rh_job.step++;
      if (rh_job.step >= rh_job.steps) begin
        rh_job.active = 1'b0;
        jobs_done++;
      end
    end
    if (rh_job.active) begin
      b = job_bank(rh_job);
      rh_act_block_nxt[b] = 1'b1;
      rh_hold_ap_nxt[b] = 1'b1;
      rh_mitig_only_nxt = rh_mitig_only_nxt || rh_job.flag;
      rh_row_nxt.valid = 1'b1;
      rh_row_nxt.cmd = cb[b].open ? ROW_PRE : ROW_ACT;
      rh_row_nxt.addr = job_addr(rh_job);
      rh_row_nxt.addr.row = ROW_W'(rh_job.row + rh_job.step / 2 + 1);
    end

    // Recovery: one command at a time on its line, bank held throughout
    if (rec_job.active) begin
      b = job_bank(rec_job);
      rec_hold_nxt.valid = 1'b1;
      rec_hold_nxt.addr = job_addr(rec_job);
      if (cycle >= rec_job.wait_until) begin
        rec_col_nxt =
            line_col_req(rec_job, (rec_job.step % 2 == 1) ? COL_WR : COL_RD, rec_raw(rec_job));
        if (!rec_col_nxt.valid) begin
          rec_row_nxt.valid = 1'b1;
          rec_row_nxt.cmd   = cb[b].open ? ROW_PRE : ROW_ACT;
          rec_row_nxt.addr  = job_addr(rec_job);
        end
      end
    end

    // Scrub: one read, closing a row only where no queue has hits
    if (scrub_job.active) begin
      b = job_bank(scrub_job);
      scrub_col_nxt = line_col_req(scrub_job, COL_RD, 1'b0);
      if (!scrub_col_nxt.valid && (!cb[b].open || !bank_has_hit[b])) begin
        scrub_row_nxt.valid = 1'b1;
        scrub_row_nxt.cmd   = cb[b].open ? ROW_PRE : ROW_ACT;
        scrub_row_nxt.addr  = job_addr(scrub_job);
      end
    end

    // Hold a request picked in this cycle until its take arrives, as the
    // requesters do, whose bank table does not yet show the command
    if (rh_row_take) rh_row_nxt = rh_row;
    if (rec_row_take) begin
      rec_row_nxt = rec_row;
      rec_col_nxt = '0;
    end
    if (scrub_row_take) begin
      scrub_row_nxt = scrub_row;
      scrub_col_nxt = '0;
    end

    drain_idle_nxt = drain && !rec_job.active && !rh_job.active &&
        cycle >= last_wr_cycle + longint'(timing.wl) + 2;
    for (int s = 0; s < SLOTS; s++) if (wq[s].valid) drain_idle_nxt = 1'b0;
    phy_idle_nxt = cycle >= phy_busy_until;
  endtask

  // Rules of the requesters, the held banks and the ADR drain
  function automatic bit aux_row_eligible(input aux_row_t q);
    int b;
    b = int'({q.addr.rank, q.addr.bg, q.addr.bank});
    if (!q.valid || !u_dut.serving || u_dut.rank_asleep[q.addr.rank]) return 1'b0;
    if (col_issue.valid && int'({col_issue.rank, col_issue.bg, col_issue.bank}) == b) return 1'b0;
    if (acts_on(row_issue_port, b)) return 1'b0;
    if (q.cmd == ROW_ACT && (row_issue_port.cmd == ROW_ACT || row_issue_port.cmd == ROW_REFSB) &&
        row_issue_port.rank == q.addr.rank) begin
      return 1'b0;
    end
    if (q.cmd == ROW_ACT) return u_dut.can_act[b];
    if (q.cmd == ROW_PRE) return u_dut.can_pre[b];
    return 1'b0;
  endfunction

  // Bank counters of the DUT, for the exact placement of row-started waits
  logic [NUM_RANKS*BANKS_PER_RANK-1:0] dut_col_idle;

  for (genvar b = 0; b < NUM_RANKS * BANKS_PER_RANK; b++) begin : g_probe
    assign dut_col_idle[b] = u_dut.u_bank_timing.g_bank[b].col_idle;
  end

  // Pick cycles of the commands that load the bank counters
  longint act_pick[NUM_BANK_IDX];
  longint pre_pick[NUM_BANK_IDX];
  longint refsb_pick[NUM_BANK_IDX];
  longint rd_pick[NUM_BANK_IDX];
  longint wr_pick[NUM_BANK_IDX];
  longint ap_pick[NUM_BANK_IDX];
  int mask_checks;
  int counter_checks;

  task automatic reset_picks();
    cross_rank_acts = 0;
    same_rank_act_gaps = 0;
    edge_acts = 0;
    for (int k = 0; k < HIST; k++) counted_pick[k] = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) last_act_pick[r] = NEVER;
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      act_pick[b] = NEVER;
      pre_pick[b] = NEVER;
      refsb_pick[b] = NEVER;
      rd_pick[b] = NEVER;
      wr_pick[b] = NEVER;
      ap_pick[b] = NEVER;
    end
    mask_checks = 0;
    counter_checks = 0;
  endtask

  // Whether a row command acts on a bank
  function automatic bit acts_on(input row_issue_t ri, input int b);
    if (ri.cmd == ROW_NOP || int'(ri.rank) != b / BANKS_PER_RANK) return 1'b0;
    case (ri.cmd)
      ROW_ACT, ROW_PRE: return int'(ri.bg) == (b / BANKS_PER_BG) % NUM_BG &&
          int'(ri.bank) == b % BANKS_PER_BG;
      ROW_PRESB, ROW_REFSB: return int'(ri.bank) == b % BANKS_PER_BG;
      default: return 1'b1;
    endcase
  endfunction

  // ACT picks of two ranks in consecutive cycles, and of one rank two cycles apart
  int cross_rank_acts;
  int same_rank_act_gaps;
  longint last_act_pick[NUM_RANKS];

  // Nothing is picked for a bank in the cycle after a row command to it, no
  // ACT of a rank in the cycle after an ACT or REFsb of the rank, and no
  // REFsb of a rank in the cycle after its REFsb
  task automatic check_mask();
    row_issue_t held;
    held = row_issue_port;
    if (held.cmd == ROW_NOP) return;
    if (col_issue.valid && acts_on(held, bank_index(
            int'(col_issue.rank), int'(col_issue.bg), int'(col_issue.bank)
        ))) begin
      fail($sformatf("column command a cycle after %s to its bank", held.cmd.name()));
    end
    if (row_issue.cmd != ROW_NOP) begin
      mask_checks++;
      for (int b = 0; b < NUM_RANKS * BANKS_PER_RANK; b++) begin
        if (acts_on(row_issue, b) && acts_on(held, b)) begin
          fail($sformatf("%s to bank %0d a cycle after %s to it", row_issue.cmd.name(), b,
                         held.cmd.name()));
          break;
        end
      end
      if (row_issue.cmd == ROW_ACT && held.cmd == ROW_ACT && row_issue.rank == held.rank) begin
        fail($sformatf("ACT to rank %0d a cycle after another ACT of the rank", row_issue.rank));
      end
      if ((row_issue.cmd == ROW_ACT || row_issue.cmd == ROW_REFSB) && held.cmd == ROW_REFSB &&
          row_issue.rank == held.rank) begin
        fail($sformatf("%s to rank %0d a cycle after its REFsb", row_issue.cmd.name(),
                       row_issue.rank));
      end
    end
  endtask

  // The waits that a row command starts end exactly the programmed number
  // of cycles after its pick, or two cycles for values below two once the
  // mask is counted. The bank counters are compared with that placement.
  task automatic check_counters();
    for (int b = 0; b < NUM_RANKS * BANKS_PER_RANK; b++) begin
      bit want_col;
      bit want_act;
      bit want_pre;
      longint ap_window;
      want_col = cycle - act_pick[b] >= longint'(timing.rcd);
      if (dut_col_idle[b] !== want_col) begin
        fail($sformatf("tRCD count of bank %0d is %0b %0d cycles after its ACT, wanted %0b",
                       b, dut_col_idle[b], cycle - act_pick[b], want_col));
      end
      ap_window = longint'(timing.ras) + longint'(timing.rtp) + longint'(int'(timing.wr)) +
          longint'(timing.rp) + 2;
      if (cycle - ap_pick[b] > ap_window) begin
        counter_checks++;
        want_act = cycle - act_pick[b] >= longint'(timing.rc) &&
            cycle - pre_pick[b] >= longint'(timing.rp) &&
            cycle - refsb_pick[b] >= longint'(timing.rfcsb);
        want_pre = cycle - act_pick[b] >= longint'(timing.ras) &&
            cycle - rd_pick[b] >= longint'(timing.rtp) && cycle - wr_pick[b] >= longint'(int'(timing.wr));
        if (u_dut.u_bank_timing.act_idle[b] !== want_act) begin
          fail($sformatf("ACT wait of bank %0d is idle %0b, wanted %0b (ACT %0d, PRE %0d, REFsb %0d cycles ago)",
                         b, u_dut.u_bank_timing.act_idle[b], want_act, cycle - act_pick[b],
                         cycle - pre_pick[b], cycle - refsb_pick[b]));
        end
        if (u_dut.u_bank_timing.pre_idle[b] !== want_pre) begin
          fail($sformatf("PRE wait of bank %0d is idle %0b, wanted %0b (ACT %0d, RD %0d, WR %0d cycles ago)",
                         b, u_dut.u_bank_timing.pre_idle[b], want_pre, cycle - act_pick[b],
                         cycle - rd_pick[b], cycle - wr_pick[b]));
        end
      end
    end
  endtask

  // Note this cycle's picks, before the checker applies them
  task automatic note_picks();
    counted_pick[cycle%HIST] = (row_issue.cmd == ROW_ACT) && !rh_row_take;
    if (row_issue.cmd == ROW_ACT) begin
      int r;
      r = int'(row_issue.rank);
      if (row_issue_port.cmd == ROW_ACT && row_issue_port.rank != row_issue.rank) cross_rank_acts++;
      if (cycle - last_act_pick[r] == 2) same_rank_act_gaps++;
      last_act_pick[r] = cycle;
    end
    for (int b = 0; b < NUM_RANKS * BANKS_PER_RANK; b++) begin
      if (acts_on(row_issue, b)) begin
        case (row_issue.cmd)
          ROW_ACT: act_pick[b] = cycle;
          ROW_PRE, ROW_PRESB, ROW_PREAB: if (cb[b].open) pre_pick[b] = cycle;
          ROW_REFSB: refsb_pick[b] = cycle;
          default: ;
        endcase
      end
    end
    if (col_issue.valid) begin
      int b;
      b = bank_index(int'(col_issue.rank), int'(col_issue.bg), int'(col_issue.bank));
      if (col_issue.cmd == COL_RD) rd_pick[b] = cycle;
      else wr_pick[b] = cycle;
      if (col_issue.ap) ap_pick[b] = cycle;
    end
  endtask

  task automatic check_requesters();
    int b;
    int r;
    bit rh_ok;
    bit rec_ok;
    bit rec_col_ok;
    b = bank_index(int'(row_issue.rank), int'(row_issue.bg), int'(row_issue.bank));
    r = int'(row_issue.rank);
    if (row_issue.cmd == ROW_ACT && !rh_row_take) begin
      if (rh_act_block[b]) fail($sformatf("ACT to bank %0d that the tracker blocks", b));
      if (rh_mitig_only) fail("ACT of another requester while only mitigation ACTs may issue");
    end
    if ((row_issue.cmd == ROW_ACT || row_issue.cmd == ROW_PRE) && !rh_row_take && rh_act_block[b]) begin
      fail($sformatf("row command of a lower requester to bank %0d that the tracker holds", b));
    end
    if ((row_issue.cmd == ROW_ACT || row_issue.cmd == ROW_PRE) &&
        (rd_row_take || wq_row_take || scrub_row_take) && rec_hold.valid &&
        int'({rec_hold.addr.rank, rec_hold.addr.bg, rec_hold.addr.bank}) == b) begin
      fail($sformatf("row command of a lower requester to bank %0d that recovery holds", b));
    end
    if ((row_issue.cmd == ROW_PREAB || row_issue.cmd == ROW_PRESB) && !drain && !refresh_forced(
            r
        )) begin
      for (int k = 0; k < BANKS_PER_RANK; k++) begin
        int kb;
        kb = r * BANKS_PER_RANK + k;
        if ((row_issue.cmd == ROW_PREAB || k % BANKS_PER_BG == int'(row_issue.bank)) &&
            cb[kb].open && held_bank(
                kb
            )) begin
          fail($sformatf("refresh below its limit precharged held bank %0d", kb));
        end
      end
    end
    if (drain && drain_idle && (row_issue.cmd == ROW_ACT || col_issue.valid)) begin
      fail("ACT or column command after the drain finished");
    end

    // A starved read goes ahead of an urgent RMW in read mode, and an aged
    // write ahead of a starved read in write mode
    if (!write_mode && rd_row_cand.urgent && u_dut.u_arb.rd_row_ok && wq_row_take) begin
      fail("urgent write-queue row command ahead of a starved read in read mode");
    end
    if (write_mode && wq_row_cand.urgent && u_dut.u_arb.wq_row_ok && rd_row_take) begin
      fail("read row command ahead of an urgent write-queue row command in write mode");
    end

    // Fixed priorities of the tracker and the recovery engine
    rh_ok = aux_row_eligible(rh_row) && !rh_row_take_port;
    rec_ok = aux_row_eligible(rec_row) && !rec_row_take_port &&
        !rh_act_block[{rec_row.addr.rank, rec_row.addr.bg, rec_row.addr.bank}] &&
        !(rh_mitig_only && rec_row.cmd == ROW_ACT);
    if (rh_ok && !rh_row_take && (rec_row_take || rd_row_take || wq_row_take || scrub_row_take)) begin
      fail("tracker request lost the row slot to a lower requester");
    end
    if (rec_ok && !rec_row_take && (rd_row_take || wq_row_take || scrub_row_take)) begin
      fail("recovery request lost the row slot to a lower requester");
    end
    b = int'({rec_col.addr.rank, rec_col.addr.bg, rec_col.addr.bank});
    rec_col_ok = rec_col.valid && u_dut.serving && !u_dut.rank_asleep[rec_col.addr.rank] &&
        bank_state[b].open && bank_state[b].row == rec_col.addr.row && !u_dut.reserve[b] &&
        ((rec_col.cmd == COL_RD) ? (u_dut.can_rd[b] && rd_credit_ok) : u_dut.can_wr[b]);
    if (rec_col_ok && !rec_col_take &&
        (rd_col_take || wr_col_take || rmw_col_take || scrub_col_take)) begin
      fail("recovery column request lost the column slot to a lower requester");
    end
  endtask

  // A pull-in REF waits until no host request for the rank is queued
  task automatic check_pullin(input int r);
    if (cr[r].debt > 0) return;
    pullins++;
    if (cycle - first_run_cycle < PULLIN_WATCH) pullins_early++;
    if (host_entries_of_rank(r) != 0) begin
      fail($sformatf(
           "pull-in REF to rank %0d with %0d host requests queued", r, host_entries_of_rank(r)));
    end
  endtask

  // Idle as the power-down rule counts it
  function automatic bit spec_idle_now(input int r);
    if (host_entries_of_rank(r) != 0 || !phy_idle) return 1'b0;
    if (job_on_rank(rh_job, r) || job_on_rank(rec_job, r) || job_on_rank(scrub_job, r)) return 1'b0;
    for (int k = 0; k < BANKS_PER_RANK; k++) if (cb[r*BANKS_PER_RANK+k].open) return 1'b0;
    return 1'b1;
  endfunction

  // A reason to wake a rank: its own work, an ADR or a refresh due
  function automatic bit wake_wanted(input int r);
    return host_entries_of_rank(r) != 0 || job_on_rank(rh_job, r) || job_on_rank(rec_job, r) ||
        job_on_rank(scrub_job, r) || drain || cr[r].debt > 0 || cr[r].refi_left <= 2;
  endfunction

  int pd_entry_bound;
  int pd_wake_bound;
  int sr_bound;

  // Power state, self-refresh report and the liveness of power-down and ADR
  // Power control takes a pick from row_issue_r, so its state follows the
  // checker's rank states of the cycle before.
  task automatic check_power();
    bit all_sr;
    bit started;
    all_sr = 1'b1;
    if (wq_occupancy != '0) cmd_seen = 1'b1;
    started = prev_started || running || first_run_cycle >= 0 || (wq_occupancy != '0);
    for (int r = 0; r < NUM_RANKS; r++) begin
      all_sr &= prev_in_sr[r] && (cycle - cr[r].sre_cycle >= longint'(timing.cksre));
    end

    // Outside a drain a rank in self-refresh has its SRX requested, so it no
    // longer counts. No rank in self-refresh gets work during a drain here.
    all_sr &= drain;
    if (sr_done !== (!started || all_sr)) begin
      fail($sformatf("self-refresh done is %0b, wanted %0b", sr_done, !started || all_sr));
    end
    if (first_run_cycle >= 0) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        bit pd;
        bit sr;
        pd = (r < NUM_RANKS) && prev_in_pd[r];
        sr = (r < NUM_RANKS) && prev_in_sr[r];
        if (power_state.power_down[r] !== pd || power_state.self_refresh[r] !== sr) begin
          fail($sformatf(
               "rank %0d power state %0b%0b, wanted %0b%0b",
               r,
               power_state.power_down[r],
               power_state.self_refresh[r],
               pd,
               sr
               ));
        end
      end
    end
    prev_started = cmd_seen || running || first_run_cycle >= 0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      prev_in_sr[r] = cr[r].in_sr;
      prev_in_pd[r] = cr[r].in_pd;
    end
  endtask

  task automatic update_idle_runs();
    bit queues_empty;
    queues_empty = 1'b1;
    for (int s = 0; s < SLOTS; s++) if (rq[s].valid || wq[s].valid) queues_empty = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      bit cmd_here;
      bit closed;
      cmd_here = (row_issue.cmd != ROW_NOP && int'(row_issue.rank) == r) ||
          (col_issue.valid && int'(col_issue.rank) == r);
      closed = 1'b1;
      for (int k = 0; k < BANKS_PER_RANK; k++) if (cb[r*BANKS_PER_RANK+k].open) closed = 1'b0;
      cr[r].spec_idle_run = (spec_idle_now(r) && !cmd_here) ? cr[r].spec_idle_run + 1 : 0;

      // An idle rank goes to power-down
      if (first_run_cycle >= 0 && pd_idle != '0 && !drain && !cr[r].in_pd && !cr[r].in_sr &&
          !cmd_here && queues_empty && closed && phy_idle && !job_on_rank(
              rh_job, r
          ) && !job_on_rank(
              rec_job, r
          ) && !job_on_rank(
              scrub_job, r
          )) begin
        cr[r].pd_ready_run++;
        if (cr[r].pd_ready_run == pd_entry_bound) begin
          fail($sformatf("rank %0d idle for %0d cycles without power-down", r, pd_entry_bound));
        end
      end else begin
        cr[r].pd_ready_run = 0;
      end

      // A rank in power-down wakes for work, a refresh due and an ADR
      if (cr[r].in_pd && (host_entries_of_rank(
              r
          ) != 0 || job_on_rank(
              rh_job, r
          ) || job_on_rank(
              rec_job, r
          ) || job_on_rank(
              scrub_job, r
          ) || drain || cr[r].debt > 0)) begin
        cr[r].pd_wake_run++;
        if (cr[r].pd_wake_run == pd_wake_bound) begin
          fail($sformatf("rank %0d left in power-down for %0d cycles", r, pd_wake_bound));
        end
      end else begin
        cr[r].pd_wake_run = 0;
      end
      if (row_issue.cmd == ROW_PDE && int'(row_issue.rank) == r) power_downs++;

      // Count cycles in which a rank sleeps while the queues hold other ranks' work
      if (cr[r].in_pd && host_entries_of_rank(r) == 0 && !queues_empty) pd_kept++;
    end

    // A drained subchannel reaches self-refresh
    if (drain && drain_idle && !sr_done) begin
      adr_run++;
      if (adr_run == sr_bound)
        fail($sformatf("drained but not in self-refresh after %0d cycles", sr_bound));
    end else begin
      adr_run = 0;
    end
  endtask

  // Register the stand-in outputs
  always @(posedge clk) begin
    rd_col_cand   <= rd_col_nxt;
    rd_row_cand   <= rd_row_nxt;
    wr_col_cand   <= wr_col_nxt;
    rmw_col_cand  <= rmw_col_nxt;
    wq_row_cand   <= wq_row_nxt;
    rq_hit_any    <= rq_hit_any_nxt;
    rq_hit_multi  <= rq_hit_multi_nxt;
    wq_hit_any    <= wq_hit_any_nxt;
    wq_hit_multi  <= wq_hit_multi_nxt;
    rq_dram_reads <= rq_dram_reads_nxt;
    rq_starved    <= rq_starved_nxt;
    wq_occupancy  <= wq_occupancy_nxt;
    wq_aged       <= wq_aged_nxt;
    rq_rank_pending <= rq_rank_pending_nxt;
    wq_rank_pending <= wq_rank_pending_nxt;
    rd_credit_ok  <= rd_credit_nxt;
    rh_row        <= rh_row_nxt;
    rh_act_block  <= rh_act_block_nxt;
    rh_hold_ap    <= rh_hold_ap_nxt;
    rh_host_count <= rh_host_count_nxt;
    rh_mitig_only <= rh_mitig_only_nxt;
    rec_row       <= rec_row_nxt;
    rec_col       <= rec_col_nxt;
    rec_hold      <= rec_hold_nxt;
    blk           <= rec_hold_nxt;
    scrub_row     <= scrub_row_nxt;
    scrub_col     <= scrub_col_nxt;
    drain_idle    <= drain_idle_nxt;
    phy_idle      <= phy_idle_nxt;
  end

  // Check and drive every cycle
  longint rh_ready_cycle;

  always @(negedge clk) begin
    if (active) begin
      int col_row;
      cycle++;
      total_cycles++;
      check_takes(col_row);
      if (rh_ready && rh_ready_cycle < 0) rh_ready_cycle = cycle;

      // Start the refresh count with the first running cycle
      if (running && first_run_cycle < 0) begin
        first_run_cycle = cycle;
        if (rh_ready_cycle < 0 || rh_ready_cycle >= cycle - 1) begin
          fail("running before the tracker was ready");
        end
        for (int r = 0; r < NUM_RANKS; r++) cr[r].restart_at = cycle;
        if (test.resume) begin
          for (int r = 0; r < NUM_RANKS; r++) begin
            if (cr[r].in_sr) fail($sformatf("running with rank %0d in self-refresh", r));
            need("tXS before running", 4 * cycle, cr[r].t_srx, int'(timing.xs), 1'b0, 1'b0);
          end
        end
      end
      // Refresh intervals pause in self-refresh and restart after SRX with no debt
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (cr[r].restart_at == cycle) begin
          cr[r].refresh_on = 1'b1;
          cr[r].refi_left = longint'(timing.refi) - 1;
          cr[r].debt = 0;
          cr[r].refsb_count = 0;
        end
        if (cr[r].refresh_on) begin
          if (cr[r].refi_left == 0) begin
            cr[r].debt++;
            cr[r].refi_left = longint'(timing.refi) - 1;
          end else begin
            cr[r].refi_left--;
          end
        end
      end
      check_power();

      // Count column commands in the stream window
      if (first_run_cycle >= 0 && cycle >= first_run_cycle + longint'(STREAM_WARMUP) &&
          cycle < first_run_cycle + longint'(STREAM_WARMUP) + longint'(STREAM_WINDOW) && col_issue.valid) begin
        stream_cas++;
      end

      check_requesters();
      check_trigger_room();
      check_mask();
      check_counters();
      note_picks();
      if (row_issue.cmd != ROW_NOP) check_row(row_issue, cycle);
      if (col_issue.valid) check_col(col_issue, row_issue, cycle, col_row, col_other_hit());
      check_debt(row_issue);
      update_idle_runs();

      apply_takes();
      apply_aux_takes();
      insert_requests();
      start_jobs();
      form_aux_requests();
      pick_candidates();
      if (cycle == test.watchdog) begin
        fail($sformatf("watchdog: test still running after %0d cycles", cycle));
      end
      if (cycle % PROGRESS_EVERY == 0) begin
        $display("  cycle %0d: %0d of %0d requests done, debt %0d/%0d, %0d errors", cycle,
                 completed, generated, cr[0].debt, cr[NUM_RANKS-1].debt, errors);
      end
    end
  end

  // Reference timing set of the interface specification
  task automatic reference_timing();
    timing.rcd = 8'd5;
    timing.rp = 8'd6;
    timing.ras = 8'd11;
    timing.rc = 8'd16;
    timing.rtp = 8'd4;
    timing.wr = 8'd18;
    timing.rrd_s = 8'd2;
    timing.rrd_l = 8'd2;
    timing.faw = 8'd8;
    timing.ccd_s = 8'd2;
    timing.ccd_l = 8'd2;
    timing.ccd_l_wr = 8'd8;
    timing.wtr_s = 8'd8;
    timing.wtr_l = 8'd11;
    timing.rtw = 8'd3;
    timing.rtrs = 8'd3;
    timing.rfc = 8'd95;
    timing.rfcsb = 8'd42;
    timing.refsbrd = 8'd10;
    timing.xp = 8'd3;
    timing.xs = 8'd98;
    timing.cksre = 8'd5;
    timing.cpded = 8'd2;
    timing.wl = 8'd5;
    timing.pd = 8'd3;
  endtask

  // Random legal timing values
  function automatic logic [TIMING_W-1:0] rand_timing(input int style);
    int pick;
    pick = rand_range(0, 99);
    case (style)
      1: return TIMING_W'(rand_range(0, 2));
      2: begin
        if (pick < 20) return TIMING_W'(rand_range(0, 2));
        if (pick < 60) return TIMING_W'(rand_range(3, 40));
        return TIMING_W'(rand_range(41, 255));
      end
      default: begin
        if (pick < 20) return TIMING_W'(rand_range(0, 2));
        if (pick < 75) return TIMING_W'(rand_range(3, 16));
        if (pick < 95) return TIMING_W'(rand_range(17, 48));
        return TIMING_W'(rand_range(49, 200));
      end
    endcase
  endfunction

  task automatic randomize_settings();
    int worst;
    int sb_worst;
    aux_rng_state = test.seed ^ 32'h5bd1_e995;
    timing.pd = TIMING_W'((test.timing_style == 1) ? aux_range(0, 2) : aux_range(0, 40));
    timing.rcd = rand_timing(test.timing_style);
    timing.rp = rand_timing(test.timing_style);
    timing.ras = rand_timing(test.timing_style);
    timing.rc = rand_timing(test.timing_style);
    timing.rtp = rand_timing(test.timing_style);
    timing.wr = rand_timing(test.timing_style);
    timing.rrd_s = rand_timing(test.timing_style);
    timing.rrd_l = rand_timing(test.timing_style);
    timing.faw = rand_timing(test.timing_style);
    timing.ccd_s = rand_timing(test.timing_style);
    timing.ccd_l = rand_timing(test.timing_style);
    timing.ccd_l_wr = rand_timing(test.timing_style);
    timing.wtr_s = rand_timing(test.timing_style);
    timing.wtr_l = rand_timing(test.timing_style);
    timing.rtw = rand_timing(test.timing_style);
    timing.rtrs = rand_timing(test.timing_style);
    timing.rfc = rand_timing(test.timing_style);
    timing.rfcsb = rand_timing(test.timing_style);
    timing.refsbrd = rand_timing(test.timing_style);
    timing.xp = rand_timing(test.timing_style);
    timing.xs = rand_timing(test.timing_style);
    timing.cksre = rand_timing(test.timing_style);
    timing.cpded = rand_timing(test.timing_style);
    timing.wl = TIMING_W'(rand_range(4, 12));
    if (test.stream) reference_timing();
    if (test.rcd_over_ras) begin
      timing.ras = TIMING_W'(rand_range(2, 8));
      timing.rcd = TIMING_W'(int'(timing.ras) + rand_range(4, 16));
    end
    if (test.rcd_over_ras && test.caps == 1) begin
      reference_timing();
      timing.rcd = 8'd12;
    end
    // Every wait that starts at a row command at 0, 1 or 2, the rest at the reference
    if (test.row_floor) begin
      reference_timing();
      timing.rcd     = TIMING_W'(rand_range(0, 2));
      timing.rp      = TIMING_W'(rand_range(0, 2));
      timing.ras     = TIMING_W'(rand_range(0, 2));
      timing.rc      = TIMING_W'(rand_range(0, 2));
      timing.rrd_s   = TIMING_W'(rand_range(0, 2));
      timing.rrd_l   = TIMING_W'(rand_range(0, 2));
      timing.faw     = TIMING_W'(rand_range(0, 2));
      timing.rfc     = TIMING_W'(rand_range(0, 2));
      timing.rfcsb   = TIMING_W'(rand_range(0, 2));
      timing.refsbrd = TIMING_W'(rand_range(0, 2));
      timing.xp      = TIMING_W'(rand_range(0, 2));
      timing.xs      = TIMING_W'(rand_range(0, 2));
      timing.cksre   = TIMING_W'(rand_range(0, 2));
      timing.cpded   = TIMING_W'(rand_range(0, 2));
    end
    // Write-to-read and write recovery at the least that the enable allows,
    // with a long write latency and then with one drawn
    if (test.write_least == 1) begin
      reference_timing();
      timing.wl = 8'd13;
    end else if (test.write_least == 2) begin
      timing.wl = TIMING_W'(rand_range(4, 16));
    end
    if (test.write_least != 0) begin
      timing.wtr_s = '0;
      timing.wtr_l = '0;
      timing.wr    = '0;
    end

    // Raise the write timings to the relations that the enable write checks
    if (int'(timing.wtr_s) < int'(timing.wl) + 3) timing.wtr_s = timing.wl + 8'd3;
    if (int'(timing.wtr_l) < int'(timing.wl) + 6) timing.wtr_l = timing.wl + 8'd6;
    if (int'(timing.wr) < int'(timing.wl) + 13) timing.wr = timing.wl + 8'd13;
    if (test.act_spacing) begin
      timing.rrd_s = TIMING_W'(rand_range(0, 1));
      timing.rrd_l = TIMING_W'(rand_range(0, 1));
      timing.faw   = TIMING_W'(rand_range(0, 4));
      timing.rc    = TIMING_W'(rand_range(0, 3));
    end

    // Leave room in each interval for a forced refresh of both ranks
    worst = int'(timing.ras) + int'(timing.rtp) + int'(timing.wr) + int'(timing.rp) +
        int'(timing.rc) + int'(timing.rfc) + 8;
    sb_worst = 4 * (int'(timing.ras) + int'(timing.rtp) + int'(timing.wr) + int'(timing.rp) +
                    int'(timing.rfcsb) + int'(timing.refsbrd) + 8) + int'(timing.rc) +
        int'(timing.rfc);
    step_bound = NUM_RANKS * (int'(timing.ras) + int'(timing.rtp) + int'(timing.wr) +
                              int'(timing.rp) + int'(timing.rc) + int'(timing.rfc) +
                              int'(timing.rfcsb) + int'(timing.refsbrd) + int'(timing.cpded) +
                              int'(timing.pd) + int'(timing.xp) + 8) + 16;
    pd_wake_bound = int'(timing.cpded) + int'(timing.pd) + 16;
    sr_bound = NUM_RANKS * (int'(timing.ras) + int'(timing.rtp) + int'(timing.wr) +
                            int'(timing.rp) + int'(timing.rfc) + int'(timing.rfcsb) +
                            int'(timing.refsbrd) + int'(timing.cpded) + int'(timing.pd) +
                            int'(timing.xp) + int'(timing.xs) + 16) + int'(timing.cksre) + 16;
    if (sb_worst > worst) worst = sb_worst;
    timing.refi = REFI_W'(2 * NUM_RANKS * worst + rand_range(20, 400));

    // Keep refresh out of the stream window
    if (test.stream) timing.refi = '1;

    cfg.wm_high = QUEUE_CNT_W'(rand_range(4, SLOTS));
    cfg.wm_low = QUEUE_CNT_W'(rand_range(0, int'(cfg.wm_high) - 1));
    cfg.starve_cap = CAP_W'(rand_range(20, 600));
    cfg.write_age_cap = CAP_W'(rand_range(50, 1500));
    cfg.ref_samebank = test.samebank;
    cfg.ref_postpone = POSTPONE_W'(rand_range(0, 4));
    cfg.ref_pullin = POSTPONE_W'(rand_range(0, 4));
    if (test.one_index || test.end_drain) cfg.ref_pullin = '0;

    // Fixed caps: 1 turns the direction often, 2 keeps every request patient
    if (test.caps == 1) begin
      cfg.starve_cap    = CAP_W'(20);
      cfg.write_age_cap = CAP_W'(50);
    end else if (test.caps == 2) begin
      cfg.starve_cap    = CAP_W'(60000);
      cfg.write_age_cap = CAP_W'(60000);
      cfg.ref_postpone  = POSTPONE_W'(4);
      timing.refi       = '1;
    end
    if (test.early_writes) begin
      cfg.ref_postpone = POSTPONE_W'(4);
      cfg.ref_pullin   = POSTPONE_W'(4);
      cfg.wm_high      = QUEUE_CNT_W'(SLOTS);
    end
    pd_idle = PD_IDLE_W'(test.pd_idle);
    pd_entry_bound = test.pd_idle + PULLIN_QUIET + int'(timing.rfc) + int'(timing.rfcsb) +
        int'(timing.refsbrd) + int'(timing.rp) + int'(timing.xp) + int'(timing.xs) + 32;
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      for (int k = 0; k < 3; k++) rows_pool[b][k] = rand_range(0, (1 << ROW_W) - 1);
    end
    hot_index = rand_range(0, BANKS_PER_BG - 1);
  endtask

  // Run one test from reset
  // Run traffic, in bursts with idle gaps when the test asks for them
  task automatic run_traffic(input int cycles);
    int left;
    left = cycles;
    while (left > 0) begin
      int burst;
      burst = test.gaps ? aux_range(200, 1500) : left;
      if (burst > left) burst = left;
      traffic_on = 1'b1;
      repeat (burst) @(posedge clk);
      left -= burst;
      if (test.gaps && left > 0) begin
        traffic_on = 1'b0;
        repeat (aux_range(100, 2500)) @(posedge clk);
      end
    end
  endtask

  // One ADR drain: the front end stops, the ranks reach self-refresh, then resume
  task automatic run_drain(input int index);
    int waited;
    @(posedge clk);
    #1 drain = 1'b1;
    traffic_on = 1'b0;
    waited = 0;
    while (!sr_done && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!sr_done) fail("ADR drain never reached self-refresh");
    $display("  drain %0d: self-refresh after %0d cycles", index, waited);
    if (test.drain_bound != 0 && waited > test.drain_bound) begin
      fail($sformatf("ADR drain took %0d cycles, more than %0d", waited, test.drain_bound));
    end
    repeat (aux_range(1, SR_HOLD_MAX)) @(posedge clk);
    #1 drain = 1'b0;
    traffic_on = 1'b1;
  endtask

  task automatic run_test();
    int waited;
    int queued;
    errors = 0;
    rng_state = test.seed;
    randomize_settings();
    $display("test %s (seed %0d): samebank %0d, resume %0d, refi %0d, postpone %0d, pullin %0d, rcd %0d, ras %0d",
             test.name, test.seed, test.samebank, test.resume, timing.refi, cfg.ref_postpone,
             cfg.ref_pullin, timing.rcd, timing.ras);
    for (int s = 0; s < SLOTS; s++) begin
      rq[s].valid = 1'b0;
      wq[s].valid = 1'b0;
    end
    generated   = 0;
    completed   = 0;
    stream_next = 0;
    stream_cas  = 0;
    // A reset inside an ADR's SRE sequence can leave a rank awake
    awake_ranks = '0;
    if (test.resume && aux_chance(50)) awake_ranks[aux_range(0, NUM_RANKS-1)] = 1'b1;
    chk_reset(test.resume);
    reset_picks();
    cmd_seen = 1'b0;
    wtr_rd_exact = 0;
    wr_pre_exact = 0;
    rd_col_nxt = '0;
    rd_row_nxt = '0;
    wr_col_nxt = '0;
    rmw_col_nxt = '0;
    wq_row_nxt = '0;
    rq_hit_any_nxt = '0;
    rq_hit_multi_nxt = '0;
    wq_hit_any_nxt = '0;
    wq_hit_multi_nxt = '0;
    rq_dram_reads_nxt = '0;
    rq_starved_nxt = 1'b0;
    wq_occupancy_nxt = '0;
    wq_aged_nxt = 1'b0;
    rq_rank_pending_nxt = '0;
    wq_rank_pending_nxt = '0;
    rd_credit_nxt = 1'b1;
    enable = 1'b0;
    phy_init_done = 1'b0;
    start_mode = test.resume ? START_RESUME : START_INIT;
    first_run_cycle = -1;
    rh_ready_cycle = -1;
    cycle = 0;
    traffic_on = 1'b0;
    rh_job.active = 1'b0;
    rec_job.active = 1'b0;
    scrub_job.active = 1'b0;
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      counted_until[b] = 0;
      counted_rh_until[b] = 0;
      counted_host_until[b] = 0;
    end
    rh_hold_ap_nxt = '0;
    rh_host_count_nxt = '0;
    rh_row_nxt = '0;
    rec_row_nxt = '0;
    rec_col_nxt = '0;
    scrub_row_nxt = '0;
    scrub_col_nxt = '0;
    rec_hold_nxt = '0;
    rh_act_block_nxt = '0;
    rh_mitig_only_nxt = 1'b0;
    drain_idle_nxt = 1'b0;
    phy_idle_nxt = 1'b1;
    phy_busy_until = 0;
    last_wr_cycle = NEVER;
    jobs_done = 0;
    pullins = 0;
    pullins_early = 0;
    power_downs = 0;
    adr_run = 0;
    pd_kept = 0;
    drain = 1'b0;
    rh_ready = 1'b0;

    // Reset for a random number of cycles
    rst_n = 1'b0;
    repeat (rand_range(2, 6)) @(posedge clk);
    #1 rst_n = 1'b1;
    active = 1'b1;

    // The tracker clears its tables before the scheduler may start
    fork
      begin
        repeat (test.rh_wait) @(posedge clk);
        #1 rh_ready = 1'b1;
      end
    join_none
    repeat (rand_range(1, 5)) @(posedge clk);
    #1 enable = 1'b1;
    if (test.early_writes) traffic_on = 1'b1;
    repeat (rand_range(0, 20)) @(posedge clk);
    #1 phy_init_done = 1'b1;

    // Traffic with ADR drains between its parts
    for (int part = 0; part <= test.drains; part++) begin
      run_traffic(test.traffic_cycles / (test.drains + 1));
      if (part < test.drains) run_drain(part);
    end
    traffic_on = 1'b0;

    // Let every queued request and requester job finish
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      queued = int'(rh_job.active) + int'(rec_job.active) + int'(scrub_job.active);
      for (int s = 0; s < SLOTS; s++) queued += int'(rq[s].valid) + int'(wq[s].valid);
    end while (queued != 0 && waited < DRAIN_LIMIT && cycle < test.watchdog);
    if (queued != 0) begin
      fail($sformatf("%0d requests never issued", queued));
      for (int s = 0; s < SLOTS; s++) begin
        if (rq[s].valid)
          $display(
              "  stuck read %0d: rank %0d bg %0d bank %0d row %0d, bank open %0d row %0d",
              s,
              rq[s].rank,
              rq[s].bg,
              rq[s].bank,
              rq[s].row,
              bank_state[bank_index(
                  rq[s].rank, rq[s].bg, rq[s].bank
              )].open,
              bank_state[bank_index(
                  rq[s].rank, rq[s].bg, rq[s].bank
              )].row
          );
        if (wq[s].valid)
          $display(
              "  stuck write %0d: rank %0d bg %0d bank %0d row %0d partial %0d",
              s,
              wq[s].rank,
              wq[s].bg,
              wq[s].bank,
              wq[s].row,
              wq[s].partial
          );
      end
      $display("  write mode %0d, jobs %0d%0d%0d, power %0b", write_mode, rh_job.active,
               rec_job.active, scrub_job.active, power_state);
    end
    if (completed != generated) fail($sformatf("%0d of %0d requests done", completed, generated));

    // A row-hit stream over bank groups takes every tCCD_S slot
    if (test.stream) begin
      $display("  stream: %0d column commands in %0d cycles", stream_cas, STREAM_WINDOW);
      if (stream_cas * int'(timing.ccd_s) < STREAM_WINDOW) begin
        fail($sformatf(
             "stream reached %0d column commands in %0d cycles, wanted %0d",
             stream_cas,
             STREAM_WINDOW,
             STREAM_WINDOW / int'(timing.ccd_s)
             ));
      end
    end

    // An ADR of an idle subchannel: the ranks leave self-refresh with no debt
    if (test.end_drain) run_drain(test.drains);
    traffic_on = 1'b0;

    // Let refresh run on idle ranks for a while; with power-down off they pull refreshes in
    repeat (2 * int'(timing.refi)) @(posedge clk);
    if (first_run_cycle < 0) fail("never started running");
    if (test.pd_idle == 0 && cfg.ref_pullin != '0) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (cr[r].debt > 1 - int'(cfg.ref_pullin)) begin
          fail($sformatf("idle rank %0d pulled in only to debt %0d", r, cr[r].debt));
        end
      end
    end
    if (test.pd_idle != 0 && power_downs == 0) fail("no rank ever entered power-down");
    if (test.rank0_only && test.pd_idle != 0) begin
      $display("  %0d cycles of a rank in power-down beside queued work of another rank", pd_kept);
      if (pd_kept < test.traffic_cycles / 10) begin
        fail($sformatf("only %0d cycles of power-down beside rank-0 traffic", pd_kept));
      end
    end
    $display("  %0d requester jobs, %0d pull-in REFs (%0d in the first %0d cycles), %0d PDEs",
             jobs_done, pullins, pullins_early, PULLIN_WATCH, power_downs);
    $display("  %0d row picks checked against the mask, %0d bank counter checks", mask_checks,
             counter_checks);
    $display("  %0d RDs exactly T_WTR_L after a WR, %0d precharges exactly T_WR after one",
             wtr_rd_exact, wr_pre_exact);
    $display("  %0d ACTs a cycle after an ACT of the other rank, %0d two cycles after one of their own",
             cross_rank_acts, same_rank_act_gaps);
    if (test.trigger_edge) begin
      $display("  %0d counted ACTs picked beside a counted ACT in the broadcast, trigger queue at its edge",
               edge_acts);
      if (edge_acts == 0) fail("no counted ACT picked beside a counted ACT in the broadcast");
    end
    if (test.act_ranks == 2 && cross_rank_acts == 0) begin
      fail("no ACTs of the two ranks in consecutive cycles");
    end
    if (test.act_ranks != 0 && same_rank_act_gaps == 0) fail("no ACTs of one rank two cycles apart");
    if (test.write_least != 0 && (wtr_rd_exact == 0 || wr_pre_exact == 0)) begin
      fail("no RD met T_WTR_L or no precharge met T_WR exactly");
    end
    active = 1'b0;
    if (errors == 0) begin
      passed++;
      $display("test %s passed: %0d requests in %0d cycles", test.name, completed, cycle);
    end else begin
      failed++;
      $display("test %s FAILED with %0d errors", test.name, errors);
    end
  endtask

  function automatic test_t make_test(input string name, input int unsigned seed, input int style,
                                      input bit samebank, input bit resume, input bit one_index,
                                      input int rd_rate, input int wr_rate, input int partial_rate,
                                      input int traffic_cycles);
    test_t t;
    t.name = name;
    t.seed = seed;
    t.timing_style = style;
    t.samebank = samebank;
    t.resume = resume;
    t.one_index = one_index;
    t.stream = 1'b0;
    t.rd_rate = rd_rate;
    t.wr_rate = wr_rate;
    t.partial_rate = partial_rate;
    t.traffic_cycles = traffic_cycles;
    t.aux_rate = 0;
    t.pd_idle = 0;
    t.drains = 0;
    t.gaps = 1'b0;
    t.early_writes = 1'b0;
    t.end_drain = 1'b0;
    t.split_ranks = 1'b0;
    t.act_spacing = 1'b0;
    t.rh_wait = 3;
    t.one_bank = 1'b0;
    t.urgent_pre_any = 1'b0;
    t.rcd_over_ras = 1'b0;
    t.watchdog = 64'd2000000;
    t.drain_bound = 0;
    t.caps = 0;
    t.rank0_only = 1'b0;
    t.row_floor = 1'b0;
    t.write_least = 0;
    t.act_ranks = 0;
    t.trigger_edge = 1'b0;
    return t;
  endfunction

  // Cycle watchdog
  initial begin
    wait (total_cycles > WATCHDOG_CYCLES);
    $display("watchdog: %0d cycles", total_cycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(0);
  end

  // Test list
  test_t tests[NUM_TESTS];
  string only_test;

  initial begin
    passed = 0;
    failed = 0;
    total_cycles = 0;
    active = 1'b0;
    rst_n = 1'b0;
    enable = 1'b0;
    phy_init_done = 1'b0;
    start_mode = START_INIT;
    awake_ranks = '0;
    timing = '0;
    cfg = '0;
    tests[0] = make_test("mixed_allbank", 32'h1234_5678, 0, 1'b0, 1'b0, 1'b0, 40, 30, 20, 20000);
    tests[1] = make_test("mixed_samebank", 32'h0bad_cafe, 0, 1'b1, 1'b0, 1'b0, 40, 30, 20, 20000);
    tests[2] = make_test("resume_allbank", 32'h2468_ace1, 0, 1'b0, 1'b1, 1'b0, 30, 40, 30, 20000);
    tests[3] = make_test("resume_samebank", 32'h1357_9bdf, 0, 1'b1, 1'b1, 1'b0, 30, 40, 30, 20000);
    tests[4] = make_test("tiny_timings", 32'h0000_00a5, 1, 1'b0, 1'b0, 1'b0, 60, 50, 20, 20000);
    tests[5] = make_test("tiny_samebank", 32'h0000_5a5a, 1, 1'b1, 1'b1, 1'b0, 60, 50, 20, 20000);
    tests[6] = make_test("wide_timings", 32'hdead_beef, 2, 1'b0, 1'b0, 1'b0, 40, 40, 20, 40000);
    tests[7] = make_test("wide_samebank", 32'hfeed_f00d, 2, 1'b1, 1'b0, 1'b0, 40, 40, 20, 40000);
    tests[8] = make_test("reads_only", 32'h3141_5926, 0, 1'b0, 1'b0, 1'b0, 80, 0, 0, 15000);
    tests[9] = make_test("partial_writes", 32'h2718_2818, 0, 1'b1, 1'b0, 1'b0, 10, 80, 90, 15000);
    tests[10] =
        make_test("r3_samebank_hot_index", 32'h0003_0001, 0, 1'b1, 1'b0, 1'b1, 100, 100, 10, 40000);
    tests[11] =
        make_test("r3_allbank_hot_index", 32'h0003_0002, 0, 1'b0, 1'b0, 1'b1, 100, 100, 10, 40000);
    tests[12] = make_test(
        "read_stream",
        32'h0005_7ea3,
        0,
        1'b0,
        1'b0,
        1'b0,
        100,
        0,
        0,
        STREAM_WARMUP + STREAM_WINDOW + 100
    );
    tests[12].stream = 1'b1;

    // Tracker, recovery and scrub against the host queues and refresh
    tests[13] = make_test("aux_allbank", 32'h0a0c_0001, 0, 1'b0, 1'b0, 1'b0, 40, 30, 20, 30000);
    tests[13].aux_rate = 20;
    tests[14] =
        make_test("aux_samebank_tiny", 32'h0a0c_0002, 1, 1'b1, 1'b0, 1'b0, 50, 40, 20, 20000);
    tests[14].aux_rate = 40;
    tests[15] = make_test("aux_wide", 32'h0a0c_0003, 2, 1'b0, 1'b0, 1'b0, 40, 40, 20, 40000);
    tests[15].aux_rate = 10;

    // ADR drains to self-refresh and back
    tests[16] =
        make_test("adr_drain_allbank", 32'h0ad2_0001, 0, 1'b0, 1'b0, 1'b0, 40, 40, 20, 30000);
    tests[16].aux_rate = 10;
    tests[16].drains = 3;
    tests[16].end_drain = 1'b1;
    tests[17] = make_test("adr_drain_samebank_resume", 32'h0ad2_0002, 0, 1'b1, 1'b1, 1'b0, 40, 40,
                          30, 20000);
    tests[17].aux_rate = 10;
    tests[17].drains = 2;
    tests[17].end_drain = 1'b1;

    // Power-down between bursts, with refresh and an ADR
    tests[18] = make_test("power_down", 32'h0bd0_0001, 0, 1'b0, 1'b0, 1'b0, 40, 30, 20, 40000);
    tests[18].gaps = 1'b1;
    tests[18].pd_idle = 17;
    tests[18].aux_rate = 5;
    tests[18].drains = 1;
    tests[19] = make_test("power_down_tiny", 32'h0bd0_0002, 1, 1'b1, 1'b0, 1'b0, 40, 30, 20, 30000);
    tests[19].gaps = 1'b1;
    tests[19].pd_idle = 1;
    tests[19].aux_rate = 5;
    tests[19].drains = 1;

    // No pull-in at start-up while writes wait
    tests[20] = make_test("pullin_start", 32'h0ef0_0001, 0, 1'b0, 1'b0, 1'b0, 30, 20, 10, 20000);
    tests[20].early_writes = 1'b1;
    tests[20].split_ranks = 1'b1;
    tests[13].rh_wait = 2100;

    // ACT spacing floor of the tracker with tRRD below two
    tests[21] = make_test("act_spacing", 32'h0aac_0001, 1, 1'b0, 1'b0, 1'b0, 80, 80, 10, 20000);
    tests[21].act_spacing = 1'b1;
    tests[21].aux_rate = 20;
    // Reads, partial writes and urgent RMW reads of one bank with tRCD above
    // tRAS, where two urgent requests could close each other's row
    tests[22] = make_test("rcd_over_ras_one_bank", 32'h0ecd_0001, 0, 1'b0, 1'b0, 1'b0, 50, 40, 70,
                          20000);
    tests[22].one_bank = 1'b1;
    tests[22].urgent_pre_any = 1'b1;
    tests[22].rcd_over_ras = 1'b1;
    tests[22].watchdog = 64'd400000;

    // A starved read and an aged write to one bank turn the direction every
    // cycle, with the reference timings and tRCD one above tRAS
    tests[23] = make_test("rcd_over_ras_turns", 32'h0ecd_0002, 0, 1'b0, 1'b0, 1'b0, 50, 40, 0,
                          20000);
    tests[23].one_bank = 1'b1;
    tests[23].urgent_pre_any = 1'b1;
    tests[23].rcd_over_ras = 1'b1;
    tests[23].caps = 1;
    tests[23].watchdog = 64'd400000;

    // ADR drains of one bank with reads held on its open row, and caps that
    // never let a write precharge past them
    tests[24] = make_test("drain_behind_read_hit", 32'h0ad2_0003, 0, 1'b0, 1'b0, 1'b0, 60, 40, 20,
                          20000);
    tests[24].one_bank = 1'b1;
    tests[24].drains = 6;
    tests[24].caps = 2;
    tests[24].drain_bound = 20000;

    // Requests to rank 0 only leave rank 1 in power-down
    tests[25] = make_test("power_down_rank0_only", 32'h0bd0_0003, 0, 1'b0, 1'b0, 1'b0, 30, 20, 20,
                          30000);
    tests[25].rank0_only = 1'b1;
    tests[25].pd_idle = 16;
    tests[25].gaps = 1'b1;

    // Row-started waits of 0, 1 and 2, with refresh, the requesters, power-down
    // and an ADR, where the mask alone keeps a bank's commands two cycles apart
    tests[26] = make_test("row_floor_allbank", 32'h0f10_0001, 0, 1'b0, 1'b0, 1'b0, 60, 50, 20,
                          30000);
    tests[26].row_floor = 1'b1;
    tests[26].aux_rate = 20;
    tests[26].gaps = 1'b1;
    tests[26].pd_idle = 3;
    tests[26].drains = 1;
    tests[27] = make_test("row_floor_samebank", 32'h0f10_0002, 0, 1'b1, 1'b1, 1'b0, 60, 50, 30,
                          30000);
    tests[27].row_floor = 1'b1;
    tests[27].aux_rate = 20;
    tests[27].drains = 1;
    tests[27].end_drain = 1'b1;
    tests[28] = make_test("row_floor_one_bank", 32'h0f10_0003, 0, 1'b0, 1'b0, 1'b0, 70, 60, 30,
                          20000);
    tests[28].row_floor = 1'b1;
    tests[28].one_bank = 1'b1;
    tests[28].aux_rate = 10;

    // A WR followed by a RD of its bank group and by a precharge of its bank,
    // with T_WTR_S, T_WTR_L and T_WR at the least that the enable allows
    tests[29] = make_test("write_least_one_bank", 32'h0f1c_0001, 0, 1'b0, 1'b0, 1'b0, 60, 60, 50,
                          20000);
    tests[29].write_least = 1;
    tests[29].one_bank = 1'b1;
    tests[29].urgent_pre_any = 1'b1;
    tests[30] = make_test("write_least_drawn", 32'h0f1c_0002, 0, 1'b1, 1'b0, 1'b0, 60, 60, 40,
                          30000);
    tests[30].write_least = 2;
    tests[30].aux_rate = 10;

    // ACTs as close as the timings allow. With traffic on both ranks the
    // ranks take ACTs in consecutive cycles, and with host traffic on rank 0
    // alone both queues and the requesters press ACTs of one rank, which
    // must stay two cycles apart.
    tests[31] = make_test("act_two_ranks", 32'h0aac_0002, 1, 1'b0, 1'b0, 1'b0, 90, 30, 10, 20000);
    tests[31].act_spacing = 1'b1;
    tests[31].act_ranks = 2;
    tests[31].aux_rate = 10;
    tests[32] = make_test("act_one_rank", 32'h0aac_0003, 1, 1'b1, 1'b0, 1'b0, 70, 60, 60, 20000);
    tests[32].act_spacing = 1'b1;
    tests[32].rank0_only = 1'b1;
    tests[32].act_ranks = 1;
    tests[32].aux_rate = 20;

    // ACTs of the two ranks in consecutive cycles while the tracker's trigger
    // queue holds two or three triggers
    tests[33] = make_test("act_two_ranks_trigger_edge", 32'h0aac_0004, 1, 1'b0, 1'b0, 1'b0, 90, 30,
                          10, 20000);
    tests[33].act_spacing = 1'b1;
    tests[33].act_ranks = 2;
    tests[33].aux_rate = 10;
    tests[33].trigger_edge = 1'b1;
    // Run one test alone when +test=NAME is given
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    for (int k = 0; k < NUM_TESTS; k++) begin
      test = tests[k];
      if (only_test != "" && only_test != test.name) continue;
      run_test();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(0);
    $finish;
  end

endmodule
