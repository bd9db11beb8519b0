// Write-queue unit testbench

module tb_qz_wq;
  import qz_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0a11;
  localparam int MAX_REPORTS = 30;
  // Forward data returns one cycle after the request is accepted
  localparam int FWD_LATENCY = 1;
  // A BL16 burst holds the data bus for two cycles, so column commands and
  // returned lines are at least two cycles apart
  localparam int COL_GAP = 2;
  localparam int RET_GAP = 2;
  localparam int AGE_CAP = 400;
  localparam int NEVER = 32'h7fff_ffff;

  typedef logic [$bits(dram_addr_t)-1:0] line_key_t;

  typedef enum int {
    LIVE,
    ZOMBIE,
    GONE
  } entry_state_e;

  // Model of one write-queue entry
  class entry_c;
    int           id;
    dram_addr_t   addr;
    line_strb_t   strb;
    line_data_t   host;
    line_data_t   old;
    bit           filled;
    bit           rmw_poison;
    bit           issued;
    bit           rmw_out;
    bit           rmw_retry;
    bit           rmw_wait;
    bit           refused;
    bit           was_waiting;
    bit           verified;
    hard_bit_t    hard = '0;
    int           rewaits;
    int           fwd_pending;
    int           slot;
    int           alloc_cycle;
    entry_state_e state;
    line_data_t   ver_data    [$];
    bit           ver_poison  [$];

    function bit full();
      return &strb;
    endfunction

    function bit complete();
      return full() || filled;
    endfunction

    function line_data_t content();
      line_data_t line;
      for (int b = 0; b < LINE_BYTES; b++) begin
        line[b*8+:8] = strb[b] ? host[b*8+:8] : old[b*8+:8];
      end
      return line;
    endfunction

    function bit poison();
      return rmw_poison && !full();
    endfunction

    // Record the line as a forward may see it
    function void snapshot();
      if (complete()) begin
        ver_data.push_back(content());
        ver_poison.push_back(poison());
      end
    endfunction
  endclass

  // RMW read on its way back
  class rmw_ret_c;
    entry_c     entry;
    int         slot;
    int         due;
    bit         held;
    verdict_e   verdict;
    bit         erasure;
    hard_bit_t  corrected;
    line_data_t data;
  endclass

  // Read waiting for its forward
  class fwd_c;
    entry_c entry;
    int     tag;
    int     min_ver;
    int     max_ver;
    int     ready_at;
    int     due;
  endclass

  // WR data expected from the queue
  class wr_exp_c;
    int         due;
    line_data_t data;
    bit         poison;
    dram_addr_t addr;
  endclass

  // Directed line write
  class wr_req_c;
    dram_addr_t addr;
    line_strb_t strb;
    line_data_t data;
    int         earliest;
  endclass

  // DUT ports
  logic                           clk;
  logic                           rst_n;
  sched_cfg_t                     sched_cfg;
  logic                           wr_valid;
  logic                           wr_ready;
  wr_line_t                       wr_line;
  logic                           lookup_valid;
  dram_addr_t                     lookup_addr;
  logic                           lookup_hit;
  logic        [    WQ_IDX_W-1:0] lookup_slot;
  logic        [    WQ_DEPTH-1:0] fwd_ok;
  logic                           fwd_req_valid;
  logic                           fwd_req_ready;
  logic        [    WQ_IDX_W-1:0] fwd_req_slot;
  logic        [       TAG_W-1:0] fwd_req_tag;
  logic                           fwd_ret_valid;
  logic        [       TAG_W-1:0] fwd_ret_tag;
  logic                           fwd_ret_poison;
  line_data_t                     fwd_ret_data;
  bank_state_t [NUM_BANK_IDX-1:0] bank_state;
  logic        [NUM_BANK_IDX-1:0] can_act;
  logic        [NUM_BANK_IDX-1:0] can_pre;
  logic        [NUM_BANK_IDX-1:0] can_rd;
  logic        [NUM_BANK_IDX-1:0] can_wr;
  logic        [NUM_BANK_IDX-1:0] bank_has_hit;
  logic                           row_bcast_valid;
  row_issue_t                     row_bcast;
  logic                           write_mode;
  col_cand_t                      wr_col_cand;
  logic                           wr_col_take;
  col_cand_t                      rmw_col_cand;
  logic                           rmw_col_take;
  row_cand_t                      wq_row_cand;
  logic                           wq_row_take;
  logic                           wr_data_valid;
  wr_data_t                       wr_data;
  logic                           log_valid;
  log_rec_t                       log_rec;
  logic                           dec_valid;
  dec_line_t                      dec_line;
  logic        [ QUEUE_CNT_W-1:0] count;
  logic                           aged;
  logic        [NUM_BANK_IDX-1:0] hit_any;
  logic        [NUM_BANK_IDX-1:0] hit_multi;
  logic                           empty;
  logic                           iso_req_valid;
  logic                           iso_req_ready;
  logic                           iso_req_refused;
  iso_req_t                       iso_req;
  line_bcast_t                    iso_done;
  hard_bit_t                      iso_bit;
  mark_set_t                      mark_set;
  logic                           iso_busy;
  line_bcast_t                    blk;
  logic        [             1:0] rank_pending;

  // Results
  int                             passed;
  int                             failed;
  int                             reports;
  int unsigned                    rng_state;
  int                             cycle;
  int                             test_start;
  int                             test_budget;
  string                          test_name;

  // Stimulus knobs, in percent
  int                             p_write;
  int                             p_full;
  int                             p_lookup;
  int                             p_wr_take;
  int                             p_rmw_take;
  int                             p_row_take;
  int                             p_can;
  int                             p_other_row;
  int                             p_ap;
  int                             p_uncorr;
  int                             p_poison;
  int                             p_host_ret;
  int                             rmw_lat_min;
  int                             rmw_lat_max;
  int                             fwd_delay_max;
  bit                             tb_write_mode;
  bit                             hold_rmw;
  logic        [NUM_BANK_IDX-1:0] blocked_banks;
  int                             p_erasure;
  int                             p_iso_ready;
  int                             p_iso_refuse;
  int                             p_mark;
  int                             p_stray_iso;
  int                             iso_min;
  int                             iso_max;
  int                             p_iso_hard;
  bit                             iso_bit_fixed;
  hard_bit_t                      iso_bit_next;

  // Model state
  entry_c                         entries         [           $];
  entry_c                         open_of         [  line_key_t];
  entry_c                         newest_of       [  line_key_t];
  entry_c                         slot_owner      [    WQ_DEPTH];
  line_data_t                     dram_data       [  line_key_t];
  bit                             dram_poison     [  line_key_t];
  dram_addr_t                     pool            [           $];
  int                             next_id;

  rmw_ret_c                       ret_q           [           $];
  fwd_c                           fwd_wait_q      [           $];
  fwd_c                           fwd_exp_q       [           $];
  fwd_c                           fwd_cur;
  wr_exp_c                        wr_exp_q        [           $];
  wr_req_c                        wr_q            [           $];
  dram_addr_t                     lookup_q        [           $];
  int                             free_tags       [           $];
  rmw_ret_c                       ret_cur;

  // Isolation request register as the specification gives it
  bit                             req_valid;
  dram_addr_t                     req_addr;
  bit                             req_uncorr;
  entry_c                         req_owner;

  // Recovery stand-in: isolations run one at a time, each blocking its line
  dram_addr_t                     iso_q           [           $];
  bit                             iso_running;
  dram_addr_t                     iso_line;
  int                             iso_end;
  bit                             done_with_return;
  dram_addr_t                     done_with_return_addr;
  bit                             blk_prev;
  dram_addr_t                     blk_prev_addr;

  // Scheduler stand-in state; with bcast_delay the broadcast is the row
  // command picked in the cycle before, as the row issue register gives it
  logic        [NUM_BANK_IDX-1:0] tb_open;
  bit                             bcast_delay;
  bit                             row_pick_valid;
  row_issue_t                     row_pick;
  bit                             row_reg_valid;
  row_issue_t                     row_reg;
  bit                             wr_cand_prev;
  dram_addr_t                     wr_cand_prev_addr;
  bit                             rmw_cand_prev;
  dram_addr_t                     rmw_cand_prev_addr;
  int                             bcast_drops;
  int                             bcast_inserts;
  row_t                           tb_row          [NUM_BANK_IDX];
  logic        [NUM_BANK_IDX-1:0] hit_any_prev;
  int                             last_col;
  int                             last_ret;
  int                             ap_bank;
  int                             wr_takes;
  int                             rmw_takes;
  int                             fills;
  int                             forwards;
  int                             writes;
  int                             lookup_tag;
  bit                             old_prev;
  int                             age_cap;
  int                             age_cap_prev;

  // Isolation paths seen
  int                             iso_requests;
  int                             iso_waits;
  int                             iso_refused;
  int                             engine_refused;
  int                             iso_dones;
  int                             line_releases;
  int                             rank_releases;
  int                             end_releases;
  int                             stranded_releases;
  int                             verified_fills;
  int                             verified_poison;
  int                             verified_rewaits;
  int                             rewait_poison;
  int                             hard_forgets;
  int                             uncorr_requests;
  int                             erasure_fills;
  int                             done_races;
  int                             blocked_checks;
  int                             poison_records;
  dram_addr_t                     poison_record_addr;

  // Urgency seen on valid candidates, indexed by cause
  int                             wr_urgency_seen [           2];
  int                             rmw_urgency_seen[           2];
  int                             row_urgency_seen[           2] [2];
  bit                             wr_pending;

  qz_wq u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_sched_cfg      (sched_cfg),
      .i_wr_valid       (wr_valid),
      .o_wr_ready       (wr_ready),
      .i_wr_line        (wr_line),
      .i_lookup_valid   (lookup_valid),
      .i_lookup_addr    (lookup_addr),
      .o_lookup_hit     (lookup_hit),
      .o_lookup_slot    (lookup_slot),
      .o_fwd_ok         (fwd_ok),
      .i_fwd_req_valid  (fwd_req_valid),
      .o_fwd_req_ready  (fwd_req_ready),
      .i_fwd_req_slot   (fwd_req_slot),
      .i_fwd_req_tag    (fwd_req_tag),
      .o_fwd_ret_valid  (fwd_ret_valid),
      .o_fwd_ret_tag    (fwd_ret_tag),
      .o_fwd_ret_poison (fwd_ret_poison),
      .o_fwd_ret_data   (fwd_ret_data),
      .i_bank_state     (bank_state),
      .i_can_act        (can_act),
      .i_can_pre        (can_pre),
      .i_can_rd         (can_rd),
      .i_can_wr         (can_wr),
      .i_bank_has_hit   (bank_has_hit),
      .i_row_bcast_valid(row_bcast_valid),
      .i_row_bcast      (row_bcast),
      .i_write_mode     (write_mode),
      .o_wr_col_cand    (wr_col_cand),
      .i_wr_col_take    (wr_col_take),
      .o_rmw_col_cand   (rmw_col_cand),
      .i_rmw_col_take   (rmw_col_take),
      .o_wq_row_cand    (wq_row_cand),
      .i_wq_row_take    (wq_row_take),
      .o_wr_data_valid  (wr_data_valid),
      .o_wr_data        (wr_data),
      .o_log_valid      (log_valid),
      .o_log_rec        (log_rec),
      .i_dec_valid      (dec_valid),
      .i_dec_line       (dec_line),
      .o_count          (count),
      .o_aged           (aged),
      .o_hit_any        (hit_any),
      .o_hit_multi      (hit_multi),
      .o_empty          (empty),
      .o_rank_pending   (rank_pending),
      .i_iso_busy       (iso_busy),
      .o_iso_req_valid  (iso_req_valid),
      .i_iso_req_ready  (iso_req_ready),
      .i_iso_req_refused(iso_req_refused),
      .o_iso_req        (iso_req),
      .i_iso_done       (iso_done),
      .i_iso_bit        (iso_bit),
      .i_mark_set       (mark_set),
      .i_blk            (blk)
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

  function automatic line_data_t random_line();
    line_data_t line;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      line[w*32+:32] = rnd();
    end
    return line;
  endfunction

  // Beat and H column of a corrected bit; a column is never 0
  function automatic hard_bit_t random_bit();
    hard_bit_t bit_found;
    bit_found.beat   = BEAT_IDX_W'(rnd());
    bit_found.column = SYNDROME_W'(pick(1, (1 << SYNDROME_W) - 1));
    return bit_found;
  endfunction

  // A corrected bit for a verified read: its hard bit, a bit that shares
  // the beat or the column of it, or any bit
  function automatic hard_bit_t near_bit(hard_bit_t hard);
    hard_bit_t bit_found;
    int kind;
    kind = pick(0, 3);
    bit_found = hard;
    if (hard.column == '0 || kind == 3) begin
      bit_found = random_bit();
    end else if (kind == 1) begin
      while (bit_found.column == hard.column) bit_found.column = random_bit().column;
    end else if (kind == 2) begin
      while (bit_found.beat == hard.beat) bit_found.beat = BEAT_IDX_W'(rnd());
    end
    return bit_found;
  endfunction

  function automatic line_strb_t random_strb();
    line_strb_t strb;
    int kind;
    int first;
    int last;
    kind = pick(0, 99);
    if (kind < p_full) begin
      strb = '1;
    end else if (kind < p_full + (100 - p_full) / 3) begin
      strb = '0;
      strb[pick(0, LINE_BYTES-1)] = 1'b1;
    end else if (kind < p_full + 2 * (100 - p_full) / 3) begin
      first = pick(0, LINE_BYTES - 1);
      last  = pick(first, LINE_BYTES - 1);
      strb  = '0;
      for (int b = first; b <= last; b++) strb[b] = 1'b1;
    end else begin
      strb = {rnd(), rnd()};
    end
    return strb;
  endfunction

  function automatic bank_idx_t bank_of(dram_addr_t addr);
    return {addr.rank, addr.bg, addr.bank};
  endfunction

  function automatic string addr_name(dram_addr_t addr);
    return $sformatf("r%0d/bg%0d/b%0d/row%0h/col%0h", addr.rank, addr.bg, addr.bank, addr.row,
                     addr.col);
  endfunction

  function automatic dram_addr_t make_addr(int rank, int bg, int bank_num, int row, int col);
    dram_addr_t addr;
    addr.rank = RANK_W'(rank);
    addr.bg   = BG_W'(bg);
    addr.bank = BANK_W'(bank_num);
    addr.row  = ROW_W'(row);
    addr.col  = COL_W'(col);
    return addr;
  endfunction

  // Contents of a line that was never written
  function automatic line_data_t initial_line(line_key_t key);
    line_data_t line;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      line[w*32+:32] = 32'(key) * 32'h9e37_79b9 + 32'(w) * 32'h7f4a_7c15;
    end
    return line;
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

  // The wait count starts in the cycle after the write is taken, so an entry
  // written in cycle N counts as aged from cycle N + cap + 2
  function automatic bit entry_aged(entry_c entry);
    return cycle - entry.alloc_cycle > age_cap + 1;
  endfunction

  // Tie a model entry to the slot the design named for it
  function automatic void bind_slot(entry_c entry, int slot, string where);
    entry_c owner;
    if (entry.slot >= 0) begin
      record(entry.slot == slot, $sformatf(
             "%s names slot %0d for entry %0d of %s, held in slot %0d",
             where,
             slot,
             entry.id,
             addr_name(
                 entry.addr
             ),
             entry.slot
             ));
      return;
    end
    owner = slot_owner[slot];
    if (owner != null) begin
      record(owner.state != LIVE, $sformatf(
             "%s puts entry %0d of %s into slot %0d, still used by entry %0d of %s",
             where,
             entry.id,
             addr_name(
                 entry.addr
             ),
             slot,
             owner.id,
             addr_name(
                 owner.addr
             )
             ));
      owner.state = GONE;
    end
    slot_owner[slot] = entry;
    entry.slot = slot;
  endfunction

  function automatic void retire_check(entry_c entry);
    if (entry.state == LIVE && entry.issued && entry.fwd_pending == 0 && !entry.rmw_out) begin
      entry.state = ZOMBIE;
    end
  endfunction

  function automatic int live_count();
    int n;
    n = 0;
    foreach (entries[i]) if (entries[i].state == LIVE) n++;
    return n;
  endfunction

  function automatic int held_count();
    int n;
    n = 0;
    foreach (entries[i]) if (entries[i].state != GONE) n++;
    return n;
  endfunction

  function automatic void prune_entries();
    entry_c keep[$];
    foreach (entries[i]) if (entries[i].state != GONE) keep.push_back(entries[i]);
    entries = keep;
  endfunction

  // ------------------------------------------------------------------
  // Model updates for the events of one cycle

  function automatic void model_write(wr_line_t line);
    line_key_t key;
    entry_c entry;
    key = line.addr;
    writes++;
    if (open_of.exists(key)) begin
      entry = open_of[key];
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (line.strb[b]) entry.host[b*8+:8] = line.data[b*8+:8];
      end
      entry.strb |= line.strb;
    end else begin
      entry             = new();
      entry.id          = next_id++;
      entry.addr        = line.addr;
      entry.strb        = line.strb;
      entry.host        = line.data;
      entry.old         = '0;
      entry.slot        = -1;
      entry.state       = LIVE;
      entry.alloc_cycle = cycle;
      entries.push_back(entry);
      open_of[key]   = entry;
      newest_of[key] = entry;
    end
    entry.snapshot();
  endfunction

  function automatic void model_wr_take(col_cand_t cand);
    line_key_t key;
    entry_c entry;
    wr_exp_c wexp;
    key   = cand.addr;
    entry = open_of.exists(key) ? open_of[key] : null;
    if (entry == null) begin
      record(0, $sformatf("WR take of %s with no open entry", addr_name(cand.addr)));
      return;
    end
    wr_takes++;
    record(entry.complete(), $sformatf("WR of incomplete entry %0d", entry.id));
    entry.issued = 1'b1;
    open_of.delete(key);
    wexp        = new();
    wexp.due    = cycle + 2;
    wexp.data   = entry.content();
    wexp.poison = entry.poison();
    wexp.addr   = entry.addr;
    wr_exp_q.push_back(wexp);
    dram_data[key]   = wexp.data;
    dram_poison[key] = wexp.poison;
    retire_check(entry);
  endfunction

  function automatic void model_rmw_take(col_cand_t cand);
    line_key_t key;
    entry_c entry;
    rmw_ret_c ret;
    int due;
    key   = cand.addr;
    entry = open_of.exists(key) ? open_of[key] : null;
    if (entry == null) begin
      record(0, $sformatf("RMW take of %s with no open entry", addr_name(cand.addr)));
      return;
    end
    rmw_takes++;
    entry.rmw_out = 1'b1;
    ret           = new();
    ret.entry     = entry;
    ret.slot      = int'(cand.idx);
    ret.held      = hold_rmw;
    if (dram_poison.exists(key) && dram_poison[key]) begin
      ret.verdict = VERDICT_POISON;
    end else if (chance(p_uncorr)) begin
      ret.verdict = VERDICT_UNCORR;
    end else if (chance(p_poison)) begin
      ret.verdict = VERDICT_POISON;
    end else begin
      ret.verdict = chance(20) ? VERDICT_CORRECTED : VERDICT_CLEAN;
    end
    ret.erasure   = ret.verdict == VERDICT_CORRECTED && chance(p_erasure);
    ret.corrected = entry.verified ? near_bit(entry.hard) : random_bit();
    if (ret.verdict == VERDICT_UNCORR) begin
      ret.data = random_line();
    end else begin
      ret.data = dram_data.exists(key) ? dram_data[key] : initial_line(key);
    end
    due = cycle + pick(rmw_lat_min, rmw_lat_max);
    if (ret_q.size() > 0 && ret_q[$].due != NEVER && due < ret_q[$].due + RET_GAP) begin
      due = ret_q[$].due + RET_GAP;
    end
    ret.due = ret.held ? NEVER : due;
    ret_q.push_back(ret);
  endfunction

  // Ask for an isolation of the entry's line and wait; a request that finds
  // the register busy is refused at once. Starting a wait clears the
  // verification of an earlier one and its hard bit.
  function automatic void ask_isolation(entry_c entry, bit uncorr);
    entry.rmw_wait = 1'b1;
    entry.verified = 1'b0;
    entry.hard     = '0;
    iso_waits++;
    if (!req_valid) begin
      req_valid      = 1'b1;
      req_addr       = entry.addr;
      req_uncorr     = uncorr;
      req_owner      = entry;
      entry.refused  = 1'b0;
      iso_requests++;
      if (uncorr) uncorr_requests++;
    end else begin
      entry.refused = 1'b1;
      iso_refused++;
    end
  endfunction

  function automatic void fill_entry(entry_c entry, line_data_t data, bit poison);
    entry.old        = data;
    entry.filled     = 1'b1;
    entry.rmw_poison = poison;
    entry.snapshot();
  endfunction

  // An RMW line returns: drop it, read again, wait for an isolation, or fill
  function automatic void model_fill(rmw_ret_c ret);
    entry_c entry;
    entry = ret.entry;
    fills++;
    record(entry.rmw_out, $sformatf("RMW return for entry %0d with no read out", entry.id));
    entry.rmw_out = 1'b0;
    if (entry.full()) begin
      // A full entry no longer needs its old line
    end else begin
      case (ret.verdict)
        VERDICT_CLEAN: fill_entry(entry, ret.data, 1'b0);
        VERDICT_POISON: fill_entry(entry, ret.data, 1'b1);
        // A verified read is released only at the hard bit of its isolation,
        // and waits again at most twice; a third wait fills the entry poisoned
        VERDICT_CORRECTED: begin
          if (ret.erasure) begin
            fill_entry(entry, ret.data, 1'b0);
            erasure_fills++;
          end else if (entry.verified && entry.hard.column != '0 && ret.corrected == entry.hard) begin
            fill_entry(entry, ret.data, 1'b0);
            verified_fills++;
          end else if (entry.verified && entry.rewaits == 2) begin
            fill_entry(entry, ret.data, 1'b1);
            rewait_poison++;
          end else begin
            if (entry.verified) begin
              entry.rewaits++;
              verified_rewaits++;
            end
            ask_isolation(entry, 1'b0);
          end
        end
        default: begin
          if (!entry.rmw_retry) begin
            entry.rmw_retry = 1'b1;
          end else if (entry.verified) begin
            fill_entry(entry, ret.data, 1'b1);
            verified_poison++;
          end else begin
            ask_isolation(entry, 1'b1);
          end
        end
      endcase
    end
    retire_check(entry);
  endfunction

  // A waiting entry becomes a first read again at the end of its own line's
  // isolation, at a mark of its rank, at any end once refused, and when no
  // isolation and no request is left; only the own line's end verifies it
  function automatic void model_release(bit stranded);
    bit line_end;
    bit rank_mark;
    bit any_end;
    bit left;
    if (iso_done.valid) iso_dones++;
    foreach (entries[i]) begin
      if (entries[i].state == GONE || !entries[i].rmw_wait) continue;
      line_end  = iso_done.valid && entries[i].addr == iso_done.addr;
      rank_mark = mark_set.valid && entries[i].addr.rank == mark_set.rank;
      any_end   = iso_done.valid && entries[i].refused;
      left      = stranded && entries[i].was_waiting;
      if (!(line_end || rank_mark || any_end || left)) continue;
      if (line_end) line_releases++;
      else if (rank_mark) rank_releases++;
      else if (any_end) end_releases++;
      else stranded_releases++;
      entries[i].rmw_wait  = 1'b0;
      entries[i].rmw_retry = 1'b0;
      entries[i].refused   = 1'b0;
      if (line_end) begin
        entries[i].verified = 1'b1;
        entries[i].hard     = iso_bit;
      end
    end
  endfunction

  function automatic void model_lookup(dram_addr_t addr, bit hit, int slot, int tag);
    line_key_t key;
    entry_c newest;
    fwd_c fwd;
    key = addr;
    newest = newest_of.exists(key) ? newest_of[key] : null;
    if (newest != null && newest.state == GONE) newest = null;
    if (newest != null && newest.state == LIVE) begin
      record(hit, $sformatf("lookup of %s missed entry %0d", addr_name(addr), newest.id));
    end else if (newest == null) begin
      record(!hit, $sformatf("lookup of %s hit slot %0d with no entry", addr_name(addr), slot));
    end
    if (!hit) begin
      // The design has let a drained entry go
      if (newest != null && newest.state == ZOMBIE) newest.state = GONE;
      free_tags.push_back(tag);
      return;
    end
    if (newest == null) begin
      free_tags.push_back(tag);
      return;
    end
    if (newest.state == ZOMBIE) begin
      record(
          newest.slot == slot, $sformatf(
          "lookup of %s hit slot %0d, drained entry is in %0d", addr_name(addr), slot, newest.slot
          ));
      newest.state = LIVE;
    end else begin
      bind_slot(newest, slot, "lookup");
    end
    newest.fwd_pending++;
    fwd          = new();
    fwd.entry    = newest;
    fwd.tag      = tag;
    fwd.min_ver  = newest.complete() ? newest.ver_data.size() - 1 : newest.ver_data.size();
    fwd.ready_at = cycle + pick(1, fwd_delay_max);
    fwd_wait_q.push_back(fwd);
  endfunction

  function automatic void model_fwd_accept(fwd_c fwd);
    forwards++;
    fwd.entry.fwd_pending--;
    fwd.max_ver = fwd.entry.ver_data.size() - 1;
    fwd.due     = cycle + FWD_LATENCY;
    record(fwd.max_ver >= fwd.min_ver, $sformatf(
           "forward of entry %0d before it was complete", fwd.entry.id));
    fwd_exp_q.push_back(fwd);
    retire_check(fwd.entry);
  endfunction

  // ------------------------------------------------------------------
  // Checks of the design's outputs in the current cycle

  function automatic void check_outputs();
    entry_c entry;
    int lo;
    int hi;
    bank_idx_t b;
    int bank_hits[NUM_BANK_IDX];
    bit old_any;
    bit old_late;

    // Occupancy lies between the live entries and those not yet let go
    lo = live_count();
    hi = held_count();
    record(int'(count) >= lo && int'(count) <= hi, $sformatf(
           "occupancy %0d outside %0d..%0d", count, lo, hi));
    record(empty == (count == 0), "empty flag differs from the occupancy");

    // A rank is pending while a live entry names it, and idle once none is held
    for (int r = 0; r < 2; r++) begin
      int live_r;
      int held_r;
      live_r = 0;
      held_r = 0;
      foreach (entries[i]) begin
        if (int'(entries[i].addr.rank) != r) continue;
        if (entries[i].state == LIVE) live_r++;
        if (entries[i].state != GONE) held_r++;
      end
      if (live_r > 0) record(rank_pending[r], $sformatf("rank %0d not pending with %0d live entries", r, live_r));
      if (held_r == 0) record(!rank_pending[r], $sformatf("rank %0d pending with no entry", r));
    end

    // Per-bank hits: unissued entries whose row is open
    old_any  = 1'b0;
    old_late = 1'b0;
    for (int i = 0; i < NUM_BANK_IDX; i++) bank_hits[i] = 0;
    foreach (entries[i]) begin
      entry = entries[i];
      if (entry.state == GONE || entry.issued) continue;
      b = bank_of(entry.addr);
      if (tb_open[b] && tb_row[b] == entry.addr.row) bank_hits[b]++;
      if (cycle - entry.alloc_cycle > age_cap_prev + 3) old_late = 1'b1;
      if (cycle - entry.alloc_cycle > age_cap) old_any = 1'b1;
    end
    for (int i = 0; i < NUM_BANK_IDX; i++) begin
      record(
          hit_any[i] == (bank_hits[i] > 0) && hit_multi[i] == (bank_hits[i] > 1), $sformatf(
          "bank %0d hit flags %0d%0d with %0d row hits", i, hit_any[i], hit_multi[i], bank_hits[i]
          ));
    end
    // The flag is registered, so it follows the entries and the cap a cycle late
    record(!aged || old_prev, "aged with no entry past the write-age cap");
    old_prev = old_any;
    record(aged || !old_late, "not aged with an entry past the write-age cap");
    age_cap_prev = age_cap;

    // A forwardable slot belongs to a complete entry
    for (int s = 0; s < WQ_DEPTH; s++) begin
      if (fwd_ok[s] && slot_owner[s] != null && slot_owner[s].state != GONE) begin
        record(slot_owner[s].complete(), $sformatf(
               "slot %0d forwardable, entry %0d incomplete", s, slot_owner[s].id));
      end
    end

    // Urgency is formed anew in the cycle a candidate is shown, from the
    // entry's state at the start of that cycle, not at the pick a cycle
    // earlier. The model holds that state until it takes in this cycle's
    // events, so a lookup in cycle N makes the entry's candidates urgent from
    // cycle N + 1, and the last forward accepted in cycle N clears it from
    // cycle N + 1.
    if (wr_col_cand.valid) begin
      entry = open_of.exists(wr_col_cand.addr) ? open_of[wr_col_cand.addr] : null;
      if (entry == null) begin
        record(0, $sformatf("WR candidate %s has no open entry", addr_name(wr_col_cand.addr)));
      end else begin
        bind_slot(entry, int'(wr_col_cand.idx), "WR candidate");
        record(entry.complete(), $sformatf("WR candidate for incomplete entry %0d", entry.id));
        record(wr_col_cand.urgent == entry_aged(entry), $sformatf(
               "WR candidate urgency %0d after %0d cycles, cap %0d",
               wr_col_cand.urgent,
               cycle - entry.alloc_cycle,
               age_cap
               ));
        wr_urgency_seen[entry_aged(entry)]++;
      end
      b = bank_of(wr_col_cand.addr);
      if (tb_open[b]) begin
        record(tb_row[b] == wr_col_cand.addr.row, "WR candidate to a bank open on another row");
      end
    end

    if (rmw_col_cand.valid) begin
      entry = open_of.exists(rmw_col_cand.addr) ? open_of[rmw_col_cand.addr] : null;
      if (entry == null) begin
        record(0, $sformatf("RMW candidate %s has no open entry", addr_name(rmw_col_cand.addr)));
      end else begin
        bind_slot(entry, int'(rmw_col_cand.idx), "RMW candidate");
        record(!entry.complete() && !entry.rmw_out && !entry.rmw_wait, $sformatf(
               "RMW candidate for entry %0d that needs no read", entry.id));
        record(rmw_col_cand.urgent == (entry.fwd_pending != 0), $sformatf(
               "RMW candidate urgency %0d with %0d reads waiting",
               rmw_col_cand.urgent,
               entry.fwd_pending
               ));
        rmw_urgency_seen[entry.fwd_pending!=0]++;
      end
      b = bank_of(rmw_col_cand.addr);
      if (tb_open[b]) begin
        record(tb_row[b] == rmw_col_cand.addr.row, "RMW candidate to a bank open on another row");
      end
    end

    if (wq_row_cand.valid) begin
      entry = open_of.exists(wq_row_cand.addr) ? open_of[wq_row_cand.addr] : null;
      if (entry == null) begin
        record(0, $sformatf("row candidate %s has no open entry", addr_name(wq_row_cand.addr)));
      end else begin
        bind_slot(entry, int'(wq_row_cand.idx), "row candidate");
        if (!write_mode) begin
          record(!entry.complete() && !entry.rmw_out && !entry.rmw_wait, $sformatf(
                 "read-mode row candidate for entry %0d that needs no read", entry.id));
        end else begin
          record(entry.complete() || (!entry.rmw_out && !entry.rmw_wait), $sformatf(
                 "row candidate for entry %0d waiting on its read", entry.id));
        end

        // Expect urgency when the entry has aged or a read waits on it
        record(wq_row_cand.urgent == (entry_aged(entry) || entry.fwd_pending != 0), $sformatf(
               "row candidate urgency %0d, entry %0d, %0d cycles, cap %0d, %0d reads waiting",
               wq_row_cand.urgent,
               entry.id,
               cycle - entry.alloc_cycle,
               age_cap,
               entry.fwd_pending
               ));
        row_urgency_seen[entry_aged(entry)][entry.fwd_pending!=0]++;
      end
      record(wq_row_cand.cmd == ROW_ACT || wq_row_cand.cmd == ROW_PRE, "row candidate command");
    end

    // A column candidate is dropped while the broadcast closes or opens its bank
    record(!(wr_col_cand.valid && row_touches(row_bcast_valid, row_bcast, wr_col_cand.addr)),
           $sformatf("WR candidate %s offered with a row broadcast to its bank",
                     addr_name(wr_col_cand.addr)));
    record(!(rmw_col_cand.valid && row_touches(row_bcast_valid, row_bcast, rmw_col_cand.addr)),
           $sformatf("RMW candidate %s offered with a row broadcast to its bank",
                     addr_name(rmw_col_cand.addr)));
    if (wr_cand_prev && row_touches(row_bcast_valid, row_bcast, wr_cand_prev_addr)) bcast_drops++;
    if (rmw_cand_prev && row_touches(row_bcast_valid, row_bcast, rmw_cand_prev_addr)) bcast_drops++;

    // Isolation request register
    record(iso_req_valid == req_valid, $sformatf(
           "isolation request valid %0d, expected %0d", iso_req_valid, req_valid));
    if (iso_req_valid && req_valid) begin
      record(iso_req.addr == req_addr && iso_req.src == ISO_SRC_RMW, $sformatf(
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

    // A line blocked since the last cycle has no column candidate
    if (blk_prev && blk.valid && blk.addr == blk_prev_addr) begin
      blocked_checks++;
      record(!(wr_col_cand.valid && wr_col_cand.addr == blk.addr), $sformatf(
             "WR candidate for blocked line %s", addr_name(blk.addr)));
      record(!(rmw_col_cand.valid && rmw_col_cand.addr == blk.addr), $sformatf(
             "RMW candidate for blocked line %s", addr_name(blk.addr)));
    end
  endfunction

  function automatic void check_returns();
    fwd_c fwd;
    wr_exp_c wexp;
    bit match;
    bit poison;
    bit record_due;
    log_rec_t record_exp;
    dram_addr_t record_addr;

    // Forward data: one of the line's versions since the lookup
    if (fwd_exp_q.size() > 0 && fwd_exp_q[0].due < cycle) begin
      record(0, $sformatf("forward for tag %0d never returned", fwd_exp_q[0].tag));
      void'(fwd_exp_q.pop_front());
    end
    if (fwd_ret_valid) begin
      if (fwd_exp_q.size() == 0 || fwd_exp_q[0].due != cycle) begin
        record(0, $sformatf("unexpected forward return for tag %0d", fwd_ret_tag));
      end else begin
        fwd = fwd_exp_q.pop_front();
        record(int'(fwd_ret_tag) == fwd.tag, $sformatf(
               "forward tag %0d, expected %0d", fwd_ret_tag, fwd.tag));
        match  = 1'b0;
        poison = 1'b0;
        for (int v = fwd.min_ver; v <= fwd.max_ver && v < fwd.entry.ver_data.size(); v++) begin
          if (v >= 0 && fwd.entry.ver_data[v] == fwd_ret_data) begin
            match  = 1'b1;
            poison = fwd.entry.ver_poison[v];
          end
        end
        record(match, $sformatf(
               "forward of entry %0d (%s) returned a line it never held",
               fwd.entry.id,
               addr_name(
                   fwd.entry.addr
               )
               ));
        record(!match || poison == fwd_ret_poison, $sformatf(
               "forward of entry %0d poison %0d, expected %0d", fwd.entry.id, fwd_ret_poison, poison
               ));
        free_tags.push_back(fwd.tag);
      end
    end

    // WR data exactly two cycles after the take
    record_due = 1'b0;
    record_exp = '0;
    if (wr_exp_q.size() > 0 && wr_exp_q[0].due < cycle) begin
      record(0, "WR data never appeared");
      void'(wr_exp_q.pop_front());
    end
    if (wr_data_valid) begin
      if (wr_exp_q.size() == 0 || wr_exp_q[0].due != cycle) begin
        record(0, "WR data without a take two cycles earlier");
      end else begin
        wexp = wr_exp_q.pop_front();
        record(wr_data.data == wexp.data, $sformatf("WR data of %s differs", addr_name(wexp.addr)));
        record(wr_data.poison == wexp.poison, $sformatf(
               "WR poison of %s is %0d, expected %0d",
               addr_name(
                   wexp.addr
               ),
               wr_data.poison,
               wexp.poison
               ));
        record_due      = wexp.poison;
        record_exp.kind = LOG_POISON_SET;
        record_exp.rank = wexp.addr.rank;
        record_exp.row  = wexp.addr.row;
        record_exp.bg   = wexp.addr.bg;
        record_exp.bank = wexp.addr.bank;
        record_exp.col  = wexp.addr.col;
      end
    end

    // Every write of the poison signature gives one stored-poison record of its line
    record_addr = {log_rec.rank, log_rec.row, log_rec.bg, log_rec.bank, log_rec.col};
    if (log_valid) begin
      poison_records++;
      poison_record_addr = record_addr;
    end
    if (record_due) begin
      record(log_valid && log_rec === record_exp, $sformatf(
             "poisoned WR of %s: record valid %0d of kind %s for %s", addr_name(
                 wexp.addr
             ), log_valid, log_rec.kind.name(), addr_name(
                 record_addr
             )));
    end else if (log_valid) begin
      record(0, $sformatf("stored-poison record for %s without a poisoned WR", addr_name(
             record_addr)));
    end
  endfunction

  // Close the banks that a row command reaches
  function automatic void apply_row_cmd(row_issue_t cmd);
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      dram_addr_t addr;
      addr = {RANK_W'(b >> (BG_W + BANK_W)), ROW_W'(0), BG_W'(b >> BANK_W), BANK_W'(b), COL_W'(0)};
      if (cmd.rank != addr.rank) continue;
      case (cmd.cmd)
        ROW_ACT:
        if (cmd.bg == addr.bg && cmd.bank == addr.bank) begin
          tb_open[b] = 1'b1;
          tb_row[b]  = cmd.row;
        end
        ROW_PRE: if (cmd.bg == addr.bg && cmd.bank == addr.bank) tb_open[b] = 1'b0;
        ROW_PRESB, ROW_REFSB: if (cmd.bank == addr.bank) tb_open[b] = 1'b0;
        ROW_PREAB, ROW_REFAB: tb_open[b] = 1'b0;
        default: ;
      endcase
    end
  endfunction

  // ------------------------------------------------------------------
  // Sample the cycle that ends at this edge

  bit stranded;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      check_outputs();

      if (wq_row_take) begin
        if (wq_row_cand.cmd == ROW_PRE) begin
          record(!(tb_open[bank_of(wq_row_cand.addr)] && tb_row[bank_of(wq_row_cand.addr
                 )] == wq_row_cand.addr.row), "PRE candidate closes the row its entry needs");
        end
      end
      if (row_bcast_valid) apply_row_cmd(row_bcast);
      if (wr_valid && wr_ready && row_touches(row_bcast_valid, row_bcast, wr_line.addr)) begin
        bcast_inserts++;
      end
      if (wr_col_take) model_wr_take(wr_col_cand);
      if (rmw_col_take) model_rmw_take(rmw_col_cand);
      if (ap_bank >= 0) tb_open[ap_bank] = 1'b0;

      if (lookup_valid) model_lookup(lookup_addr, lookup_hit, int'(lookup_slot), lookup_tag);
      foreach (entries[i]) entries[i].was_waiting = entries[i].rmw_wait;
      stranded = !iso_busy && !req_valid;
      if (iso_req_valid && iso_req_ready && req_valid) begin
        req_valid = 1'b0;
        if (iso_req_refused) begin
          engine_refused++;
          if (req_owner.rmw_wait) req_owner.refused = 1'b1;
        end else begin
          iso_q.push_back(iso_req.addr);
        end
      end
      // A returned line is judged by the entry's strobes at the start of the cycle
      if (dec_valid && dec_line.src == SRC_RMW) model_fill(ret_cur);
      if (wr_valid && wr_ready) model_write(wr_line);
      model_release(stranded);

      // Forget the hard bit of every entry whose line is blocked
      if (blk.valid) begin
        foreach (entries[i]) begin
          if (entries[i].state != GONE && entries[i].addr == blk.addr && entries[i].hard.column != '0) begin
            entries[i].hard = '0;
            hard_forgets++;
          end
        end
      end
      if (fwd_req_valid && fwd_req_ready) model_fwd_accept(fwd_cur);

      check_returns();
      if (wr_valid && wr_ready) wr_pending = 1'b0;
      if (fwd_req_valid && fwd_req_ready) fwd_cur = null;
      hit_any_prev  = hit_any;
      row_reg_valid = row_pick_valid;
      row_reg       = row_pick;
      wr_cand_prev       = wr_col_cand.valid && !wr_col_take;
      wr_cand_prev_addr  = wr_col_cand.addr;
      rmw_cand_prev      = rmw_col_cand.valid && !rmw_col_take;
      rmw_cand_prev_addr = rmw_col_cand.addr;
      blk_prev      = blk.valid;
      blk_prev_addr = blk.addr;
      if (cycle % 64 == 0) prune_entries();
    end
  end

  // ------------------------------------------------------------------
  // Drive the next cycle

  function automatic bit row_touches(bit valid, row_issue_t cmd, dram_addr_t addr);
    if (!valid || cmd.rank != addr.rank) return 1'b0;
    case (cmd.cmd)
      ROW_PREAB, ROW_REFAB: return 1'b1;
      ROW_PRESB, ROW_REFSB: return cmd.bank == addr.bank;
      ROW_ACT, ROW_PRE: return cmd.bg == addr.bg && cmd.bank == addr.bank;
      default: return 1'b0;
    endcase
  endfunction

  // A column command waits for a row command to its bank in this cycle, and
  // for the registered one, which the scheduler masks
  function automatic bit col_conflict(dram_addr_t addr);
    return row_touches(row_pick_valid, row_pick, addr) || row_touches(row_bcast_valid, row_bcast, addr);
  endfunction

  // Mask every row command to the rank of the registered command
  function automatic bit row_masked(dram_addr_t addr);
    return bcast_delay && row_reg_valid && row_reg.rank == addr.rank;
  endfunction

  function automatic bit col_ok(col_cand_t cand, logic [NUM_BANK_IDX-1:0] can);
    bank_idx_t b;
    b = bank_of(cand.addr);
    return can[b] && tb_open[b] && tb_row[b] == cand.addr.row && !col_conflict(cand.addr)
        && !(blk.valid && blk.addr == cand.addr);
  endfunction

  // A row command of another requester: read-queue ACT or PRE, or refresh
  function automatic void other_row_cmd();
    dram_addr_t addr;
    bank_idx_t b;
    int kind;
    bit closed;
    addr = pool[pick(0, pool.size() - 1)];
    b    = bank_of(addr);
    kind = pick(0, 9);
    if (row_masked(addr)) return;
    row_pick.rank = addr.rank;
    row_pick.bg   = addr.bg;
    row_pick.bank = addr.bank;
    row_pick.row  = chance(50) ? addr.row : ROW_W'(rnd());
    if (kind < 4) begin
      if (!can_act[b]) return;
      row_pick.cmd = ROW_ACT;
    end else if (kind < 7) begin
      if (!can_pre[b]) return;
      row_pick.cmd = ROW_PRE;
    end else if (kind == 7) begin
      row_pick.cmd = ROW_PREAB;
    end else if (kind == 8) begin
      row_pick.cmd = ROW_PRESB;
    end else begin
      closed = 1'b1;
      for (int i = 0; i < NUM_BANK_IDX; i++) begin
        if ((i >> (BG_W + BANK_W)) == int'(addr.rank) && tb_open[i]) closed = 1'b0;
      end
      if (!closed) return;
      row_pick.cmd = ROW_REFAB;
    end
    row_pick_valid = 1'b1;
  endfunction

  always @(negedge clk) begin
    wr_col_take     = 1'b0;
    rmw_col_take    = 1'b0;
    wq_row_take     = 1'b0;
    row_bcast_valid = bcast_delay && rst_n ? row_reg_valid : 1'b0;
    row_bcast       = bcast_delay && rst_n ? row_reg : '0;
    row_pick_valid  = 1'b0;
    row_pick        = '0;
    lookup_valid    = 1'b0;
    dec_valid       = 1'b0;
    ap_bank         = -1;
    iso_done        = '0;
    iso_bit         = random_bit();
    mark_set        = '0;
    if (!rst_n) begin
      wr_valid      = 1'b0;
      fwd_req_valid = 1'b0;
      wr_pending    = 1'b0;
    end else begin
      // Let the candidates settle on this cycle's bank table and direction
      drive_banks();
      #1;
      drive_cycle();
    end
  end

  function automatic void drive_banks();
    for (int i = 0; i < NUM_BANK_IDX; i++) begin
      bank_state[i].open = tb_open[i];
      bank_state[i].row  = tb_row[i];
      can_act[i]         = !tb_open[i] && !blocked_banks[i] && chance(p_can);
      can_pre[i]         = tb_open[i] && !blocked_banks[i] && chance(p_can);
      can_rd[i]          = tb_open[i] && !blocked_banks[i] && chance(p_can);
      can_wr[i]          = tb_open[i] && !blocked_banks[i] && chance(p_can);
      bank_has_hit[i]    = hit_any_prev[i] || chance(2);
    end
    write_mode = tb_write_mode;
  endfunction

  function automatic void drive_cycle();
    bank_idx_t b;
    wr_req_c req;
    fwd_c fwd;

    // Row command: the queue's candidate, or another requester's
    if (wq_row_cand.valid && chance(p_row_take)) begin
      b = bank_of(wq_row_cand.addr);
      if (((wq_row_cand.cmd == ROW_ACT && can_act[b]) || (wq_row_cand.cmd == ROW_PRE && can_pre[b]))
          && !row_masked(wq_row_cand.addr)) begin
        wq_row_take    = 1'b1;
        row_pick_valid = 1'b1;
        row_pick.cmd   = wq_row_cand.cmd;
        row_pick.rank  = wq_row_cand.addr.rank;
        row_pick.bg    = wq_row_cand.addr.bg;
        row_pick.bank  = wq_row_cand.addr.bank;
        row_pick.row   = wq_row_cand.addr.row;
      end
    end
    if (!row_pick_valid && chance(p_other_row)) other_row_cmd();
    if (!bcast_delay) begin
      row_bcast_valid = row_pick_valid;
      row_bcast       = row_pick;
    end

    // Column command
    if (cycle - last_col >= COL_GAP) begin
      if (write_mode && wr_col_cand.valid && chance(p_wr_take) && col_ok(wr_col_cand, can_wr)) begin
        wr_col_take = 1'b1;
        last_col    = cycle;
        if (chance(p_ap)) ap_bank = int'(bank_of(wr_col_cand.addr));
      end else if (rmw_col_cand.valid && chance(p_rmw_take) && col_ok(rmw_col_cand, can_rd)) begin
        rmw_col_take = 1'b1;
        last_col     = cycle;
        if (chance(p_ap)) ap_bank = int'(bank_of(rmw_col_cand.addr));
      end
    end

    // Returned lines: RMW data in order, and host lines the queue must ignore
    ret_cur = null;
    if (cycle - last_ret >= RET_GAP) begin
      if (ret_q.size() > 0 && !ret_q[0].held && ret_q[0].due <= cycle) begin
        ret_cur           = ret_q.pop_front();
        dec_valid         = 1'b1;
        dec_line          = '0;
        dec_line.src      = SRC_RMW;
        dec_line.idx      = WQ_IDX_W'(ret_cur.slot);
        dec_line.verdict  = ret_cur.verdict;
        dec_line.erasure  = ret_cur.erasure;
        dec_line.rank     = ret_cur.entry.addr.rank;
        dec_line.err_beat = ret_cur.corrected.beat;
        dec_line.err_syndrome = ret_cur.corrected.column;
        dec_line.data     = ret_cur.data;
        last_ret          = cycle;
        if (done_with_return) begin
          done_with_return = 1'b0;
          iso_done.valid   = 1'b1;
          iso_done.addr    = done_with_return_addr;
          iso_bit          = end_bit();
          done_races++;
        end
      end else if (chance(p_host_ret)) begin
        dec_valid        = 1'b1;
        dec_line         = '0;
        dec_line.src     = chance(50) ? SRC_HOST : SRC_SCRUB;
        dec_line.idx     = WQ_IDX_W'(rnd());
        dec_line.verdict = verdict_e'(rnd());
        dec_line.erasure = chance(50);
        dec_line.data    = random_line();
        last_ret         = cycle;
      end
    end

    // Line writes, held until accepted
    if (!wr_pending) begin
      wr_valid = 1'b0;
      if (wr_q.size() > 0) begin
        if (wr_q[0].earliest <= cycle) begin
          req                = wr_q.pop_front();
          wr_valid           = 1'b1;
          wr_line.addr       = req.addr;
          wr_line.persistent = 1'b0;
          wr_line.strb       = req.strb;
          wr_line.data       = req.data;
        end
      end else if (pool.size() > 0 && chance(p_write)) begin
        wr_valid           = 1'b1;
        wr_line.addr       = pool[pick(0, pool.size()-1)];
        wr_line.persistent = chance(50);
        wr_line.strb       = random_strb();
        wr_line.data       = random_line();
      end
      wr_pending = wr_valid;
    end

    // Read-queue insertions look the line up
    if (free_tags.size() > 0) begin
      if (lookup_q.size() > 0) begin
        lookup_valid = 1'b1;
        lookup_addr  = lookup_q.pop_front();
      end else if (pool.size() > 0 && chance(p_lookup)) begin
        lookup_valid = 1'b1;
        lookup_addr  = pool[pick(0, pool.size()-1)];
      end
      if (lookup_valid) lookup_tag = free_tags.pop_front();
    end

    // Forward requests, held until accepted
    if (fwd_cur == null) begin
      fwd_req_valid = 1'b0;
      for (int i = 0; i < fwd_wait_q.size(); i++) begin
        fwd = fwd_wait_q[i];
        if (fwd.entry.slot >= 0 && fwd_ok[fwd.entry.slot] && fwd.ready_at <= cycle) begin
          fwd_cur = fwd;
          fwd_wait_q.delete(i);
          fwd_req_valid = 1'b1;
          fwd_req_slot  = WQ_IDX_W'(fwd.entry.slot);
          fwd_req_tag   = TAG_W'(fwd.tag);
          break;
        end
      end
    end

    drive_recovery();
    iso_busy = iso_running || iso_q.size() > 0 || iso_done.valid;
  endfunction

  // Hard bit of an ending isolation: the one a test set, or a hard
  // single-bit fault at random, or none
  function automatic hard_bit_t end_bit();
    hard_bit_t bit_found;
    if (iso_bit_fixed) return iso_bit_next;
    bit_found = random_bit();
    if (!chance(p_iso_hard)) bit_found.column = '0;
    return bit_found;
  endfunction

  // Isolations: block the line, hold it, then release it with the end broadcast
  function automatic void drive_recovery();
    iso_req_ready   = chance(p_iso_ready);
    iso_req_refused = iso_req_ready && chance(p_iso_refuse);
    if (chance(p_mark)) begin
      mark_set.valid = 1'b1;
      mark_set.rank  = RANK_W'(rnd());
    end
    if (iso_done.valid) return;
    if (iso_running) begin
      if (cycle >= iso_end) begin
        iso_running    = 1'b0;
        blk            = '0;
        iso_done.valid = 1'b1;
        iso_done.addr  = iso_line;
        iso_bit        = end_bit();
      end
    end else if (iso_q.size() > 0) begin
      iso_line    = iso_q.pop_front();
      iso_running = 1'b1;
      iso_end     = cycle + pick(iso_min, iso_max);
      blk.valid   = 1'b1;
      blk.addr    = iso_line;
    end else if (pool.size() > 0 && chance(p_stray_iso)) begin
      // An isolation that another requester asked for
      iso_q.push_back(pool[pick(0, pool.size()-1)]);
    end
  endfunction

  // ------------------------------------------------------------------
  // Test control

  task automatic set_defaults();
    p_write       = 60;
    p_full        = 40;
    p_lookup      = 25;
    p_wr_take     = 70;
    p_rmw_take    = 80;
    p_row_take    = 80;
    p_can         = 80;
    p_other_row   = 3;
    p_ap          = 10;
    p_uncorr      = 12;
    p_poison      = 4;
    p_host_ret    = 5;
    rmw_lat_min   = 4;
    rmw_lat_max   = 30;
    fwd_delay_max = 12;
    tb_write_mode = 1'b0;
    hold_rmw      = 1'b0;
    blocked_banks = '0;
    p_erasure     = 50;
    p_iso_ready   = 70;
    p_iso_refuse  = 5;
    p_mark        = 1;
    p_stray_iso   = 1;
    iso_min       = 4;
    iso_max       = 60;
    p_iso_hard    = 60;
    iso_bit_fixed = 1'b0;
    set_age_cap(AGE_CAP);
  endtask

  // Set the write-age cap for the design and the model from the next cycle
  task automatic set_age_cap(int cap);
    age_cap                 = cap;
    sched_cfg.write_age_cap = CAP_W'(cap);
  endtask

  task automatic quiet();
    p_write     = 0;
    p_lookup    = 0;
    p_other_row = 0;
    p_host_ret  = 0;
    p_ap        = 0;
    p_stray_iso = 0;
    p_mark      = 0;
    p_iso_refuse = 0;
  endtask

  // Reset the design and the model together
  task automatic reset_all(int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #2;
    entries.delete();
    open_of.delete();
    newest_of.delete();
    for (int s = 0; s < WQ_DEPTH; s++) slot_owner[s] = null;
    ret_q.delete();
    fwd_wait_q.delete();
    fwd_exp_q.delete();
    wr_exp_q.delete();
    wr_q.delete();
    lookup_q.delete();
    fwd_cur = null;
    ret_cur = null;
    req_valid        = 1'b0;
    iso_q.delete();
    iso_running      = 1'b0;
    blk              = '0;
    blk_prev         = 1'b0;
    done_with_return = 1'b0;
    free_tags.delete();
    for (int t = 0; t < 2 ** TAG_W; t++) free_tags.push_back(t);
    tb_open      = '0;
    hit_any_prev = '0;
    row_reg_valid = 1'b0;
    row_reg       = '0;
    wr_cand_prev  = 1'b0;
    rmw_cand_prev = 1'b0;
    for (int b = 0; b < NUM_BANK_IDX; b++) tb_row[b] = '0;
    last_col = cycle;
    last_ret = cycle;
    rst_n    = 1'b1;
  endtask

  task automatic begin_test(string name, int budget);
    test_name   = name;
    test_start  = cycle;
    test_budget = budget;
    $display("[%0d] %s", cycle, name);
    set_defaults();
  endtask

  function automatic void watchdog();
    if (cycle - test_start > test_budget) begin
      record(0, $sformatf("watchdog: %s ran past %0d cycles", test_name, test_budget));
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "write-queue unit test hung");
    end
  endfunction

  // Tests act just after the model has taken in the cycle's events
  task automatic wait_cycles(int n);
    repeat (n) begin
      @(posedge clk);
      #2;
      watchdog();
    end
  endtask

  function automatic bit work_left();
    return live_count() != 0 || ret_q.size() != 0 || fwd_wait_q.size() != 0 || fwd_cur != null
        || fwd_exp_q.size() != 0 || wr_exp_q.size() != 0 || wr_q.size() != 0 || wr_pending
        || req_valid || iso_q.size() != 0 || iso_running;
  endfunction

  // Stop new work and drain every entry to DRAM
  task automatic drain();
    quiet();
    tb_write_mode = 1'b1;
    p_wr_take     = 100;
    p_rmw_take    = 100;
    p_row_take    = 100;
    p_can         = 90;
    hold_rmw      = 1'b0;
    blocked_banks = '0;
    p_iso_ready   = 100;
    iso_max       = 20;
    foreach (ret_q[i]) begin
      if (ret_q[i].held) begin
        ret_q[i].held = 1'b0;
        ret_q[i].due  = cycle;
      end
    end
    while (work_left() || !empty) wait_cycles(1);
    wait_cycles(4);
    record(empty && count == 0, $sformatf("%s: queue not empty after the drain", test_name));
  endtask

  function automatic wr_req_c make_req(dram_addr_t addr, line_strb_t strb, int earliest);
    wr_req_c req;
    req          = new();
    req.addr     = addr;
    req.strb     = strb;
    req.data     = random_line();
    req.earliest = earliest;
    return req;
  endfunction

  function automatic line_strb_t byte_strb(int b);
    line_strb_t strb;
    strb    = '0;
    strb[b] = 1'b1;
    return strb;
  endfunction

  task automatic wait_written();
    while (wr_q.size() != 0 || wr_pending) wait_cycles(1);
  endtask

  function automatic entry_c open_entry(dram_addr_t addr);
    return open_of.exists(addr) ? open_of[addr] : null;
  endfunction

  // ------------------------------------------------------------------
  // Tests

  // Random merges, fills, forwards and takes on a few lines
  task automatic run_random(string name, int cycles, int lines, int write_pct,
                            bit short_caps = 1'b0);
    begin_test(name, cycles + 20000);
    pool.delete();
    for (int i = 0; i < lines; i++) begin
      pool.push_back(make_addr(i % 2, (i / 2) % 2, (i / 4) % 2, 'h100 + (i / 8) % 2, i / 16));
    end
    p_write = write_pct;
    for (int c = 0; c < cycles; c += 500) begin
      // Alternate the direction in phases
      tb_write_mode = chance(50);
      p_wr_take     = pick(20, 100);
      p_rmw_take    = pick(20, 100);
      p_can         = pick(40, 100);
      hold_rmw      = chance(10);
      p_iso_ready   = pick(5, 100);
      // Let entries age in some phases, with rows taken slowly and
      // forwards held back
      if (short_caps) begin
        set_age_cap(chance(70) ? pick(2, 60) : AGE_CAP);
        p_row_take    = pick(5, 100);
        fwd_delay_max = pick(1, 80);
      end
      if (!hold_rmw) begin
        foreach (ret_q[i]) begin
          if (ret_q[i].held) begin
            ret_q[i].held = 1'b0;
            ret_q[i].due  = cycle + pick(0, 20);
          end
        end
      end
      wait_cycles(500);
      if ((c / 500) % 4 == 3) begin
        $display("[%0d]   %0d writes, %0d WRs, %0d RMW reads, %0d forwards", cycle, writes,
                 wr_takes, rmw_takes, forwards);
      end
    end
    drain();
  endtask

  // Back-to-back byte writes to one line with the RMW fill landing between them
  task automatic run_r1_spacing();
    dram_addr_t addr;
    entry_c entry;
    int start;
    int line_num;
    begin_test("R1: byte writes at spacings 0..4 around an RMW fill", 60000);
    quiet();
    pool.delete();
    line_num = 0;
    for (int spacing = 0; spacing <= 4; spacing++) begin
      for (int fill_at = -2; fill_at <= 4 * (spacing + 1) + 2; fill_at++) begin
        addr = make_addr(line_num % 2, (line_num / 2) % 8, (line_num / 16) % 4, 'h300 + line_num,
                         line_num % 64);
        line_num++;
        tb_write_mode = 1'b0;
        hold_rmw      = 1'b1;
        p_rmw_take    = 100;
        p_row_take    = 100;
        p_can         = 100;

        // Open the entry with byte 0 and let its RMW read go out
        wr_q.push_back(make_req(addr, byte_strb(0), cycle));
        wait_written();
        entry = open_entry(addr);
        while (entry != null && !entry.rmw_out) begin
          wait_cycles(1);
        end

        // Four more byte writes at the spacing, the third over the first's byte,
        // with the fill released among them
        start = cycle + 2;
        for (int k = 1; k <= 4; k++) begin
          wr_q.push_back(make_req(
                         addr, byte_strb(k == 3 ? 3 : k * 3), start + (k - 1) * (spacing + 1)));
        end
        while (cycle < start + fill_at) wait_cycles(1);
        foreach (ret_q[i]) begin
          if (ret_q[i].held) begin
            ret_q[i].held = 1'b0;
            ret_q[i].due  = cycle;
          end
        end
        hold_rmw = 1'b0;
        wait_written();

        // Read the line back by a forward, then write it
        lookup_q.push_back(addr);
        wait_cycles(2);
        while (fwd_wait_q.size() != 0 || fwd_cur != null || fwd_exp_q.size() != 0
               || ret_q.size() != 0) begin
          wait_cycles(1);
        end
        tb_write_mode = 1'b1;
        p_wr_take     = 100;
        while (live_count() != 0) wait_cycles(1);
        wait_cycles(3);
      end
    end
    drain();
  endtask

  // Drain with read-backs of just-written lines while the read port is busy
  task automatic run_r5_drain();
    dram_addr_t lines[$];
    begin_test("R5: drain with read-backs while the RAM read port is busy", 40000);
    quiet();
    pool.delete();
    for (int i = 0; i < 48; i++) begin
      lines.push_back(make_addr(i % 2, (i / 2) % 8, (i / 16) % 4, 'h500, i % 8));
    end

    // Fill the queue with complete lines in read mode
    p_rmw_take = 30;
    foreach (lines[i]) wr_q.push_back(make_req(lines[i], '1, cycle));
    wait_written();

    // Drain at the full WR rate while partial merges keep the port busy and
    // reads of the same lines wait for their forwards
    tb_write_mode = 1'b1;
    p_wr_take     = 100;
    p_row_take    = 100;
    p_can         = 100;
    fwd_delay_max = 3;
    for (int round = 0; round < 3; round++) begin
      foreach (lines[i]) begin
        wr_q.push_back(make_req(lines[i], random_strb(), cycle));
        if (i % 2 == 0) lookup_q.push_back(lines[i]);
      end
      wait_written();
    end
    p_rmw_take = 100;
    drain();
  endtask

  // A late RMW return of a drained slot must not reach the slot's next line
  task automatic run_slot_reuse_rmw(bit drain_others);
    dram_addr_t line_a;
    dram_addr_t line_b;
    entry_c entry_a;
    entry_c entry_b;
    int slot_a;
    string variant;
    variant = drain_others ? ", other slots draining" : "";
    begin_test({"slot 5: full queue, late RMW return of a written entry", variant}, 20000);
    quiet();
    pool.delete();
    line_a = make_addr(0, 1, 1, 'h0a0a, 5);
    line_b = make_addr(0, 1, 1, 'h0a0a, 6);

    // Slots 0..4 complete, slot 5 a partial write to A, the rest complete
    p_rmw_take = 0;
    for (int i = 0; i < 5; i++) begin
      wr_q.push_back(make_req(make_addr(1, i % 8, 0, 'h700, i), '1, cycle));
    end
    wr_q.push_back(make_req(line_a, 64'h0000_0000_00ff_00f0, cycle));
    for (int i = 5; i < WQ_DEPTH - 1; i++) begin
      wr_q.push_back(make_req(make_addr(1, i % 8, 1 + (i / 8) % 3, 'h700, i), '1, cycle));
    end
    wait_written();
    wait_cycles(2);
    record(int'(count) == WQ_DEPTH, $sformatf(
           "queue holds %0d entries, expected a full queue", count));
    entry_a    = open_entry(line_a);

    // A's RMW read goes out and its return is held back
    hold_rmw   = 1'b1;
    p_rmw_take = 100;
    p_row_take = 100;
    p_can      = 100;
    while (!entry_a.rmw_out) wait_cycles(1);
    slot_a = entry_a.slot;
    $display("[%0d]   line A is in slot %0d", cycle, slot_a);
    record(slot_a == 5, "line A did not land in slot 5");
    p_rmw_take = 0;

    // Next cycle a host write completes A
    wr_q.push_back(make_req(line_a, ~64'h0000_0000_00ff_00f0, cycle));
    wait_written();

    // A's WR issues; the banks of slots 0..4 are held, so slot 5 is the lowest
    // a new line could take
    tb_write_mode                  = 1'b1;
    p_wr_take                      = drain_others ? 40 : 100;
    blocked_banks                  = '1;
    blocked_banks[bank_of(line_a)] = 1'b0;
    if (drain_others) begin
      blocked_banks = '0;
      for (int i = 0; i < 5; i++) blocked_banks[bank_of(make_addr(1, i%8, 0, 'h700, i))] = 1'b1;
    end
    while (!entry_a.issued) wait_cycles(1);
    wait_cycles(3);

    // B waits for a slot while A's read is outstanding
    wr_q.push_back(make_req(line_b, 64'h0f00_0000_0000_0000, cycle));
    wait_cycles(30);
    if (!drain_others) begin
      record(wr_pending && int'(count) == WQ_DEPTH,
             "B got a slot while A's RMW read was outstanding");
    end else begin
      p_rmw_take = 100;
      for (int i = 0; i < 6; i++) begin
        wr_q.push_back(make_req(make_addr(0, 1, 1, 'h0a0a, 8 + i), random_strb(), cycle));
      end
      wait_cycles(30);
    end

    // A's old line comes back uncorrectable, and is dropped since A is full
    foreach (ret_q[i]) begin
      if (ret_q[i].entry == entry_a) begin
        ret_q[i].verdict = VERDICT_UNCORR;
        ret_q[i].held    = 1'b0;
        ret_q[i].due     = cycle;
      end
    end
    hold_rmw = 1'b0;
    wait_written();
    entry_b    = open_entry(line_b);
    p_rmw_take = 100;
    if (entry_b != null) begin
      while (entry_b.slot < 0) wait_cycles(1);
      $display("[%0d]   line B is in slot %0d", cycle, entry_b.slot);
      if (!drain_others) record(entry_b.slot == slot_a, "B did not reuse A's slot");
    end
    drain();
  endtask

  // Reuse a drained slot 0..4 cycles after it frees, with forwards in flight
  task automatic run_reuse_spacing();
    dram_addr_t addr;
    int count_before;
    begin_test("slot reuse at spacings 0..4", 40000);
    quiet();
    pool.delete();
    for (int spacing = 0; spacing <= 4; spacing++) begin
      // A full queue of complete lines, with reads of some of them
      tb_write_mode = 1'b0;
      p_rmw_take    = 0;
      for (int i = 0; i < WQ_DEPTH; i++) begin
        wr_q.push_back(make_req(
                       make_addr(
                           i % 2, (i / 2) % 8, (i / 16) % 4, 'h900 + spacing, i
                       ),
                       (i % 3 == 0) ? '1 : random_strb(),
                       cycle
                       ));
      end
      p_rmw_take = 100;
      p_row_take = 100;
      p_can      = 100;
      wait_written();
      for (int i = 0; i < 8; i++) begin
        lookup_q.push_back(make_addr(i % 2, (i / 2) % 8, 0, 'h900 + spacing, i));
      end
      tb_write_mode = 1'b1;
      p_wr_take     = 50;

      // Each freed slot gets a new partial line after the spacing
      for (int k = 0; k < 12; k++) begin
        count_before = int'(count);
        while (int'(count) >= count_before) wait_cycles(1);
        wait_cycles(spacing);
        addr = make_addr(k % 2, 7 - k % 8, 3, 'hb00 + spacing, k);
        wr_q.push_back(make_req(addr, random_strb(), cycle));
        lookup_q.push_back(addr);
        wait_written();
      end
      drain();
    end
  endtask

  // Row candidates that have aged, are awaited by a read, or both, first for
  // RMW reads and then for WRs
  task automatic run_urgent_rows();
    dram_addr_t line_a;
    dram_addr_t line_b;
    int cap;
    begin_test("urgent row candidates: aged, awaited by a read, both", 4000);
    quiet();
    pool.delete();
    cap = 40;
    set_age_cap(cap);
    p_can = 100;

    for (int phase = 0; phase < 2; phase++) begin
      // Open two lines in banks no other entry uses and take none of their commands
      line_a        = make_addr(1, 2 * phase, 3, 'h620 + phase, 7);
      line_b        = make_addr(1, 2 * phase + 1, 3, 'h620 + phase, 9);
      tb_write_mode = phase == 1;
      hold_rmw      = 1'b1;
      p_row_take    = 0;
      p_rmw_take    = 0;
      p_wr_take     = 0;
      $display("[%0d]   %s lines, cap %0d", cycle, phase == 0 ? "partial" : "full", cap);
      wr_q.push_back(make_req(line_a, phase == 0 ? byte_strb(5) : '1, cycle));
      wr_q.push_back(make_req(line_b, phase == 0 ? byte_strb(6) : '1, cycle));
      wait_written();

      // Read A well before the cap and hold its forward
      wait_cycles(cap / 4);
      lookup_q.push_back(line_a);
      wait_cycles(2);
      foreach (fwd_wait_q[i]) fwd_wait_q[i].ready_at = NEVER;

      // Let both lines pass the cap, A with its read still waiting
      wait_cycles(cap + 20);
      record(open_entry(line_a) != null && open_entry(line_a).fwd_pending == 1,
             "read of A not waiting past the cap");

      // Let everything go
      foreach (fwd_wait_q[i]) fwd_wait_q[i].ready_at = cycle;
      hold_rmw   = 1'b0;
      p_row_take = 100;
      p_rmw_take = 100;
      p_wr_take  = 100;
      drain();
    end
  endtask

  // Give a held RMW return its verdict and let it come back. A correction
  // with no bit given corrects a bit other than the entry's hard bit.
  task automatic release_return(entry_c entry, verdict_e verdict, bit erasure,
                                hard_bit_t corrected = '0);
    line_key_t key;
    key = entry.addr;
    while (!entry.rmw_out) wait_cycles(1);
    if (corrected.column == '0) begin
      corrected = random_bit();
      while (corrected == entry.hard) corrected = random_bit();
    end
    foreach (ret_q[i]) begin
      if (ret_q[i].entry == entry) begin
        ret_q[i].verdict   = verdict;
        ret_q[i].erasure   = erasure;
        ret_q[i].corrected = corrected;
        if (verdict == VERDICT_UNCORR) begin
          ret_q[i].data = random_line();
        end else begin
          ret_q[i].data = dram_data.exists(key) ? dram_data[key] : initial_line(key);
        end
        ret_q[i].held = 1'b0;
        ret_q[i].due  = cycle;
      end
    end
    while (entry.rmw_out) wait_cycles(1);
  endtask

  task automatic wait_isolations();
    while (req_valid || iso_q.size() != 0 || iso_running) wait_cycles(1);
  endtask

  // End the isolations of a line with the given hard bit
  task automatic isolate(entry_c entry, hard_bit_t hard);
    iso_bit_next = hard;
    p_iso_ready  = 100;
    wait_isolations();
    p_iso_ready = 0;
    record(entry.verified && entry.hard == hard, $sformatf(
           "RMW read of %s not verified with beat %0d column %02h", addr_name(entry.addr), hard.beat,
           hard.column));
  endtask

  // Start an RMW read of a line whose first read is a provisional correction
  task automatic start_wait(dram_addr_t line, int byte_index, output entry_c entry);
    wr_q.push_back(make_req(line, byte_strb(byte_index), cycle));
    wait_written();
    entry = open_entry(line);
    release_return(entry, VERDICT_CORRECTED, 1'b0);
    record(entry.rmw_wait && req_valid && !req_uncorr, "first correction did not ask without uncorr");
  endtask

  // Check that a verified read waited again and asked without uncorr
  function automatic void check_rewait(entry_c entry, string what);
    record(entry.rmw_wait && !entry.verified && !entry.filled && req_valid && !req_uncorr, $sformatf(
           "verified read %s did not wait and ask again", what));
  endfunction

  // A verified RMW read is released only at the bit that its isolation found,
  // and waits again at most twice
  task automatic run_rmw_rewait(dram_addr_t line_a, dram_addr_t line_b, dram_addr_t line_c);
    entry_c entry;
    hard_bit_t hard_b;
    hard_bit_t hard_c;
    hard_bit_t other;
    int rewaits_before;
    int requests_before;
    int forgets_before;
    $display("[%0d]   verified RMW reads that correct another bit", cycle);
    hard_b          = '{beat: 4'd7, column: 8'h91};
    hard_c          = '{beat: 4'd12, column: 8'h2e};
    rewaits_before  = verified_rewaits;

    // Correct another column of the hard beat, then the hard column in another
    // beat, then wait a third time, which fills the entry poisoned
    start_wait(line_a, 11, entry);
    isolate(entry, hard_b);
    other        = hard_b;
    other.column = 8'h92;
    release_return(entry, VERDICT_CORRECTED, 1'b0, other);
    check_rewait(entry, "with another column of the hard beat");
    isolate(entry, hard_b);
    other      = hard_b;
    other.beat = 4'd8;
    release_return(entry, VERDICT_CORRECTED, 1'b0, other);
    check_rewait(entry, "with the hard column in another beat");
    requests_before = iso_requests;
    isolate(entry, hard_b);
    release_return(entry, VERDICT_CORRECTED, 1'b0, other);
    record(entry.filled && entry.rmw_poison && !req_valid && iso_requests == requests_before,
           "third wait of a verified read did not fill the entry poisoned without a request");

    // Release nothing after an isolation without a hard bit, or at the hard
    // bit of an earlier isolation, and fill at the bit of its own isolation
    start_wait(line_b, 12, entry);
    isolate(entry, '{beat: hard_b.beat, column: 8'h00});
    release_return(entry, VERDICT_CORRECTED, 1'b0, hard_b);
    check_rewait(entry, "after an isolation without a hard bit");
    isolate(entry, hard_c);
    release_return(entry, VERDICT_CORRECTED, 1'b0, hard_b);
    check_rewait(entry, "at the hard bit of an earlier isolation");
    isolate(entry, hard_c);
    release_return(entry, VERDICT_CORRECTED, 1'b0, hard_c);
    record(entry.filled && !entry.rmw_poison && !entry.rmw_wait,
           "verified read at the hard bit of its isolation did not fill");

    // Forget the hard bit when another isolation of the line starts after the
    // one that verified the read
    forgets_before = hard_forgets;
    start_wait(line_c, 13, entry);
    isolate(entry, hard_c);
    iso_q.push_back(line_c);
    wait_isolations();
    record(hard_forgets == forgets_before + 1, "block of its line did not clear the hard bit");
    release_return(entry, VERDICT_CORRECTED, 1'b0, hard_c);
    check_rewait(entry, "after another isolation of its line");
    isolate(entry, hard_c);
    release_return(entry, VERDICT_CORRECTED, 1'b0, hard_c);
    record(entry.filled && !entry.rmw_poison && !entry.rmw_wait,
           "verified read after a new isolation of its line did not fill");
    record(verified_rewaits == rewaits_before + 5, $sformatf(
           "%0d verified reads waited again, expected 5", verified_rewaits - rewaits_before));
  endtask

  // RMW reads that ask for isolations, wait, read again and end verified
  task automatic run_rmw_isolation();
    dram_addr_t line_a;
    dram_addr_t line_b;
    dram_addr_t line_c;
    dram_addr_t line_d;
    dram_addr_t line_e;
    dram_addr_t line_f;
    entry_c entry;
    entry_c other;
    hard_bit_t hard_a;
    int uncorr_before;
    begin_test("RMW reads that wait for isolations", 20000);
    quiet();
    pool.delete();
    line_a        = make_addr(0, 3, 1, 'h1a0, 3);
    line_b        = make_addr(1, 4, 2, 'h1a1, 4);
    line_c        = make_addr(0, 5, 3, 'h1a2, 5);
    line_d        = make_addr(1, 6, 0, 'h1a3, 6);
    line_e        = make_addr(0, 7, 1, 'h1a4, 7);
    line_f        = make_addr(1, 2, 3, 'h1a5, 2);
    tb_write_mode = 1'b0;
    hold_rmw      = 1'b1;
    p_rmw_take    = 100;
    p_row_take    = 100;
    p_can         = 100;
    p_iso_ready   = 0;
    iso_min       = 10;
    iso_max       = 30;

    // End every isolation of this test with the same hard single-bit fault
    hard_a        = '{beat: 4'd3, column: 8'h5b};
    iso_bit_fixed = 1'b1;
    iso_bit_next  = hard_a;

    // A provisional correction asks for an isolation and waits, keeping its merges
    $display("[%0d]   provisional correction of an RMW read", cycle);
    wr_q.push_back(make_req(line_a, byte_strb(1), cycle));
    wait_written();
    entry = open_entry(line_a);
    release_return(entry, VERDICT_CORRECTED, 1'b0);
    record(entry.rmw_wait && req_valid && !req_uncorr, "provisional RMW read did not ask and wait");
    wr_q.push_back(make_req(line_a, byte_strb(9), cycle));
    wait_written();
    wait_cycles(20);
    record(entry.rmw_wait && !entry.rmw_out, "waiting RMW read issued again");

    // The end of another line's isolation leaves it waiting
    iso_q.push_back(line_c);
    while (iso_q.size() != 0 || iso_running) wait_cycles(1);
    wait_cycles(10);
    record(entry.rmw_wait && !entry.rmw_out, "RMW read issued again at another line's end");

    // A refused request reads it again at the next end, still unverified
    $display("[%0d]   refused request of an RMW read", cycle);
    iso_min = 60;
    iso_max = 60;
    iso_q.push_back(line_c);
    while (!iso_running) wait_cycles(1);
    p_iso_refuse = 100;
    p_iso_ready  = 100;
    while (req_valid) wait_cycles(1);
    p_iso_ready  = 0;
    p_iso_refuse = 0;
    record(entry.rmw_wait && entry.refused && iso_running, "refused RMW read not kept waiting");
    release_return(entry, VERDICT_CORRECTED, 1'b0);
    record(entry.rmw_wait && !entry.verified, "unverified RMW read did not wait again");
    iso_min = 10;
    iso_max = 30;

    // Another line's request finds the register taken and is refused at once
    wr_q.push_back(make_req(line_f, byte_strb(6), cycle));
    wait_written();
    other = open_entry(line_f);
    release_return(other, VERDICT_CORRECTED, 1'b0);
    record(other.rmw_wait && other.refused && req_valid && req_addr == line_a,
           "request behind a taken register not refused");

    // Its own isolation verifies it, and a correction of its hard bit fills the entry
    p_iso_ready = 100;
    wait_isolations();
    record(entry.verified && entry.hard == hard_a, "RMW read not verified by its own isolation");
    release_return(entry, VERDICT_CORRECTED, 1'b0, hard_a);
    record(entry.filled && !entry.rmw_poison, "verified correction did not fill");
    release_return(other, VERDICT_CORRECTED, 1'b1);
    record(other.filled && !other.rmw_wait, "refused RMW read not read again at the next end");

    // Uncorrectable twice waits; after its isolation it stores poison
    $display("[%0d]   uncorrectable RMW read before and after its isolation", cycle);
    wr_q.push_back(make_req(line_b, byte_strb(2), cycle));
    wait_written();
    entry = open_entry(line_b);
    p_iso_ready   = 0;
    uncorr_before = uncorr_requests;
    release_return(entry, VERDICT_UNCORR, 1'b0);
    release_return(entry, VERDICT_UNCORR, 1'b0);
    record(entry.rmw_wait && !entry.filled, "uncorrectable pair did not wait");
    record(uncorr_requests == uncorr_before + 1 && req_valid && req_uncorr,
           "uncorrectable pair did not ask with uncorr set");
    wait_cycles(1);
    record(iso_req_valid && iso_req.uncorr, "request of an uncorrectable pair without uncorr");
    p_iso_ready = 100;
    wait_isolations();
    release_return(entry, VERDICT_UNCORR, 1'b0);
    release_return(entry, VERDICT_UNCORR, 1'b0);
    record(entry.filled && entry.rmw_poison, "verified uncorrectable pair not stored poisoned");
    wr_q.push_back(make_req(line_b, byte_strb(40), cycle));
    wait_written();

    // A correction by erasure decoding fills at once
    $display("[%0d]   erasure correction and a retry that reads clean", cycle);
    wr_q.push_back(make_req(line_c, byte_strb(3), cycle));
    wait_written();
    entry = open_entry(line_c);
    release_return(entry, VERDICT_CORRECTED, 1'b1);
    record(entry.filled && !req_valid, "erasure correction did not fill");
    wr_q.push_back(make_req(line_e, byte_strb(4), cycle));
    wait_written();
    entry = open_entry(line_e);
    release_return(entry, VERDICT_UNCORR, 1'b0);
    release_return(entry, VERDICT_CLEAN, 1'b0);
    record(entry.filled && !entry.rmw_poison, "clean retry did not fill");
    wr_q.push_back(make_req(line_d, byte_strb(8), cycle));
    wait_written();
    entry = open_entry(line_d);
    release_return(entry, VERDICT_CORRECTED, 1'b0);
    record(entry.rmw_wait && !entry.filled, "correction in a rank without a mark did not wait");
    wait_isolations();
    release_return(entry, VERDICT_CORRECTED, 1'b0, hard_a);
    record(entry.filled && !entry.rmw_poison, "correction after its isolation did not fill");
    tb_write_mode = 1'b1;
    p_wr_take     = 100;
    while (!entry.issued) wait_cycles(1);
    tb_write_mode = 1'b0;

    // A wait decided in the cycle of an isolation end reads again at once
    $display("[%0d]   wait decided in the cycle of an isolation end", cycle);
    wr_q.push_back(make_req(line_d, byte_strb(5), cycle));
    wait_written();
    entry = open_entry(line_d);
    while (!entry.rmw_out) wait_cycles(1);

    // Hold its request in the register, because the isolation that the
    // request starts would make the read forget the hard bit
    p_iso_ready           = 0;
    done_with_return      = 1'b1;
    done_with_return_addr = line_d;
    release_return(entry, VERDICT_CORRECTED, 1'b0);
    record(!entry.rmw_wait && entry.verified && req_valid, "wait in the cycle of the end was kept");
    release_return(entry, VERDICT_CORRECTED, 1'b0, hard_a);
    record(entry.filled, "read again after the end did not fill");
    p_iso_ready = 100;
    wait_isolations();
    p_iso_ready = 0;
    run_rmw_rewait(make_addr(0, 1, 2, 'h1a6, 1), make_addr(1, 5, 0, 'h1a7, 2), make_addr(0, 6, 3, 'h1a8, 4));
    iso_bit_next = hard_a;

    // A complete entry of a blocked line issues no WR until the release
    $display("[%0d]   WR of a blocked line", cycle);
    hold_rmw = 1'b0;
    wr_q.push_back(make_req(line_e, '1, cycle));
    wait_written();
    iso_min = 80;
    iso_max = 80;
    iso_q.push_back(line_e);
    while (!iso_running) wait_cycles(1);
    entry         = open_entry(line_e);
    tb_write_mode = 1'b1;
    p_wr_take     = 100;
    wait_cycles(70);
    record(entry != null && !entry.issued, "WR of a blocked line issued");
    wait_isolations();
    wait_cycles(10);
    record(entry != null && entry.issued, "WR of a released line did not issue");
    drain();
  endtask

  // Poison signature of the interface specification, one word per beat
  function automatic line_data_t signature_line();
    line_data_t line;
    for (int k = 0; k < LINE_BITS / 32; k++) begin
      line[k*32+:32] = 32'h9e37_79b9 * (k + 1);
    end
    return line;
  endfunction

  // Issue the WR of an entry and wait until its data has left
  task automatic issue_entry(entry_c entry);
    tb_write_mode = 1'b1;
    p_wr_take     = 100;
    while (!entry.issued) wait_cycles(1);
    wait_cycles(4);
    tb_write_mode = 1'b0;
    p_wr_take     = 0;
  endtask

  // A partial write over a stored-poisoned line writes the signature again
  // with one stored-poison record, until a full-line write replaces it
  task automatic run_rmw_poison();
    dram_addr_t line;
    entry_c entry;
    wr_req_c req;
    int records_before;
    begin_test("RMW read of a stored-poisoned line", 5000);
    quiet();
    pool.delete();
    line          = make_addr(1, 5, 2, 'h1b0, 9);
    tb_write_mode = 1'b0;
    hold_rmw      = 1'b1;
    p_wr_take     = 0;
    p_rmw_take    = 100;
    p_row_take    = 100;
    p_can         = 100;

    // Write exactly the signature as a full line
    $display("[%0d]   full-line write of the signature", cycle);
    records_before = poison_records;
    req            = make_req(line, '1, cycle);
    req.data       = signature_line();
    wr_q.push_back(req);
    wait_written();
    entry = open_entry(line);
    issue_entry(entry);
    record(poison_records == records_before, "record for a full-line write of the signature");

    // Merge a partial write over the old line, which the decoder reads as poison
    $display("[%0d]   partial write over the stored-poisoned line", cycle);
    records_before = poison_records;
    wr_q.push_back(make_req(line, byte_strb(17), cycle));
    wait_written();
    entry = open_entry(line);
    release_return(entry, VERDICT_POISON, 1'b0);
    record(entry.filled && entry.rmw_poison && !req_valid,
           "stored-poisoned RMW read did not fill the entry poisoned");
    wr_q.push_back(make_req(line, byte_strb(50), cycle));
    wait_written();
    record(poison_records == records_before, "stored-poison record before the WR");
    issue_entry(entry);
    record(poison_records == records_before + 1 && poison_record_addr == line, $sformatf(
           "%0d stored-poison records for the partial write, expected one of %s",
           poison_records - records_before, addr_name(line)));

    // Replace the poison with a full-line write
    $display("[%0d]   full-line write over the poisoned line", cycle);
    records_before = poison_records;
    wr_q.push_back(make_req(line, '1, cycle));
    wait_written();
    entry = open_entry(line);
    issue_entry(entry);
    record(poison_records == records_before, "record for a full-line write over the poison");

    // Merge a full-line write into a poisoned entry, which clears its poison
    $display("[%0d]   full-line write merged into a poisoned entry", cycle);
    records_before = poison_records;
    wr_q.push_back(make_req(line, byte_strb(3), cycle));
    wait_written();
    entry = open_entry(line);
    release_return(entry, VERDICT_POISON, 1'b0);
    record(entry.filled && entry.rmw_poison, "stored-poisoned RMW read did not fill poisoned");
    wr_q.push_back(make_req(line, '1, cycle));
    wait_written();
    issue_entry(entry);
    record(poison_records == records_before, "record for a poisoned entry made full");
    drain();
  endtask

  // Reset in mid-traffic, then a write in the first cycle after reset
  task automatic run_reset();
    begin_test("reset in mid-traffic", 20000);
    pool.delete();
    for (int i = 0; i < 8; i++) pool.push_back(make_addr(0, i % 4, 0, 'h40 + i / 4, i));
    p_write       = 80;
    tb_write_mode = 1'b1;
    wait_cycles(300);
    reset_all(3);
    wr_q.push_back(make_req(pool[0], '1, cycle));
    wait_cycles(1);
    record(!wr_pending, "write in the first cycle after reset not accepted");
    wait_cycles(200);
    drain();
  endtask

  initial begin
    passed    = 0;
    failed    = 0;
    reports   = 0;
    cycle     = 0;
    next_id   = 0;
    writes    = 0;
    wr_takes  = 0;
    rmw_takes = 0;
    fills     = 0;
    forwards  = 0;
    poison_records = 0;
    rng_state = SEED;
    if ($value$plusargs("seed=%d", rng_state)) begin
      if (rng_state == 0) rng_state = SEED;
    end
    rst_n                = 1'b0;
    wr_valid             = 1'b0;
    wr_line              = '0;
    wr_pending           = 1'b0;
    lookup_valid         = 1'b0;
    lookup_addr          = '0;
    fwd_req_valid        = 1'b0;
    fwd_req_slot         = '0;
    fwd_req_tag          = '0;
    fwd_cur              = null;
    ret_cur              = null;
    bank_state           = '0;
    can_act              = '0;
    can_pre              = '0;
    can_rd               = '0;
    can_wr               = '0;
    bank_has_hit         = '0;
    row_bcast_valid      = 1'b0;
    row_bcast            = '0;
    bcast_delay          = 1'b0;
    bcast_drops          = 0;
    bcast_inserts        = 0;
    write_mode           = 1'b0;
    wr_col_take          = 1'b0;
    rmw_col_take         = 1'b0;
    wq_row_take          = 1'b0;
    dec_valid            = 1'b0;
    dec_line             = '0;
    iso_req_ready        = 1'b0;
    iso_done             = '0;
    iso_bit              = '0;
    blk                  = '0;
    ap_bank              = -1;
    sched_cfg            = '0;
    sched_cfg.starve_cap = CAP_W'(AGE_CAP);
    test_name            = "reset";
    test_start           = 0;
    test_budget          = 1000;
    set_defaults();
    age_cap_prev = age_cap;
    $display("write-queue unit test, seed %08h", rng_state);

    reset_all(4);
    run_r1_spacing();
    run_slot_reuse_rmw(1'b0);
    run_slot_reuse_rmw(1'b1);
    run_r5_drain();
    run_reuse_spacing();
    run_random("random merges on 8 lines", 8000, 8, 70);
    run_random("random merges on 32 lines", 8000, 32, 60);
    run_random("random traffic on 96 lines, full queue", 10000, 96, 90);
    run_urgent_rows();
    run_rmw_isolation();
    run_rmw_poison();
    run_random("random traffic on 32 lines, short write-age caps", 8000, 32, 60, 1'b1);
    bcast_delay = 1'b1;
    run_random("random merges on 8 lines, delayed row broadcast", 8000, 8, 70);
    run_random("random traffic on 32 lines, delayed row broadcast", 10000, 32, 60, 1'b1);
    run_urgent_rows();
    bcast_delay = 1'b0;
    run_reset();

    // Check that the delayed broadcast met candidates and new entries of its banks
    $display("row broadcasts: %0d column candidates dropped, %0d entries inserted in their cycle",
             bcast_drops, bcast_inserts);
    record(bcast_drops > 0, "no column candidate met a row broadcast to its bank");
    record(bcast_inserts > 0, "no entry was inserted in the cycle of a row broadcast to its bank");

    // Check that every cause of urgency was seen on its candidates
    $display("urgent candidates: WR %0d of %0d, RMW %0d of %0d", wr_urgency_seen[1],
             wr_urgency_seen[0] + wr_urgency_seen[1], rmw_urgency_seen[1],
             rmw_urgency_seen[0] + rmw_urgency_seen[1]);
    $display("row candidates: %0d plain, %0d aged, %0d awaited, %0d both", row_urgency_seen[0][0],
             row_urgency_seen[1][0], row_urgency_seen[0][1], row_urgency_seen[1][1]);
    for (int cause = 0; cause < 2; cause++) begin
      record(wr_urgency_seen[cause] > 0, $sformatf("no WR candidate with urgency %0d", cause));
      record(rmw_urgency_seen[cause] > 0, $sformatf("no RMW candidate with urgency %0d", cause));
      for (int awaited = 0; awaited < 2; awaited++) begin
        record(row_urgency_seen[cause][awaited] > 0, $sformatf(
               "no row candidate with aged %0d and a read waiting %0d", cause, awaited));
      end
    end

    // Check that every isolation path was taken
    $display("isolations: %0d requests, %0d waits, %0d refused, %0d ends, %0d races", iso_requests,
             iso_waits, iso_refused, iso_dones, done_races);
    $display("fills: %0d verified, %0d poisoned after an isolation, %0d by erasure", verified_fills,
             verified_poison, erasure_fills);
    $display("releases: %0d own line, %0d rank mark, %0d any end after %0d engine refusals, %0d stranded",
             line_releases, rank_releases, end_releases, engine_refused, stranded_releases);
    record(iso_requests > 0 && iso_refused > 0 && done_races > 0, "an isolation request path unseen");
    record(line_releases > 0 && rank_releases > 0 && end_releases > 0 && engine_refused > 0,
           "a release path unseen");
    record(verified_fills > 0 && verified_poison > 0 && erasure_fills > 0, "a fill path unseen");
    $display("verified reads that waited again: %0d, third waits poisoned: %0d, hard bits forgotten: %0d; requests with uncorr: %0d",
             verified_rewaits, rewait_poison, hard_forgets, uncorr_requests);
    record(verified_rewaits > 0 && rewait_poison > 0 && hard_forgets > 0 && uncorr_requests > 0,
           "a verified read never waited again, was poisoned or forgot its bit, or no request had uncorr");
    record(blocked_checks > 0, "no candidate checked against a block");
    $display("%0d stored-poison records", poison_records);
    record(poison_records > 0, "no stored-poison record");

    $display("%0d writes, %0d WRs, %0d RMW reads, %0d fills, %0d forwards", writes, wr_takes,
             rmw_takes, fills, forwards);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "write-queue unit test failed");
    end
    running = 1'b0;
  end

endmodule
