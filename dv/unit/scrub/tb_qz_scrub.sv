// Patrol-scrub unit testbench

module tb_qz_scrub;
  import qz_pkg::*;

  localparam int NUM_SUBCH = 2;
  localparam int NUM_RANKS = 2;
  localparam int unsigned SEED = 32'h5c2b_0b1e;
  localparam int MAX_REPORTS = 30;
  localparam int ROWS_PER_MIB = NUM_SUBCH == 2 ? 2 : 8;
  localparam int MAX_ROWS = 1 << ROW_W;

  typedef enum int {
    IDLE,
    WANT,
    OUT,
    WAIT
  } rank_state_e;

  // Walk position of one rank, column first
  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [COL_W-1:0]  col;
  } pos_t;

  // Scrub read on its way back
  typedef struct {
    int       rank;
    int       due;
    verdict_e verdict;
    bit       erasure;
  } ret_t;

  // DUT ports
  logic                                  clk;
  logic                                  rst_n;
  logic                                  enable;
  logic                                  drain;
  logic        [ SCRUB_INTERVAL_W-1:0]   interval;
  logic        [ SCRUB_INTERVAL_W-1:0]   interval_settled;
  logic        [  CAPACITY_UNIT_W-1:0]   capacity_mib;
  logic        [            CAP_W-1:0]   starve_cap;
  bank_state_t [     NUM_BANK_IDX-1:0]   bank_state;
  logic        [     NUM_BANK_IDX-1:0]   bank_has_hit;
  aux_row_t                              scrub_row;
  logic                                  scrub_row_take;
  aux_col_t                              scrub_col;
  logic                                  scrub_col_take;
  logic                                  dec_valid;
  dec_line_t                             dec_line;
  logic                                  iso_req_valid;
  logic                                  iso_req_ready;
  logic                                  iso_req_refused;
  iso_req_t                              iso_req;
  logic                                  iso_busy;
  line_bcast_t                           iso_done;
  mark_set_t                             mark_set;
  line_bcast_t                           blk;
  logic                                  pass;

  // Results
  int                                    passed;
  int                                    failed;
  int                                    reports;
  int unsigned                           rng_state;
  int                                    cycle;
  int                                    test_start;
  int                                    test_budget;
  string                                 test_name;

  // Stimulus knobs, in percent
  int                                    p_col_take;
  int                                    p_row_take;
  int                                    p_other_row;
  int                                    p_hit;
  int                                    p_uncorr;
  int                                    p_corr;
  int                                    p_erasure;
  int                                    p_poison;
  int                                    p_iso_ready;
  int                                    p_iso_refuse;
  int                                    p_stray_iso;
  int                                    p_mark;
  int                                    p_blk;
  int                                    lat_min;
  int                                    lat_max;
  bit                                    hit_all;
  bit                                    check_quick;

  // Scheduler stand-in: bank table now and in the last cycle
  logic        [     NUM_BANK_IDX-1:0]   tb_open;
  row_t                                  tb_row         [NUM_BANK_IDX];
  logic        [     NUM_BANK_IDX-1:0]   prev_open;
  row_t                                  prev_row       [NUM_BANK_IDX];
  logic        [     NUM_BANK_IDX-1:0]   prev_has_hit;
  row_issue_t                            other_cmd;
  bit                                    other_valid;
  int                                    blk_until;

  // Model of the scrubber
  pos_t                                  pos            [   NUM_RANKS];
  rank_state_e                           state          [   NUM_RANKS];
  bit                                    retried        [   NUM_RANKS];
  int                                    want_since     [   NUM_RANKS];
  int                                    count;
  int                                    round_start;
  bit                                    req_valid;
  dram_addr_t                            req_addr;
  bit                                    req_uncorr;
  int                                    req_owner;
  bit                                    refused_bit    [   NUM_RANKS];

  // Recovery stand-in: accepted and stray isolations run one at a time
  dram_addr_t                            iso_q          [           $];
  bit                                    iso_running;
  dram_addr_t                            iso_line;
  int                                    iso_end;
  bit                                    pass_due;
  ret_t                                  ret_q          [           $];
  verdict_e                              verdict_q      [           $];
  bit                                    erasure_q      [           $];

  // Events seen
  int                                    reads;
  int                                    rounds;
  int                                    passes;
  int                                    retries;
  int                                    requests;
  int                                    uncorr_requests;
  int                                    refused;
  int                                    engine_refused;
  int                                    accepted;
  int                                    line_releases;
  int                                    rank_releases;
  int                                    end_releases;
  int                                    stranded_releases;
  int                                    wraps          [   NUM_RANKS];
  int                                    starved_pres;
  int                                    quick_starts;

  qz_scrub #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_drain         (drain),
      .i_scrub_interval(interval),
      .i_capacity_mib  (capacity_mib),
      .i_starve_cap    (starve_cap),
      .i_bank_state    (bank_state),
      .i_bank_has_hit  (bank_has_hit),
      .o_scrub_row     (scrub_row),
      .i_scrub_row_take(scrub_row_take),
      .o_scrub_col     (scrub_col),
      .i_scrub_col_take(scrub_col_take),
      .i_dec_valid     (dec_valid),
      .i_dec_line      (dec_line),
      .i_iso_busy      (iso_busy),
      .o_iso_req_valid (iso_req_valid),
      .i_iso_req_ready (iso_req_ready),
      .i_iso_req_refused(iso_req_refused),
      .o_iso_req       (iso_req),
      .i_iso_done      (iso_done),
      .i_mark_set      (mark_set),
      .i_blk           (blk),
      .o_pass          (pass)
  );

  // The clock stops at the end, so the run ends on the summary line
  bit running = 1'b1;

  initial begin
    clk = 1'b0;
    while (running) #5 clk = !clk;
  end

  // ------------------------------------------------------------------
  // Helpers

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic int pick(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  function automatic void record(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        $display("MISMATCH cycle %0d [%s] %s", cycle, test_name, what);
        reports++;
      end
    end
  endfunction

  function automatic bank_idx_t bank_of(int rank, pos_t p);
    return {RANK_W'(rank), p.bg, p.bank};
  endfunction

  function automatic dram_addr_t line_of(int rank);
    dram_addr_t addr;
    addr.rank = RANK_W'(rank);
    addr.row  = pos[rank].row;
    addr.bg   = pos[rank].bg;
    addr.bank = pos[rank].bank;
    addr.col  = pos[rank].col;
    return addr;
  endfunction

  function automatic string addr_name(dram_addr_t addr);
    return $sformatf("r%0d/bg%0d/b%0d/row%0h/col%0h", addr.rank, addr.bg, addr.bank, addr.row,
                     addr.col);
  endfunction

  // Rows that the capacity covers in one subchannel and rank
  function automatic int row_limit();
    longint rows;
    rows = longint'(capacity_mib) * ROWS_PER_MIB;
    return rows > MAX_ROWS ? MAX_ROWS : int'(rows);
  endfunction

  function automatic bit scrub_stopped();
    return !enable || drain || interval_settled == 0;
  endfunction

  function automatic bit all_idle();
    for (int r = 0; r < NUM_RANKS; r++) if (state[r] != IDLE) return 1'b0;
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------
  // Model updates

  // Move a rank to its next line, wrapping below the capacity
  function automatic void advance(int rank);
    pos_t next;
    next = pos[rank] + 1'b1;
    if (pos[rank] == '1 || int'(next.row) >= row_limit()) begin
      next = '0;
      wraps[rank]++;
      if (rank == NUM_RANKS - 1) pass_due = 1'b1;
    end
    pos[rank]     = next;
    state[rank]   = IDLE;
    retried[rank] = 1'b0;
  endfunction

  // Ask for an isolation and wait until the engine takes the request; a
  // request that finds the register busy is refused at once. A wait decided
  // in the cycle of an event that would end it ends at once. A line read
  // uncorrectable twice asks with uncorr set.
  function automatic void ask_isolation(int rank, bit uncorr);
    bit line_end;
    bit again;
    bit busy;
    busy     = req_valid;
    line_end = iso_done.valid && iso_done.addr == line_of(rank);
    again    = line_end || (mark_set.valid && int'(mark_set.rank) == rank) || (iso_done.valid && busy);
    if (!busy) begin
      req_valid  = 1'b1;
      req_addr   = line_of(rank);
      req_uncorr = uncorr;
      req_owner  = rank;
      requests++;
      if (uncorr) uncorr_requests++;
    end else begin
      refused++;
    end
    if (again && line_end) begin
      advance(rank);
    end else if (again) begin
      state[rank]      = WANT;
      retried[rank]    = 1'b0;
      want_since[rank] = cycle;
    end else begin
      state[rank]       = WAIT;
      retried[rank]     = 1'b0;
      refused_bit[rank] = busy;
    end
  endfunction

  // End the waits of this cycle: the own line's end finishes the line, a
  // mark of the rank, any end once refused, or no isolation and no request
  // left read it again, and a taken request finishes it
  function automatic void model_waits(bit was_waiting[NUM_RANKS], bit stranded, bit taken,
                                      bit taken_refused, int owner);
    bit line_end;
    bit rank_mark;
    bit refuse_now;
    bit any_end;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!was_waiting[r]) continue;
      line_end   = iso_done.valid && iso_done.addr == line_of(r);
      rank_mark  = mark_set.valid && int'(mark_set.rank) == r;
      refuse_now = taken && taken_refused && owner == r;
      any_end    = iso_done.valid && (refused_bit[r] || refuse_now);
      if (line_end || rank_mark || any_end || stranded) begin
        if (line_end) line_releases++;
        else if (rank_mark) rank_releases++;
        else if (any_end) end_releases++;
        else stranded_releases++;
        refused_bit[r] = 1'b0;
        if (line_end) begin
          advance(r);
        end else begin
          state[r]      = WANT;
          retried[r]    = 1'b0;
          want_since[r] = cycle;
        end
      end else if (taken && !taken_refused && owner == r && !refused_bit[r]) begin
        advance(r);
      end else if (refused_bit[r] && scrub_stopped()) begin
        refused_bit[r] = 1'b0;
        state[r]       = IDLE;
      end else if (refuse_now) begin
        refused_bit[r] = 1'b1;
      end
    end
  endfunction

  function automatic void model_return(int rank, verdict_e verdict, bit erasure);
    record(state[rank] == OUT, $sformatf("scrub line of rank %0d with no read out", rank));
    if (scrub_stopped()) begin
      advance(rank);
      return;
    end
    case (verdict)
      VERDICT_CORRECTED: begin
        if (!erasure) ask_isolation(rank, 1'b0);
        else advance(rank);
      end
      VERDICT_UNCORR: begin
        if (!retried[rank]) begin
          retried[rank]    = 1'b1;
          state[rank]      = WANT;
          want_since[rank] = cycle;
          retries++;
        end else begin
          ask_isolation(rank, 1'b1);
        end
      end
      default: advance(rank);
    endcase
  endfunction

  // Stop or start rounds; idle is the state at the start of the cycle
  function automatic void model_interval(bit idle);
    if (scrub_stopped()) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (state[r] == WANT) begin
          if (retried[r]) advance(r);
          else state[r] = IDLE;
        end
      end
    end
    if (!enable || interval_settled == 0) begin
      count = 0;
    end else if (drain) begin
      // The counter holds
    end else if (count >= int'(interval_settled) - 1 && idle && row_limit() != 0) begin
      count       = 0;
      round_start = cycle;
      rounds++;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (int'(pos[r].row) >= row_limit()) pos[r] = '0;
        state[r]      = WANT;
        retried[r]    = 1'b0;
        want_since[r] = cycle;
      end
    end else if (count < int'(interval_settled) - 1) begin
      count++;
    end
  endfunction

  // ------------------------------------------------------------------
  // Checks of the outputs in the current cycle

  function automatic void check_outputs();
    int rank;
    bank_idx_t b;
    bit starved;

    if (scrub_stopped()) begin
      record(!scrub_row.valid && !scrub_col.valid, "scrub request while scrubbing is stopped");
    end

    if (scrub_col.valid) begin
      rank = int'(scrub_col.addr.rank);
      b    = bank_of(rank, pos[rank]);
      record(rank < NUM_RANKS && state[rank] == WANT, $sformatf(
             "RD request for rank %0d with no read wanted", rank));
      record(scrub_col.cmd == COL_RD && !scrub_col.raw, "scrub column request is not a plain RD");
      record(scrub_col.addr == line_of(rank), $sformatf(
             "RD request for %s, expected %s",
             addr_name(
                 scrub_col.addr
             ),
             addr_name(
                 line_of(rank)
             )
             ));
      record(prev_open[b] && prev_row[b] == pos[rank].row, $sformatf(
             "RD request for %s with its bank not open on the row", addr_name(scrub_col.addr)));
      record(!(blk.valid && blk.addr == scrub_col.addr), $sformatf(
             "RD request for blocked line %s", addr_name(scrub_col.addr)));
    end

    if (scrub_row.valid) begin
      rank = int'(scrub_row.addr.rank);
      b    = bank_of(rank, pos[rank]);
      record(rank < NUM_RANKS && state[rank] == WANT, $sformatf(
             "row request for rank %0d with no read wanted", rank));
      record(scrub_row.addr.bg == pos[rank].bg && scrub_row.addr.bank == pos[rank].bank,
             "row request for another bank than the scrub line's");
      if (scrub_row.cmd == ROW_ACT) begin
        record(!prev_open[b] && scrub_row.addr.row == pos[rank].row, $sformatf(
               "ACT request of row %0h with the bank open or the line in row %0h",
               scrub_row.addr.row,
               pos[rank].row
               ));
      end else begin
        record(scrub_row.cmd == ROW_PRE, "row request neither ACT nor PRE");
        record(prev_open[b] && prev_row[b] != pos[rank].row,
               "PRE request of a closed bank or of the line's own row");
        // Waiting counts from the cycle after the read was wanted
        starved = cycle - want_since[rank] > int'(starve_cap) + 1;
        record(!prev_has_hit[b] || starved, $sformatf(
               "PRE request over pending hits after %0d cycles, cap %0d",
               cycle - want_since[rank],
               starve_cap
               ));
        if (prev_has_hit[b]) starved_pres++;
      end
    end

    // A round with nothing in its way shows a request two cycles after its start
    if (check_quick && cycle == round_start + 2 && !scrub_stopped()) begin
      record(scrub_row.valid || scrub_col.valid, "no request two cycles after a round start");
      quick_starts++;
    end

    // Isolation request register and pass event
    record(iso_req_valid == req_valid, $sformatf(
           "isolation request valid %0d, expected %0d", iso_req_valid, req_valid));
    if (iso_req_valid && req_valid) begin
      record(iso_req.addr == req_addr && iso_req.src == ISO_SRC_SCRUB, $sformatf(
             "isolation request for %s source %0d, expected %s",
             addr_name(
                 iso_req.addr
             ),
             iso_req.src,
             addr_name(
                 req_addr
             )
             ));
      record(iso_req.uncorr == req_uncorr, $sformatf(
             "isolation request for %s with uncorr %0b, expected %0b",
             addr_name(
                 iso_req.addr
             ),
             iso_req.uncorr,
             req_uncorr
             ));
    end
    record(pass == pass_due, $sformatf("pass event %0d, expected %0d", pass, pass_due));
    if (pass) passes++;
    pass_due = 1'b0;
  endfunction

  // ------------------------------------------------------------------
  // Sample the cycle that ends at this edge

  function automatic void apply_row(row_issue_t cmd);
    bank_idx_t b;
    b = {cmd.rank, cmd.bg, cmd.bank};
    if (cmd.cmd == ROW_ACT) begin
      tb_open[b] = 1'b1;
      tb_row[b]  = cmd.row;
    end else begin
      tb_open[b] = 1'b0;
    end
  endfunction

  function automatic void schedule_return(int rank);
    ret_t ret;
    int roll;
    ret.rank = rank;
    ret.due  = cycle + pick(lat_min, lat_max);
    if (ret_q.size() > 0 && ret.due <= ret_q[$].due) ret.due = ret_q[$].due + 1;
    if (verdict_q.size() > 0) begin
      ret.verdict = verdict_q.pop_front();
      ret.erasure = erasure_q.pop_front();
    end else begin
      roll        = pick(0, 99);
      ret.erasure = chance(p_erasure);
      if (roll < p_uncorr) ret.verdict = VERDICT_UNCORR;
      else if (roll < p_uncorr + p_corr) ret.verdict = VERDICT_CORRECTED;
      else if (roll < p_uncorr + p_corr + p_poison) ret.verdict = VERDICT_POISON;
      else ret.verdict = VERDICT_CLEAN;
    end
    ret_q.push_back(ret);
  endfunction

  always @(posedge clk) begin
    bit idle;
    bit was_waiting[NUM_RANKS];
    bit stranded;
    bit taken;
    int owner;
    cycle++;
    if (rst_n) begin
      check_outputs();
      idle = all_idle();

      for (int b = 0; b < NUM_BANK_IDX; b++) begin
        prev_open[b] = tb_open[b];
        prev_row[b]  = tb_row[b];
      end
      prev_has_hit = bank_has_hit;

      if (scrub_col_take) begin
        state[int'(scrub_col.addr.rank)] = OUT;
        reads++;
        schedule_return(int'(scrub_col.addr.rank));
      end
      if (scrub_row_take) begin
        apply_row({scrub_row.cmd, scrub_row.addr.rank, scrub_row.addr.bg, scrub_row.addr.bank,
                   scrub_row.addr.row});
      end
      if (other_valid) apply_row(other_cmd);

      for (int r = 0; r < NUM_RANKS; r++) was_waiting[r] = state[r] == WAIT;
      stranded = !iso_busy && !req_valid;
      taken    = iso_req_valid && iso_req_ready && req_valid;
      owner    = req_owner;
      if (taken) begin
        req_valid = 1'b0;
        if (iso_req_refused) begin
          engine_refused++;
        end else begin
          accepted++;
          iso_q.push_back(iso_req.addr);
        end
      end
      if (dec_valid && dec_line.src == SRC_SCRUB) begin
        model_return(int'(dec_line.rank), dec_line.verdict, dec_line.erasure);
      end
      model_interval(idle);
      model_waits(was_waiting, stranded, taken, iso_req_refused, owner);
    end

    // Follow the scrubber's settled copy of the interval, which reads as off in reset
    interval_settled = rst_n ? interval : '0;
  end

  // ------------------------------------------------------------------
  // Drive the next cycle

  always @(negedge clk) begin
    scrub_row_take = 1'b0;
    scrub_col_take = 1'b0;
    dec_valid      = 1'b0;
    dec_line       = '0;
    other_valid    = 1'b0;
    if (rst_n) begin
      drive_banks();
      #1;
      drive_cycle();
    end
  end

  function automatic void drive_banks();
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      bank_state[b].open = tb_open[b];
      bank_state[b].row  = tb_row[b];
      bank_has_hit[b]    = hit_all || chance(p_hit);
    end

    // Isolations block the line that a rank walks, now and then
    if (blk.valid && cycle >= blk_until) begin
      blk = '0;
    end else if (!blk.valid && chance(p_blk)) begin
      blk.valid = 1'b1;
      blk.addr  = line_of(pick(0, NUM_RANKS - 1));
      blk_until = cycle + pick(1, 40);
    end
  endfunction

  function automatic void drive_cycle();
    bank_idx_t b;
    ret_t ret;

    // Scrub commands, refused on a blocked line as the scheduler does
    if (scrub_col.valid && chance(p_col_take)) begin
      b = {scrub_col.addr.rank, scrub_col.addr.bg, scrub_col.addr.bank};
      if (tb_open[b] && tb_row[b] == scrub_col.addr.row && !(blk.valid && blk.addr == scrub_col.addr))
      begin
        scrub_col_take = 1'b1;
      end
    end
    if (scrub_row.valid && chance(p_row_take)) begin
      b = {scrub_row.addr.rank, scrub_row.addr.bg, scrub_row.addr.bank};
      if ((scrub_row.cmd == ROW_ACT) != tb_open[b]) scrub_row_take = 1'b1;
    end

    // Row commands of other requesters on the banks the scrubber walks
    if (!scrub_row_take && chance(p_other_row)) begin
      other_cmd.rank = RANK_W'(pick(0, NUM_RANKS - 1));
      other_cmd.bg   = BG_W'(chance(50) ? pos[int'(other_cmd.rank)].bg : rnd());
      other_cmd.bank = BANK_W'(chance(50) ? pos[int'(other_cmd.rank)].bank : rnd());
      b              = {other_cmd.rank, other_cmd.bg, other_cmd.bank};
      other_cmd.cmd  = tb_open[b] ? ROW_PRE : ROW_ACT;
      other_cmd.row  = chance(50) ? pos[int'(other_cmd.rank)].row : ROW_W'(rnd());
      other_valid    = 1'b1;
    end

    // Scrub lines return in order, one a cycle
    if (ret_q.size() > 0 && ret_q[0].due <= cycle) begin
      ret              = ret_q.pop_front();
      dec_valid        = 1'b1;
      dec_line.src     = SRC_SCRUB;
      dec_line.rank    = RANK_W'(ret.rank);
      dec_line.verdict = ret.verdict;
      dec_line.erasure = ret.erasure;
      dec_line.data    = {16{rnd()}};
    end else if (chance(5)) begin
      // Lines of other owners pass by
      dec_valid        = 1'b1;
      dec_line.src     = chance(50) ? SRC_HOST : SRC_RMW;
      dec_line.rank    = RANK_W'(rnd());
      dec_line.verdict = verdict_e'(rnd());
    end

    drive_recovery();
  endfunction

  // Isolations end one at a time, now and then one of a line a rank walks,
  // and marks come from isolations of other lines
  function automatic void drive_recovery();
    iso_done        = '0;
    mark_set        = '0;
    iso_req_ready   = chance(p_iso_ready);
    iso_req_refused = iso_req_ready && chance(p_iso_refuse);
    if (chance(p_mark)) begin
      mark_set.valid = 1'b1;
      mark_set.rank  = RANK_W'(pick(0, NUM_RANKS - 1));
    end
    if (iso_running && cycle >= iso_end) begin
      iso_running    = 1'b0;
      iso_done.valid = 1'b1;
      iso_done.addr  = iso_line;
    end else if (!iso_running && iso_q.size() > 0) begin
      iso_line    = iso_q.pop_front();
      iso_running = 1'b1;
      iso_end     = cycle + pick(3, 40);
    end else if (!iso_running && chance(p_stray_iso)) begin
      iso_q.push_back(line_of(pick(0, NUM_RANKS - 1)));
    end
    iso_busy = iso_running || iso_q.size() > 0 || iso_done.valid;
  endfunction

  // ------------------------------------------------------------------
  // Test control

  task automatic set_defaults();
    p_col_take   = 80;
    p_row_take   = 80;
    p_other_row  = 5;
    p_hit        = 10;
    p_uncorr     = 5;
    p_corr       = 10;
    p_erasure    = 50;
    p_poison     = 3;
    p_iso_ready  = 60;
    p_iso_refuse = 10;
    p_stray_iso  = 1;
    p_mark       = 1;
    p_blk        = 1;
    lat_min      = 3;
    lat_max      = 20;
    hit_all      = 1'b0;
    check_quick  = 1'b0;
    enable       = 1'b1;
    drain        = 1'b0;
    interval     = 20;
    capacity_mib = 1;
    starve_cap   = 40;
  endtask

  task automatic begin_test(string name, int budget);
    test_name   = name;
    test_start  = cycle;
    test_budget = budget;
    $display("[%0d] %s", cycle, name);
  endtask

  function automatic void watchdog();
    if (cycle - test_start > test_budget) begin
      record(0, $sformatf("watchdog: %s ran past %0d cycles", test_name, test_budget));
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "scrub unit test hung");
    end
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) begin
      @(posedge clk);
      #2;
      watchdog();
    end
  endtask

  // Reset the design and the model together
  task automatic reset_all();
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    for (int r = 0; r < NUM_RANKS; r++) begin
      pos[r]     = '0;
      state[r]   = IDLE;
      retried[r] = 1'b0;
    end
    count       = 0;
    round_start = -10;
    req_valid   = 1'b0;
    pass_due    = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) refused_bit[r] = 1'b0;
    iso_q.delete();
    iso_running = 1'b0;
    ret_q.delete();
    verdict_q.delete();
    erasure_q.delete();
    tb_open = '0;
    for (int b = 0; b < NUM_BANK_IDX; b++) tb_row[b] = '0;
    blk   = '0;
    rst_n = 1'b1;
  endtask

  // Let every read of the current round end
  task automatic wait_round();
    wait_cycles(1);
    while (!all_idle()) wait_cycles(1);
  endtask

  task automatic push_verdict(verdict_e verdict, bit erasure);
    verdict_q.push_back(verdict);
    erasure_q.push_back(erasure);
  endtask

  // Walk two full passes of a capacity of 1 MiB
  task automatic run_walk();
    int target;
    begin_test("walk order and capacity wrap", 400000);
    set_defaults();
    interval     = 1;
    p_col_take   = 100;
    p_row_take   = 100;
    p_other_row  = 2;
    p_blk        = 0;
    p_uncorr     = 0;
    p_corr       = 0;
    p_poison     = 0;
    p_iso_ready  = 100;
    lat_min      = 2;
    lat_max      = 4;
    capacity_mib = 1;
    target       = passes + 2;
    while (passes < target) begin
      wait_cycles(1000);
      if (cycle % 20000 < 1000) begin
        $display("[%0d]   %0d reads, rank 0 at row %0h bg %0d bank %0d col %0h", cycle, reads,
                 pos[0].row, pos[0].bg, pos[0].bank, pos[0].col);
      end
    end
    record(wraps[0] >= 2 && wraps[NUM_RANKS-1] >= 2, "ranks did not wrap twice");
    $display("[%0d]   %0d passes after %0d reads", cycle, passes, reads);
  endtask

  // A larger capacity walks past the rows of 1 MiB
  task automatic run_capacity();
    int wraps_before;
    begin_test("capacity above 1 MiB and at the build maximum", 200000);
    reset_all();
    set_defaults();
    interval     = 1;
    p_col_take   = 100;
    p_row_take   = 100;
    p_other_row  = 0;
    p_blk        = 0;
    p_uncorr     = 0;
    p_corr       = 0;
    p_poison     = 0;
    lat_min      = 2;
    lat_max      = 3;
    capacity_mib = 20'hfffff;
    wraps_before = wraps[0];
    while (pos[0].row < 3) wait_cycles(100);
    record(wraps[0] == wraps_before, "rank 0 wrapped below the build maximum");
    wait_round();
    enable = 1'b0;
    wait_cycles(4);
    capacity_mib = 2;
    enable       = 1'b1;
    while (wraps[0] == wraps_before) wait_cycles(1);
    record(pos[0].row == 0 && pos[0].bg == 0 && pos[0].bank == 0, "rank 0 did not wrap below 4 rows");
    $display("[%0d]   wrapped at 4 rows with %0d reads", cycle, reads);
  endtask

  // One round per interval, and a late round when reads take longer
  task automatic run_interval();
    int rounds_before;
    int start;
    begin_test("interval", 20000);
    reset_all();
    set_defaults();
    interval    = 50;
    p_col_take  = 100;
    p_row_take  = 100;
    p_hit       = 0;
    p_blk       = 0;
    check_quick = 1'b1;
    lat_min    = 3;
    lat_max    = 8;
    wait_cycles(60);
    rounds_before = rounds;
    start         = cycle;
    wait_cycles(1000);
    record(rounds - rounds_before >= 19 && rounds - rounds_before <= 21, $sformatf(
           "%0d rounds in 1000 cycles at an interval of 50", rounds - rounds_before));

    // Slow reads push the next round out
    lat_min       = 60;
    lat_max       = 70;
    rounds_before = rounds;
    wait_cycles(1000);
    record(rounds - rounds_before < 18, $sformatf(
           "%0d rounds in 1000 cycles with reads slower than the interval",
           rounds - rounds_before
           ));
    $display("[%0d]   %0d rounds, %0d reads", cycle, rounds, reads);
  endtask

  // Retries and isolation requests after each verdict
  task automatic run_verdicts();
    begin_test("retry and isolation requests", 20000);
    reset_all();
    set_defaults();
    interval    = 10;
    p_blk       = 0;
    p_iso_ready = 100;
    push_verdict(VERDICT_UNCORR, 1'b0);
    push_verdict(VERDICT_CLEAN, 1'b0);
    push_verdict(VERDICT_UNCORR, 1'b0);
    push_verdict(VERDICT_UNCORR, 1'b0);
    push_verdict(VERDICT_CORRECTED, 1'b0);
    push_verdict(VERDICT_CORRECTED, 1'b1);
    push_verdict(VERDICT_POISON, 1'b0);
    push_verdict(VERDICT_UNCORR, 1'b1);
    push_verdict(VERDICT_CORRECTED, 1'b0);
    while (verdict_q.size() > 0) wait_cycles(1);
    wait_round();
    record(uncorr_requests > 0 && uncorr_requests < requests,
           "uncorrectable pair and correction did not ask with and without uncorr");

    // A request that finds the register taken waits for the next end
    p_iso_ready = 0;
    for (int i = 0; i < 4; i++) push_verdict(VERDICT_CORRECTED, 1'b0);
    while (verdict_q.size() > 0) wait_cycles(1);
    wait_cycles(20);
    record(refused > 0, "no isolation request found the register taken");
    p_iso_ready = 100;
    wait_round();
    wait_cycles(4);
    $display("[%0d]   %0d retries, %0d requests, %0d refused", cycle, retries, requests, refused);
  endtask

  // Drain mode and a disable stop scrub reads at every point of a read
  task automatic run_drain();
    begin_test("drain and disable", 40000);
    reset_all();
    set_defaults();
    interval = 8;
    p_uncorr = 20;
    p_corr   = 20;
    for (int i = 0; i < 200; i++) begin
      wait_cycles(pick(1, 30));
      if (chance(70)) drain = 1'b1;
      else enable = 1'b0;
      wait_cycles(pick(1, 40));
      drain  = 1'b0;
      enable = 1'b1;
    end
    $display("[%0d]   %0d reads, %0d retries, %0d requests", cycle, reads, retries, requests);
  endtask

  // A bank held open by hits is precharged only after the starvation cap
  task automatic run_starve();
    int start;
    begin_test("precharge over pending hits after the cap", 20000);
    reset_all();
    set_defaults();
    interval    = 200;
    hit_all     = 1'b1;
    p_other_row = 0;
    p_blk       = 0;
    for (int i = 0; i < 6; i++) begin
      // Open the bank of rank 0's line on another row
      wait_round();
      tb_open[bank_of(0, pos[0])] = 1'b1;
      tb_row[bank_of(0, pos[0])]  = pos[0].row + 16'd7;
      starve_cap                  = CAP_W'(pick(5, 60));
      start                       = starved_pres;
      while (state[0] == IDLE) wait_cycles(1);
      wait_cycles(int'(starve_cap) + 6);
      record(starved_pres > start || state[0] != WANT, $sformatf(
             "no PRE over pending hits within the cap of %0d", starve_cap));
    end
    hit_all = 1'b0;
  endtask

  task automatic run_random(int cycles);
    begin_test("random traffic", cycles + 5000);
    reset_all();
    set_defaults();
    capacity_mib = 20'h00001;
    for (int c = 0; c < cycles; c += 1000) begin
      interval    = pick(1, 40);
      p_col_take  = pick(20, 100);
      p_row_take  = pick(20, 100);
      p_other_row = pick(0, 20);
      p_hit       = pick(0, 60);
      p_iso_ready = pick(10, 100);
      p_blk       = pick(0, 5);
      starve_cap  = CAP_W'(pick(0, 100));
      wait_cycles(1000);
    end
    $display("[%0d]   %0d reads, %0d retries, %0d requests, %0d refused, %0d passes", cycle, reads,
             retries, requests, refused, passes);
  endtask

  initial begin
    passed    = 0;
    failed    = 0;
    reports   = 0;
    cycle     = 0;
    reads     = 0;
    rounds    = 0;
    passes    = 0;
    retries   = 0;
    requests  = 0;
    uncorr_requests = 0;
    refused   = 0;
    rng_state = SEED;
    if ($value$plusargs("seed=%d", rng_state)) begin
      if (rng_state == 0) rng_state = SEED;
    end
    for (int r = 0; r < NUM_RANKS; r++) wraps[r] = 0;
    starved_pres   = 0;
    quick_starts   = 0;
    rst_n          = 1'b0;
    scrub_row_take = 1'b0;
    scrub_col_take = 1'b0;
    dec_valid      = 1'b0;
    dec_line       = '0;
    iso_req_ready  = 1'b0;
    iso_req_refused = 1'b0;
    iso_done       = '0;
    mark_set       = '0;
    iso_busy       = 1'b0;
    blk            = '0;
    bank_state     = '0;
    bank_has_hit   = '0;
    other_valid    = 1'b0;
    test_name      = "reset";
    test_start     = 0;
    test_budget    = 1000;
    set_defaults();
    $display("scrub unit test, seed %08h", rng_state);

    reset_all();
    run_walk();
    run_capacity();
    run_interval();
    run_verdicts();
    run_drain();
    run_starve();
    run_random(30000);

    $display("%0d rounds, %0d reads, %0d passes, %0d quick starts, %0d starved PREs", rounds,
             reads, passes, quick_starts, starved_pres);
    $display("isolations: %0d accepted, %0d refused by the engine; releases: %0d own line, %0d rank mark, %0d any end, %0d stranded",
             accepted, engine_refused, line_releases, rank_releases, end_releases, stranded_releases);
    record(quick_starts > 0 && starved_pres > 0 && retries > 0 && refused > 0,
           "a scrub path was never taken");
    $display("%0d of %0d isolation requests with uncorr", uncorr_requests, requests);
    record(uncorr_requests > 0 && uncorr_requests < requests,
           "isolation requests were never both with and without uncorr");
    record(accepted > 0 && engine_refused > 0 && line_releases > 0 && rank_releases > 0
           && end_releases > 0, "a wait path was never taken");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "scrub unit test failed");
    end
    running = 1'b0;
  end

endmodule
