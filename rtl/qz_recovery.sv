// Recovery engine of one subchannel

module qz_recovery
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration. Only T_WL of the timing set is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_t                        i_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input dev_mark_t   [   NUM_RANKS-1:0] i_dev_mark,
    input logic                           i_drain,
    input bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,

    // Isolation requests, highest priority first
    input  logic     i_rmw_req_valid,
    input  iso_req_t i_rmw_req,
    output logic     o_rmw_req_ready,
    input  logic     i_host_req_valid,
    input  iso_req_t i_host_req,
    output logic     o_host_req_ready,
    input  logic     i_scrub_req_valid,
    input  iso_req_t i_scrub_req,
    output logic     o_scrub_req_ready,
    output logic     o_rmw_req_refused,
    output logic     o_host_req_refused,
    output logic     o_scrub_req_refused,

    // Scheduler
    output aux_row_t    o_rec_row,
    input  logic        i_rec_row_take,
    output aux_col_t    o_rec_col,
    input  logic        i_rec_col_take,
    output line_bcast_t o_rec_hold,

    // PHY interface
    output logic         o_wr_data_valid,
    output rec_wr_data_t o_wr_data,
    input  logic         i_dec_valid,
    // A decoded line's index, rank and device field are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_line_t    i_dec_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_raw_t    i_raw_line,

    // Queues and ADR
    output line_bcast_t o_blk,
    output line_bcast_t o_iso_done,
    output hard_bit_t   o_iso_bit,
    output logic        o_iso_busy,
    output logic        o_idle,

    // Registers and log
    output mark_set_t     o_mark_set,
    output logic          o_log_valid,
    output log_rec_t      o_log_rec,
    output subch_events_t o_events
);

  localparam int NUM_PORTS = 3;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int FAIL_COUNT_W = $clog2(NUM_DEVICES + 1);

  typedef enum logic [3:0] {
    STEP_IDLE     = 4'd0,
    STEP_BLOCK    = 4'd1,
    STEP_READ     = 4'd2,
    STEP_ZERO_WR  = 4'd3,
    STEP_ZERO_RD  = 4'd4,
    STEP_ONE_WR   = 4'd5,
    STEP_ONE_RD   = 4'd6,
    STEP_CLASSIFY = 4'd7,
    STEP_RESTORE  = 4'd8,
    STEP_RELEASE  = 4'd9
  } step_e;

  // Queued isolation, and whether the scrubber asked for it first
  typedef struct packed {
    dram_addr_t addr;
    logic       scrub;
  } iso_entry_t;

  // Requests
  logic        [   NUM_PORTS-1:0] req_valid;
  iso_req_t    [   NUM_PORTS-1:0] req;
  logic        [   NUM_PORTS-1:0] req_match;
  logic        [   NUM_PORTS-1:0] req_grant;
  logic        [   NUM_PORTS-1:0] req_ready;
  logic        [   NUM_PORTS-1:0] req_refused;
  logic                           grant_any;
  iso_entry_t                     grant_entry;
  logic                           grant_uncorr;
  logic                           grant_drained;
  logic                           run_merge;

  // Isolation queue
  iso_entry_t                     queue_r            [QUEUE_DEPTH];
  logic        [ QUEUE_DEPTH-1:0] queue_valid_r;
  logic        [ QUEUE_PTR_W-1:0] queue_head_r;
  logic        [ QUEUE_PTR_W-1:0] queue_tail_r;
  logic                           queue_empty;
  logic                           queue_full;
  logic                           queue_last;
  logic                           push;
  logic                           pop;

  // Step machine
  step_e                          step_r;
  step_e                          step_nxt;
  iso_entry_t                     run_r;
  logic        [    TIMING_W-1:0] wait_r;
  logic                           started_r;
  logic                           rd_wait_r;
  logic                           line_back;
  logic                           rank_marked;
  logic                           classify_second_r;
  iso_result_e                    result_r;
  iso_result_e                    result_nxt;
  logic                           restore_raw_r;
  logic                           restore_poison_r;
  logic                           restore_raw_nxt;
  logic                           restore_poison_nxt;
  logic        [    DEVICE_W-1:0] mark_device_r;
  logic        [    DEVICE_W-1:0] fail_device;
  logic        [FAIL_COUNT_W-1:0] fail_count;
  logic                           decide;
  logic                           decide_mark;
  logic                           decide_hard;

  // Step 2 verdict
  logic                           read_uncorr_r;

  // Commands
  logic                           cmd_step;
  logic                           wr_step;
  logic                           taken;
  bank_state_t                    line_bank;
  logic                           on_row;
  aux_row_t                       row_r;
  aux_col_t                       col_r;
  logic                           wr_take;

  // Data path
  logic        [ NUM_DEVICES-1:0] dev_fail;
  logic                           one_bit;
  logic        [    DEVICE_W-1:0] bit_device;
  logic        [  BEAT_IDX_W-1:0] bit_beat;
  logic        [  SYNDROME_W-1:0] bit_syndrome;
  logic                           bit_corrected;
  logic        [ NUM_DEVICES-1:0] corr_outside;
  logic        [ NUM_DEVICES-1:0] corr_alias;
  logic                           wr_busy;

  // Outputs
  logic                           mark_valid_r;
  logic                           log_valid_r;
  log_rec_t                       log_rec_r;
  logic                           log_start;
  logic                           log_class;
  logic                           log_restore;
  logic                           log_result;
  hard_bit_t                      iso_bit_r;
  logic                           release_hard;
  logic                           scrub_event_r;

  // Merge a request with the running or a queued isolation of its line, and
  // grant the queue to the first other request
  assign req_valid = {i_scrub_req_valid, i_host_req_valid, i_rmw_req_valid};
  assign req = {i_scrub_req, i_host_req, i_rmw_req};

  // The running line stops merging in its release cycle, because a read that
  // waits from then on would miss the end it was merged into.
  assign run_merge = step_r != STEP_IDLE && step_r != STEP_RELEASE;

  always_comb begin
    req_grant     = '0;
    grant_any     = 1'b0;
    grant_entry   = '0;
    grant_uncorr  = 1'b0;
    grant_drained = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      req_match[p] = run_merge && req[p].addr == run_r.addr;
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        req_match[p] |= queue_valid_r[q] && req[p].addr == queue_r[q].addr;
      end
      if (req_valid[p] && !req_match[p] && !grant_any) begin
        req_grant[p]      = 1'b1;
        grant_any         = 1'b1;
        grant_entry.addr  = req[p].addr;
        grant_entry.scrub = req[p].src == ISO_SRC_SCRUB;
        grant_uncorr      = req[p].uncorr;
        grant_drained     = req[p].src != ISO_SRC_RMW;
      end
    end
    req_ready = req_match | req_grant;
  end

  assign o_rmw_req_ready = req_ready[0];
  assign o_host_req_ready = req_ready[1];
  assign o_scrub_req_ready = req_ready[2];

  // Drop a granted request that finds the queue full, or one entry free and
  // uncorr clear. Host and scrub requests are dropped during a drain, which
  // the drain bound does not count. An entry freed by a pop in the same cycle
  // does not count as free.
  assign queue_empty = queue_valid_r == '0;
  assign queue_full = queue_valid_r == '1;
  assign queue_last = $countones(~queue_valid_r) == 1;
  assign push = grant_any && !queue_full && !(queue_last && !grant_uncorr) &&
      !(i_drain && grant_drained);

  // Tell each port when its taken request was neither queued nor merged
  assign req_refused = push ? '0 : req_grant;

  assign o_rmw_req_refused = req_refused[0];
  assign o_host_req_refused = req_refused[1];
  assign o_scrub_req_refused = req_refused[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
    end else begin
      if (push) begin
        queue_valid_r[queue_tail_r] <= 1'b1;
        queue_tail_r <= queue_tail_r + 1'b1;
      end
      if (pop) begin
        queue_valid_r[queue_head_r] <= 1'b0;
        queue_head_r <= queue_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[queue_tail_r] <= grant_entry;
    end
  end

  // Follow the step 2 and pattern reads
  assign line_back = i_dec_valid && i_dec_line.src == SRC_RECOVERY && rd_wait_r;

  always_comb begin
    rank_marked = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (run_r.addr.rank == RANK_W'(r)) begin
        rank_marked = i_dev_mark[r].valid;
      end
    end
  end

  // Count the failing devices of the pattern test
  always_comb begin
    fail_count  = '0;
    fail_device = '0;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      fail_count += FAIL_COUNT_W'(dev_fail[d]);
      if (dev_fail[d]) begin
        fail_device = DEVICE_W'(d);
      end
    end
  end

  // Classify in the second cycle of the step
  always_comb begin
    decide             = step_r == STEP_CLASSIFY && classify_second_r;
    result_nxt         = ISO_TRANSIENT;
    restore_raw_nxt    = 1'b0;
    restore_poison_nxt = read_uncorr_r;
    decide_mark        = 1'b0;
    decide_hard        = 1'b0;
    if (fail_count == '0) begin
      result_nxt = ISO_TRANSIENT;
    end else if (one_bit) begin
      result_nxt  = ISO_HARD_BIT;
      decide_hard = decide;
    end else if (fail_count == FAIL_COUNT_W'(1)) begin
      // Keep the raw line for erasure decoding, unless step 2 corrected a bit
      // of another device. An error that the failing lanes could also have
      // caused leaves no way to tell which data is right.
      restore_raw_nxt    = (dev_fail & corr_outside) == '0;
      restore_poison_nxt = (dev_fail & corr_alias) != '0;
      if (rank_marked) begin
        result_nxt = ISO_SKIPPED;
      end else begin
        result_nxt  = ISO_MARKED;
        decide_mark = decide;
      end
    end else begin
      result_nxt         = ISO_MULTI;
      restore_poison_nxt = 1'b1;
    end
  end

  // Step order
  always_comb begin
    step_nxt = step_r;
    pop      = 1'b0;
    case (step_r)
      STEP_IDLE: begin
        if (!queue_empty) begin
          pop      = 1'b1;
          step_nxt = STEP_BLOCK;
        end
      end
      STEP_BLOCK: begin
        if (wait_r == '0) begin
          step_nxt = STEP_READ;
        end
      end
      STEP_READ: begin
        if (line_back) begin
          if (i_dec_line.erasure || rank_marked || i_dec_line.verdict == VERDICT_CLEAN ||
              i_dec_line.verdict == VERDICT_POISON) begin
            step_nxt = STEP_RELEASE;
          end else begin
            step_nxt = STEP_ZERO_WR;
          end
        end
      end
      STEP_ZERO_WR: begin
        if (i_rec_col_take) begin
          step_nxt = STEP_ZERO_RD;
        end
      end
      STEP_ZERO_RD: begin
        if (line_back) begin
          step_nxt = STEP_ONE_WR;
        end
      end
      STEP_ONE_WR: begin
        if (i_rec_col_take) begin
          step_nxt = STEP_ONE_RD;
        end
      end
      STEP_ONE_RD: begin
        if (line_back) begin
          step_nxt = STEP_CLASSIFY;
        end
      end
      STEP_CLASSIFY: begin
        if (classify_second_r) begin
          step_nxt = STEP_RESTORE;
        end
      end
      STEP_RESTORE: begin
        if (i_rec_col_take) begin
          step_nxt = STEP_RELEASE;
        end
      end
      STEP_RELEASE: begin
        if (!queue_empty) begin
          pop      = 1'b1;
          step_nxt = STEP_BLOCK;
        end else begin
          step_nxt = STEP_IDLE;
        end
      end
      default: step_nxt = STEP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r            <= STEP_IDLE;
      started_r         <= 1'b0;
      rd_wait_r         <= 1'b0;
      classify_second_r <= 1'b0;
      wait_r            <= '0;
    end else begin
      step_r            <= step_nxt;
      started_r         <= pop;
      classify_second_r <= step_r == STEP_CLASSIFY && !classify_second_r;
      if (i_rec_col_take && o_rec_col.cmd == COL_RD) begin
        rd_wait_r <= 1'b1;
      end else if (line_back) begin
        rd_wait_r <= 1'b0;
      end
      if (pop) begin
        wait_r <= i_timing.wl;
      end else if (step_r == STEP_BLOCK && wait_r != '0) begin
        wait_r <= wait_r - 1'b1;
      end
    end
  end

  // Line of the isolation and its verdicts
  always_ff @(posedge i_clk) begin
    if (pop) begin
      run_r <= queue_r[queue_head_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r         <= ISO_CLEAN;
      restore_raw_r    <= 1'b0;
      restore_poison_r <= 1'b0;
    end else if (step_r == STEP_READ && line_back) begin
      result_r <= (i_dec_line.erasure || rank_marked) ? ISO_SKIPPED : ISO_CLEAN;
    end else if (decide) begin
      result_r         <= result_nxt;
      restore_raw_r    <= restore_raw_nxt;
      restore_poison_r <= restore_poison_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_READ && line_back) begin
      read_uncorr_r <= i_dec_line.verdict == VERDICT_UNCORR;
    end
    if (decide) begin
      mark_device_r <= fail_device;
    end
  end

  // Request the command of the step from the bank table, one cycle after
  // every take so that the table shows the command
  assign cmd_step = (step_r == STEP_READ || step_r == STEP_ZERO_WR || step_r == STEP_ZERO_RD ||
                     step_r == STEP_ONE_WR || step_r == STEP_ONE_RD ||
                     step_r == STEP_RESTORE) && !rd_wait_r;
  assign wr_step = step_r == STEP_ZERO_WR || step_r == STEP_ONE_WR || step_r == STEP_RESTORE;
  assign taken = i_rec_row_take || i_rec_col_take;
  assign line_bank = i_bank_state[{run_r.addr.rank, run_r.addr.bg, run_r.addr.bank}];
  assign on_row = line_bank.open && line_bank.row == run_r.addr.row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r.valid <= 1'b0;
      col_r.valid <= 1'b0;
    end else begin
      row_r.valid <= cmd_step && !taken && !on_row;
      col_r.valid <= cmd_step && !taken && on_row;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r.cmd  <= line_bank.open ? ROW_PRE : ROW_ACT;
    row_r.addr <= run_r.addr;
    col_r.cmd  <= wr_step ? COL_WR : COL_RD;
    col_r.raw  <= step_r != STEP_READ && !(step_r == STEP_RESTORE && !restore_raw_r);
    col_r.addr <= run_r.addr;
  end

  assign o_rec_row = row_r;
  assign o_rec_col = col_r;
  assign o_rec_hold.valid = step_r >= STEP_READ && step_r <= STEP_RESTORE;
  assign o_rec_hold.addr = run_r.addr;

  // Write data and pattern test
  assign wr_take = i_rec_col_take && o_rec_col.cmd == COL_WR;

  qz_recovery_data u_data (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_data          (i_dec_line.data),
      .i_single        (i_dec_line.verdict == VERDICT_CORRECTED && !i_dec_line.erasure),
      .i_err_beat      (i_dec_line.err_beat),
      .i_err_syndrome  (i_dec_line.err_syndrome),
      .i_raw_line      (i_raw_line),
      .i_save          (step_r == STEP_READ && line_back),
      .i_first_pattern (step_r == STEP_ZERO_RD && line_back),
      .i_second_pattern(step_r == STEP_ONE_RD && line_back),
      .o_dev_fail      (dev_fail),
      .o_one_bit       (one_bit),
      .o_bit_device    (bit_device),
      .o_bit_beat      (bit_beat),
      .o_bit_syndrome  (bit_syndrome),
      .o_bit_corrected (bit_corrected),
      .o_corr_outside  (corr_outside),
      .o_corr_alias    (corr_alias),
      .i_wr_take       (wr_take),
      .i_wr_pattern    (step_r != STEP_RESTORE),
      .i_wr_complement (step_r == STEP_ONE_WR),
      .i_wr_raw        (step_r == STEP_RESTORE && restore_raw_r),
      .i_wr_poison     (step_r == STEP_RESTORE && restore_poison_r),
      .o_wr_data_valid (o_wr_data_valid),
      .o_wr_data       (o_wr_data),
      .o_wr_busy       (wr_busy)
  );

  // One record per cycle: the start in the first cycle of the block, the mark
  // or hard bit when classified, the stored poison or scrub fix at the
  // restore take, and the result at the release
  assign log_start = started_r;
  assign log_class = decide_mark || decide_hard;
  assign log_restore = step_r == STEP_RESTORE && i_rec_col_take &&
      (restore_poison_r || (run_r.scrub && !restore_raw_r));
  assign log_result = step_r == STEP_RELEASE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else begin
      log_valid_r <= log_start || log_class || log_restore || log_result;
    end
  end

  always_ff @(posedge i_clk) begin
    log_rec_r      <= '0;
    log_rec_r.rank <= run_r.addr.rank;
    log_rec_r.row  <= run_r.addr.row;
    log_rec_r.bg   <= run_r.addr.bg;
    log_rec_r.bank <= run_r.addr.bank;
    log_rec_r.col  <= run_r.addr.col;
    if (log_start) begin
      log_rec_r.kind <= LOG_ISO_START;
    end else if (decide_mark) begin
      log_rec_r.kind   <= LOG_DEV_MARKED;
      log_rec_r.device <= fail_device;
    end else if (decide_hard) begin
      log_rec_r.kind     <= LOG_HARD_BIT;
      log_rec_r.device   <= bit_device;
      log_rec_r.beat     <= bit_beat;
      log_rec_r.syndrome <= bit_syndrome;
    end else if (log_restore) begin
      if (!run_r.scrub) begin
        log_rec_r.kind <= LOG_POISON_SET;
      end else if (restore_poison_r) begin
        log_rec_r.kind <= LOG_SCRUB_POISON;
      end else begin
        log_rec_r.kind <= LOG_SCRUB_FIX;
      end
    end else begin
      log_rec_r.kind   <= LOG_ISO_RESULT;
      log_rec_r.result <= result_r;
      if (result_r == ISO_MARKED) begin
        log_rec_r.device <= mark_device_r;
      end
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log_rec   = log_rec_r;

  // Mark and event pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r  <= 1'b0;
      scrub_event_r <= 1'b0;
    end else begin
      mark_valid_r  <= decide_mark;
      scrub_event_r <= log_restore && run_r.scrub;
    end
  end

  assign o_mark_set.valid  = mark_valid_r;
  assign o_mark_set.rank   = run_r.addr.rank;
  assign o_mark_set.device = mark_device_r;

  // Raise the hard-fault event with the end of the isolation
  always_comb begin
    o_events           = '0;
    o_events.iso_done  = step_r == STEP_RELEASE;
    o_events.hard_bit  = release_hard;
    o_events.scrub_fix = scrub_event_r;
  end

  assign release_hard = step_r == STEP_RELEASE && result_r == ISO_HARD_BIT;

  // Keep the hard bit for the release only when step 2 corrected that very
  // bit, because the queues release a correction at the bit given here
  always_ff @(posedge i_clk) begin
    if (decide) begin
      iso_bit_r <= decide_hard && bit_corrected ? '{beat: bit_beat, column: bit_syndrome} : '0;
    end
  end

  assign o_iso_bit = release_hard ? iso_bit_r : '0;

  // Block and end of the isolation
  assign o_blk.valid = step_r >= STEP_BLOCK && step_r <= STEP_RESTORE;
  assign o_blk.addr = run_r.addr;
  assign o_iso_done.valid = step_r == STEP_RELEASE;
  assign o_iso_done.addr = run_r.addr;
  assign o_iso_busy = step_r != STEP_IDLE || !queue_empty;
  assign o_idle = step_r == STEP_IDLE && queue_empty && !wr_busy;

`ifndef SYNTHESIS
  logic marked_r;
  logic queue_duplicate;
  iso_entry_t queue_prev_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pop) begin
      marked_r <= 1'b0;
    end else if (o_mark_set.valid) begin
      marked_r <= 1'b1;
    end
  end

  // Keep the queue of the previous cycle
  always_ff @(posedge i_clk) begin
    queue_prev_r       <= queue_r;
    queue_valid_prev_r <= i_rst_n ? queue_valid_r : '0;
  end

  // Find whether each request line of the previous cycle is now queued or
  // running, and whether the blocked line was queued in the previous cycle
  dram_addr_t [NUM_PORTS-1:0] req_addr_prev_r;
  logic [NUM_PORTS-1:0] prev_req_pending;
  logic blk_was_queued;
  int queue_used;

  assign queue_used = $countones(queue_valid_r);

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      req_addr_prev_r[p] <= req[p].addr;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      prev_req_pending[p] = step_r != STEP_IDLE && run_r.addr == req_addr_prev_r[p];
      for (int q = 0; q < QUEUE_DEPTH; q++) begin
        prev_req_pending[p] |= queue_valid_r[q] && queue_r[q].addr == req_addr_prev_r[p];
      end
    end
    blk_was_queued = 1'b0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      blk_was_queued |= queue_valid_prev_r[q] && queue_prev_r[q].addr == run_r.addr;
    end
  end

  // Find two queue entries of one line, or an entry of the running line
  always_comb begin
    queue_duplicate = 1'b0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      for (int other = q + 1; other < QUEUE_DEPTH; other++) begin
        queue_duplicate |= queue_valid_r[q] && queue_valid_r[other] &&
            queue_r[q].addr == queue_r[other].addr;
      end
      queue_duplicate |= queue_valid_r[q] && o_blk.valid && queue_r[q].addr == run_r.addr;
    end
  end

  a_queue_lines_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !queue_duplicate)
  else $error("isolation queue holds a line twice, or the line that runs");

  // A refused request leaves no isolation of its line behind, and a request
  // that is not refused is queued or merged
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_refused_not_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_refused[p] |=> !prev_req_pending[p])
    else $error("refused isolation request of port %0d queued", p);

    a_last_entry_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     req_grant[p] && !req_refused[p] && !req[p].uncorr |->
                     queue_used <= QUEUE_DEPTH - 2)
    else $error("request of port %0d without uncorr took the last free isolation entry", p);

    a_taken_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     req_valid[p] && req_ready[p] && !req_refused[p] |=> prev_req_pending[p])
    else $error("isolation request of port %0d taken and lost", p);
  end

  a_host_refused_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_drain && req_grant[1] |-> o_host_req_refused)
  else $error("host isolation request queued during a drain");

  a_start_of_queued_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      o_blk.valid
  ) |-> blk_was_queued)
  else $error("isolation started for a line that was not queued");

  a_one_outstanding_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken |-> !rd_wait_r)
  else $error("command taken while a read of the engine is outstanding");

  // Each implication has its own assertion, because Verilator ignores
  // disable iff on the and of two properties.
  a_row_take_of_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_row_take |-> o_rec_row.valid)
  else $error("row take without a request");

  a_col_take_of_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_col_take |-> o_rec_col.valid)
  else $error("column take without a request");

  // A request follows the bank table: a column command on the open row, an
  // ACT to a closed bank, a PRE to a bank open on another row
  a_col_request_on_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_rec_col.valid && line_bank == $past(
      line_bank
  ) |-> line_bank.open && line_bank.row == o_rec_col.addr.row)
  else $error("column request to a bank that is not open on its row");

  a_row_request_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_rec_row.valid && line_bank == $past(
      line_bank
  ) |-> (o_rec_row.cmd == ROW_ACT && !line_bank.open) ||
      (o_rec_row.cmd == ROW_PRE && line_bank.open && line_bank.row != o_rec_row.addr.row))
  else $error("row request that its bank does not need");

  a_request_under_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_row.valid || o_rec_col.valid |-> o_blk.valid && o_rec_hold.valid)
  else $error("command request outside the block or the hold");

  a_block_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk.valid |=> o_blk.valid && $stable(
      o_blk.addr
  ) || o_iso_done.valid)
  else $error("block dropped before the release");

  a_release_after_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_iso_done.valid |-> $past(
      o_blk.valid
  ))
  else $error("release without a block");

  a_one_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mark_set.valid |-> !marked_r)
  else $error("second mark in one isolation");

  a_no_mark_in_marked_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_mark_set.valid |-> !$past(
      rank_marked
  ))
  else $error("mark set in a rank that was already marked");

  a_row_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_rec_row.valid && !i_rec_row_take && line_bank == $past(
      line_bank
  ) |=> $stable(
      o_rec_row
  ))
  else $error("row request changed without a change of its bank");

  a_col_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_rec_col.valid && !i_rec_col_take && line_bank == $past(
      line_bank
  ) |=> $stable(
      o_rec_col
  ))
  else $error("column request changed without a change of its bank");

  a_write_data_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |-> ##2 o_wr_data_valid)
  else $error("write data not two cycles after the take");

  a_line_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dec_valid && i_dec_line.src == SRC_RECOVERY |-> rd_wait_r)
  else $error("recovery line without a read of the engine");

  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {log_start, log_class, log_restore, log_result}
  ))
  else $error("two records in one cycle");

  a_rmw_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rmw_req_valid && !o_rmw_req_ready |=> i_rmw_req_valid && $stable(
      i_rmw_req
  ))
  else $error("RMW isolation request changed before it was taken");

  a_host_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_host_req_valid && !o_host_req_ready |=> i_host_req_valid && $stable(
      i_host_req
  ))
  else $error("host isolation request changed before it was taken");

  a_scrub_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_scrub_req_valid && !o_scrub_req_ready |=> i_scrub_req_valid && $stable(
      i_scrub_req
  ))
  else $error("scrub isolation request changed before it was taken");

  a_rmw_request_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rmw_req_valid |-> i_rmw_req.src == ISO_SRC_RMW)
  else $error("RMW port request of another source");

  a_host_request_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_host_req_valid |-> i_host_req.src == ISO_SRC_HOST)
  else $error("host port request of another source");

  a_scrub_request_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_scrub_req_valid |-> i_scrub_req.src == ISO_SRC_SCRUB)
  else $error("scrub port request of another source");

  // Keep the step 2 correction and the logged hard bit of the isolation
  logic step2_single_r;
  logic [BEAT_IDX_W-1:0] step2_beat_r;
  logic [SYNDROME_W-1:0] step2_syndrome_r;
  hard_bit_t logged_bit_r;
  logic release_at_step2_bit;

  always_ff @(posedge i_clk) begin
    if (step_r == STEP_READ && line_back) begin
      step2_single_r   <= i_dec_line.verdict == VERDICT_CORRECTED && !i_dec_line.erasure;
      step2_beat_r     <= i_dec_line.err_beat;
      step2_syndrome_r <= i_dec_line.err_syndrome;
    end
    if (o_log_valid && o_log_rec.kind == LOG_HARD_BIT) begin
      logged_bit_r <= '{beat: o_log_rec.beat, column: o_log_rec.syndrome};
    end
  end

  assign release_at_step2_bit = step2_single_r && step2_beat_r == logged_bit_r.beat &&
      step2_syndrome_r == logged_bit_r.column;

  a_iso_bit_only_at_hard_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_iso_bit != '0 |-> release_hard)
  else $error("iso_bit driven outside the release of a hard single-bit fault");

  a_iso_bit_is_step2_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   release_hard |-> (o_iso_bit.column != '0) == release_at_step2_bit)
  else $error("iso_bit disagrees with the step 2 correction and the logged hard bit");

  a_iso_bit_of_logged_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_iso_bit.column != '0 |-> o_iso_bit == logged_bit_r)
  else $error("iso_bit differs from the logged hard single-bit fault");

  a_hard_event_at_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_events.hard_bit |-> o_events.iso_done)
  else $error("hard-fault event outside the release cycle");
`endif

endmodule
