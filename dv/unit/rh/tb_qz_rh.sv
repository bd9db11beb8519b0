// Row-hammer tracker unit testbench

module tb_qz_rh;
  import qz_pkg::*;

  /* verilator lint_off BLKSEQ */

  localparam int NUM_RANKS = 2;
  localparam int BANKS = BANKS_PER_RANK;
  localparam int ROWS = 1 << ROW_W;
  localparam int START_LIMIT = 2048 + 4;
  localparam int CLEAR_LIMIT = 4000;
  localparam int LOG_LIMIT = 2;
  localparam int HOT_MAX = 64;
  localparam int STALL_LIMIT = 2000;
  localparam longint PROGRESS_EVERY = 200000;

  // Reference model
  import "DPI-C" function void rhm_init(
    input int ranks,
    input int threshold_value,
    input int window_value,
    input longint first_cycle
  );
  import "DPI-C" function void rhm_set_remap(
    input int index,
    input int valid,
    input int logical,
    input int physical
  );
  import "DPI-C" function int rhm_hash(
    input int which,
    input int row
  );
  import "DPI-C" function int rhm_to_physical(input int row);
  import "DPI-C" function void rhm_act(
    input int rank,
    input int bank,
    input int row,
    input longint cycle
  );
  import "DPI-C" function int rhm_verdict(
    input longint cycle,
    output int trigger
  );
  import "DPI-C" function int rhm_queue_count();
  import "DPI-C" function int rhm_mitig_only(
    input longint cycle,
    input int bcast_counted
  );
  import "DPI-C" function int rhm_tracker_counted(
    input int rank,
    input int bank
  );
  import "DPI-C" function void rhm_block(
    input longint cycle,
    output int rank0,
    output int rank1
  );
  import "DPI-C" function int rhm_idle(input longint cycle);
  import "DPI-C" function int rhm_sweep_busy();
  import "DPI-C" function int rhm_sweep_clearing();
  import "DPI-C" function int rhm_sweep_bank();
  import "DPI-C" function string rhm_message();
  import "DPI-C" function int rhm_tracker_cmd(
    input longint cycle,
    input int is_act,
    input int rank,
    input int bank,
    input int row,
    input int open
  );
  import "DPI-C" function void rhm_sweep_release();
  import "DPI-C" function int rhm_sweep_start(input longint cycle);
  import "DPI-C" function int rhm_pending_count(input longint cycle);
  import "DPI-C" function int rhm_log_pop(
    output int rank,
    output int bank,
    output int row
  );
  import "DPI-C" function int rhm_log_waiting();
  import "DPI-C" function int rhm_device_act(
    input int rank,
    input int bank,
    input int row,
    input longint cycle
  );
  import "DPI-C" function void rhm_stats();
  import "DPI-C" function longint rhm_stat(input int which);

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Design under test
  rh_cfg_t cfg;
  logic row_bcast_valid;
  row_issue_t row_bcast;
  bank_state_t [NUM_BANK_IDX-1:0] bank_state;
  aux_row_t rh_row;
  logic rh_row_take;
  logic [NUM_BANK_IDX-1:0] act_block;
  logic mitig_only;
  logic ready;
  logic idle;
  logic sweep_active;
  logic log_valid;
  log_rec_t log_rec;
  logic mitigation;
  logic sweep;

  qz_rh #(
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rh_cfg         (cfg),
      .i_row_bcast_valid(row_bcast_valid),
      .i_row_bcast      (row_bcast),
      .i_bank_state     (bank_state),
      .o_rh_row         (rh_row),
      .i_rh_row_take    (rh_row_take),
      .o_act_block      (act_block),
      .o_mitig_only     (mitig_only),
      .o_ready          (ready),
      .o_idle           (idle),
      .o_sweep_active   (sweep_active),
      .o_log_valid      (log_valid),
      .o_log_rec        (log_rec),
      .o_mitigation     (mitigation),
      .o_sweep          (sweep)
  );

  // Test settings
  typedef struct {
    string name;
    int threshold;
    int window;
    int traffic_cycles;
    int act_rate;
    int take_rate;
    int tras;
    int trp;
    int hot_rate;
    int ranks_used;
    int remap_style;
    int hot_style;
    int hot_count;
    int idle_gaps;
    int prime_rows;
    bit edge_pair;
  } test_t;

  test_t test;
  int errors;
  int passed;
  int failed;
  longint cycle;
  longint start_cycle;
  longint trace_from;
  longint trace_to;
  string trace_test;

  // Bank table of the played scheduler, which follows its picks
  logic [NUM_BANK_IDX-1:0] bank_open;
  int bank_row[NUM_BANK_IDX];
  longint bank_act_at[NUM_BANK_IDX];
  longint bank_pre_at[NUM_BANK_IDX];
  longint bank_counted_at[NUM_BANK_IDX];
  longint rank_act_at[NUM_RANKS];

  // Bank table as the tracker sees it, a cycle after the broadcast
  logic [NUM_BANK_IDX-1:0] table_open;
  int table_row[NUM_BANK_IDX];

  // Row command picked in cycle t and broadcast with its take in t + 1
  typedef struct {
    bit valid;
    bit is_act;
    int rank;
    int bank;
    int row;
    bit tracker;
    bit open;
  } pick_t;

  pick_t picked;
  pick_t pick_now;
  bit bcast_counted;
  int used_places;

  // Hot rows of the test
  int hot_rank[HOT_MAX];
  int hot_bank[HOT_MAX];
  int hot_row[HOT_MAX];
  int hot_total;
  int prime_acts[HOT_MAX];
  bit priming;

  // Event bookkeeping
  longint mitigations_expected;
  longint mitigations_seen;
  longint sweeps_seen;
  longint log_seen;
  longint log_late_since;
  longint clear_since;
  longint request_since;
  longint counted_acts;
  longint host_acts;
  longint tracker_cmds;
  longint blocked_cycles;
  longint mitig_only_cycles;
  longint edge_cycles;
  longint edge_refusals;
  int edge_step;

  // Random numbers from the simulator seed
  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % $unsigned(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return rand_range(0, 99) < percent;
  endfunction

  function automatic void error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int bank_index(input int rank, input int bank);
    return rank * BANKS + bank;
  endfunction

  // A row that shares one hash with a row and not the other
  function automatic int find_half_collision(input int row, input int which);
    for (int r = 1; r < ROWS; r++) begin
      int other;
      other = (row + r * 97) % ROWS;
      if (rhm_hash(
              which, other
          ) == rhm_hash(
              which, row
          ) && rhm_hash(
              1 - which, other
          ) != rhm_hash(
              1 - which, row
          )) begin
        return other;
      end
    end
    return -1;
  endfunction

  function automatic void add_hot(input int rank, input int bank, input int row);
    if (hot_total < HOT_MAX && row >= 0) begin
      hot_rank[hot_total] = rank;
      hot_bank[hot_total] = bank;
      hot_row[hot_total]  = row;
      hot_total++;
    end
  endfunction

  // Remap tables
  task automatic set_remap(input int index, input int logical, input int physical);
    cfg.remap[index].valid = 1'b1;
    cfg.remap[index].logical = ROW_W'(logical);
    cfg.remap[index].physical = ROW_W'(physical);
  endtask

  task automatic build_remap();
    cfg.remap = '0;
    case (test.remap_style)
      1: begin
        // Swap at the low edge, a row moved next to the top edge, and a row
        // moved away whose physical row no address reaches
        set_remap(0, 1, 65534);
        set_remap(1, 65534, 1);
        set_remap(2, 5, 700);
        set_remap(3, 300, 3);
        set_remap(4, 3, 300);
        set_remap(5, 40000, 65535);
        set_remap(6, 65535, 40000);
        set_remap(7, 1000, 900);
        set_remap(8, 903, 903);
      end
      2: begin
        for (int i = 0; i < RH_REMAP_ENTRIES; i += 2) begin
          int a;
          int b;
          a = rand_range(0, ROWS - 1);
          b = rand_range(0, ROWS - 1);
          if (chance(80)) begin
            set_remap(i, a, b);
            set_remap(i + 1, b, a);
          end
        end
      end
      default: ;
    endcase
    for (int i = 0; i < RH_REMAP_ENTRIES; i++) begin
      rhm_set_remap(i, int'(cfg.remap[i].valid), int'(cfg.remap[i].logical),
                    int'(cfg.remap[i].physical));
    end
  endtask

  task automatic build_hot_rows();
    int base;
    hot_total = 0;
    case (test.hot_style)
      // Rows at the edges and around the remapped rows
      1: begin
        add_hot(0, 3, 0);
        add_hot(0, 3, 1);
        add_hot(0, 3, 2);
        add_hot(0, 3, 65535);
        add_hot(0, 3, 65534);
        add_hot(0, 3, 5);
        add_hot(0, 3, 300);
        add_hot(0, 3, 1000);
        add_hot(0, 3, 902);
        add_hot(0, 3, 40000);
        add_hot(0, 3, 39999);
        add_hot(0, 3, 3);
      end
      // Rows whose counters are shared with other hot rows, one in each hash,
      // so their estimates run ahead of their own ACTs
      2: begin
        for (int k = 0; k < 3; k++) begin
          base = rand_range(0, ROWS - 1);
          add_hot(k % NUM_RANKS, 7 + k, base);
          add_hot(k % NUM_RANKS, 7 + k, find_half_collision(base, 0));
          add_hot(k % NUM_RANKS, 7 + k, find_half_collision(base, 0));
          add_hot(k % NUM_RANKS, 7 + k, find_half_collision(base, 1));
        end
        add_hot(1, 20, hot_row[0]);
      end
      // More hot rows in one rank than the table holds, in two banks
      3: begin
        for (int k = 0; k < test.hot_count; k++) begin
          add_hot(0, (k % 2) * 9, 1000 + k * 11);
        end
      end
      // Neighbors of each other, so that refreshes trigger refreshes
      4: begin
        base = rand_range(100, 60000);
        for (int k = 0; k < test.hot_count; k++) begin
          add_hot(k % test.ranks_used, (k / 2) % 4, base + (k / 8) * 2);
        end
      end
      // Runs of adjacent rows in four banks, primed one below the threshold
      5: begin
        for (int chain = 0; chain < 4; chain++) begin
          base = rand_range(1000, 60000);
          for (int k = 0; k < test.prime_rows; k++) begin
            add_hot(chain % NUM_RANKS, 5 + chain, base + k);
          end
        end
      end
      // Five adjacent rows around an aggressor in rank 0, then one row in
      // each of four other banks, of alternating ranks
      6: begin
        base = rand_range(8, 120) * 512 + rand_range(8, 500);
        for (int k = -2; k <= 2; k++) add_hot(0, 5, base + k);
        add_hot(1, 9, rand_range(0, ROWS - 1));
        add_hot(0, 10, rand_range(0, ROWS - 1));
        add_hot(1, 12, rand_range(0, ROWS - 1));
        add_hot(0, 14, rand_range(0, ROWS - 1));
      end
      default: begin
        for (int k = 0; k < test.hot_count; k++) begin
          add_hot(rand_range(0, test.ranks_used - 1), rand_range(0, BANKS - 1), rand_range(
                  0, ROWS - 1));
        end
      end
    endcase
  endtask

  // Drive the inputs of one cycle
  task automatic drive_idle();
    row_bcast_valid = 1'b0;
    row_bcast = '0;
    rh_row_take = 1'b0;
  endtask

  task automatic drive_bank_state();
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      bank_state[b].open = table_open[b];
      bank_state[b].row  = ROW_W'(table_row[b]);
    end
  endtask

  // Legal command checks of the played scheduler
  function automatic bit act_legal(input int rank, input int bank);
    int b;
    b = bank_index(rank, bank);
    return !bank_open[b] && (cycle - bank_pre_at[b] >= test.trp) && (cycle - rank_act_at[rank] >= 2);
  endfunction

  function automatic bit pre_legal(input int rank, input int bank);
    int b;
    b = bank_index(rank, bank);
    return bank_open[b] && (cycle - bank_act_at[b] >= test.tras);
  endfunction

  // Pick one row command; the scheduler's own table follows at once
  task automatic pick_cmd(input bit is_act, input int rank, input int bank, input int row,
                          input bit tracker);
    int b;
    b = bank_index(rank, bank);
    if (test.name == trace_test && cycle >= trace_from && cycle <= trace_to) begin
      $display("  trace %0d: pick %s %s rank %0d bank %0d row %0d", cycle,
               tracker ? "tracker" : "host   ", is_act ? "ACT" : "PRE", rank, bank,
               is_act ? row : bank_row[b]);
    end
    pick_now.valid = 1'b1;
    pick_now.is_act = is_act;
    pick_now.rank = rank;
    pick_now.bank = bank;
    pick_now.row = is_act ? row : bank_row[b];
    pick_now.tracker = tracker;
    pick_now.open = bank_open[b];
    if (is_act) begin
      bank_open[b] = 1'b1;
      bank_row[b] = row;
      bank_act_at[b] = cycle;
      rank_act_at[rank] = cycle;
    end else begin
      bank_open[b]   = 1'b0;
      bank_pre_at[b] = cycle;
    end
  endtask

  // Drive the command picked in the cycle before, with the tracker's take
  task automatic drive_broadcast();
    drive_idle();
    bcast_counted = 1'b0;
    if (!picked.valid) return;
    row_bcast_valid = 1'b1;
    row_bcast.cmd = picked.is_act ? ROW_ACT : ROW_PRE;
    row_bcast.rank = RANK_W'(picked.rank);
    row_bcast.bg = BG_W'(picked.bank >> BANK_W);
    row_bcast.bank = BANK_W'(picked.bank);
    row_bcast.row = ROW_W'(picked.row);
    rh_row_take = picked.tracker;
    if (picked.is_act) begin
      bcast_counted = !picked.tracker ||
          (rhm_tracker_counted(picked.rank, picked.bank) != 0);
    end
  endtask

  // Tell the models of the broadcast command, after this cycle's checks
  task automatic apply_broadcast();
    int b;
    int result;
    int worst;
    if (!picked.valid) return;
    b = bank_index(picked.rank, picked.bank);
    if (test.name == trace_test && cycle >= trace_from && cycle <= trace_to) begin
      $display("  trace %0d: bcast %s %s rank %0d bank %0d row %0d%s", cycle,
               picked.tracker ? "tracker" : "host   ", picked.is_act ? "ACT" : "PRE",
               picked.rank, picked.bank, picked.row, bcast_counted ? ", counted" : "");
    end
    if (picked.tracker) begin
      result = rhm_tracker_cmd(cycle, int'(picked.is_act), picked.rank, picked.bank,
                               picked.row, int'(picked.open));
      if (result < 0) begin
        error(rhm_message());
        result = 0;
      end
      if (picked.is_act && (result[2] == bcast_counted)) begin
        error("tracker ACT told apart from the sweep differently before and after the take");
      end

      // Never a counted ACT before the verdict of the previous one to the bank
      if (picked.is_act && !result[2] && (cycle - bank_counted_at[b] <= 4)) begin
        error($sformatf(
              "tracker ACT to rank %0d bank %0d %0d cycles after its last counted ACT",
              picked.rank,
              picked.bank,
              cycle - bank_counted_at[b]
              ));
      end
      if (result[0]) mitigations_expected++;
      if (result[2] && rhm_sweep_clearing() != 0) clear_since = cycle;
      tracker_cmds++;
    end
    if (picked.is_act) begin
      worst = rhm_device_act(picked.rank, picked.bank, picked.row, cycle);
      if (worst != 0) begin
        error(rhm_message());
      end
      if (bcast_counted) begin
        bank_counted_at[b] = cycle;
        rhm_act(picked.rank, picked.bank, picked.row, cycle);
        counted_acts++;
      end
      table_open[b] = 1'b1;
      table_row[b]  = picked.row;
    end else begin
      table_open[b] = 1'b0;
    end
  endtask

  // Checks of the outputs against the model
  task automatic check_outputs(output bit release_seen);
    int expected_rank[2];
    int trigger;
    int estimate;
    int sweep_bank_index;
    logic [NUM_BANK_IDX-1:0] expected_block;
    release_seen = 1'b0;

    // Release of a swept bank once its counters are cleared
    sweep_bank_index = rhm_sweep_bank();
    if (rhm_sweep_clearing() != 0) begin
      if (!act_block[sweep_bank_index]) begin
        rhm_sweep_release();
        release_seen = 1'b1;
      end else if (cycle - clear_since > CLEAR_LIMIT) begin
        error($sformatf(
              "swept bank %0d still held %0d cycles after its last PRE",
              sweep_bank_index,
              cycle - clear_since
              ));
        clear_since = cycle;
      end
    end

    // Queue pressure, idle and sweep status
    // Sweep start, told by its pulse one cycle after the decision
    if (sweep) begin
      sweeps_seen++;
      if (rhm_sweep_start(cycle - 1) != 0) error(rhm_message());
    end
    if (sweeps_seen != rhm_stat(2)) begin
      error($sformatf("%0d sweep pulses, model %0d sweeps started", sweeps_seen, rhm_stat(2)));
      sweeps_seen = rhm_stat(2);
    end

    if (mitig_only !== (rhm_mitig_only(cycle, int'(bcast_counted)) != 0)) begin
      error($sformatf(
            "mitig_only %0b with %0d queued triggers, %0d verdicts pending and %0s counted ACT broadcast",
            mitig_only,
            rhm_queue_count(),
            rhm_pending_count(
                cycle
            ),
            bcast_counted ? "a" : "no"
            ));
    end

    // Every ACT of the host must leave four places for a neighbor refresh
    used_places = rhm_queue_count() + rhm_pending_count(cycle);
    if (bcast_counted && !picked.tracker && used_places > 3) begin
      error($sformatf(
            "host ACT of rank %0d counted with %0d places of the trigger queue used",
            picked.rank,
            used_places
            ));
    end
    if (bcast_counted && used_places == 3) edge_cycles++;
    if (rhm_sweep_clearing() == 0 && !release_seen) begin
      if (idle !== (rhm_idle(cycle) != 0))
        error($sformatf("idle %0b, model %0d", idle, rhm_idle(cycle)));
      if (sweep_active !== (rhm_sweep_busy() != 0))
        error($sformatf("sweep_active %0b", sweep_active));
    end
    if (mitig_only) mitig_only_cycles++;

    // Held banks, before this cycle's verdict takes effect
    rhm_block(cycle, expected_rank[0], expected_rank[1]);
    expected_block = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      expected_block[r*BANKS+:BANKS] = expected_rank[r];
    end
    if (act_block !== expected_block) begin
      error($sformatf("act_block %016h, model %016h", act_block, expected_block));
    end
    if (act_block != 0) blocked_cycles++;

    // Verdict of the ACT four cycles ago and its estimate
    estimate = rhm_verdict(cycle, trigger);
    if (estimate >= 0) begin
      if (!u_dut.u_count.o_est_valid) begin
        error("counted ACT has no verdict four cycles later");
      end else if (int'(u_dut.u_count.o_est) != estimate) begin
        error($sformatf("estimate %0d, model %0d", u_dut.u_count.o_est, estimate));
      end
    end else if (u_dut.u_count.o_est_valid) begin
      error("verdict without a counted ACT");
    end

    // Log records
    if (log_valid) begin
      int rank;
      int bank;
      int row;
      log_seen++;
      if (rhm_log_pop(rank, bank, row) == 0) begin
        error("log record that the model did not expect");
      end else if (log_rec.kind !== LOG_RH_SWEEP || int'(log_rec.rank) != rank ||
                   int'({log_rec.bg, log_rec.bank}) != bank || int'(log_rec.row) != row) begin
        error($sformatf(
              "log record kind %0d rank %0d bank %0d row %0d, model rank %0d bank %0d row %0d",
              log_rec.kind,
              log_rec.rank,
              {
                log_rec.bg, log_rec.bank
              },
              log_rec.row,
              rank,
              bank,
              row
              ));
      end
    end
    if (rhm_log_waiting() == 0) begin
      log_late_since = cycle;
    end else if (cycle - log_late_since > LOG_LIMIT) begin
      error("expected log record missing");
      log_late_since = cycle;
    end

    // Event pulses follow the command that completes a refresh by one cycle
    if (mitigation) mitigations_seen++;
    if (mitigations_seen != mitigations_expected) begin
      error($sformatf(
            "%0d neighbor refreshes seen, model %0d", mitigations_seen, mitigations_expected));
      mitigations_seen = mitigations_expected;
    end
  endtask

  // The tracker's request, picked with a random delay when the bank allows it.
  // In the cycle after its pick the tracker still shows the request, and the
  // scheduler refuses it.
  task automatic play_tracker(output bit taken);
    int rank;
    int bank;
    int row;
    bit is_act;
    bit legal;
    taken = 1'b0;
    if (!rh_row.valid) begin
      request_since = cycle;
      return;
    end
    if (picked.valid && picked.tracker) return;
    rank = int'(rh_row.addr.rank);
    bank = int'({rh_row.addr.bg, rh_row.addr.bank});
    row  = int'(rh_row.addr.row);
    if (rh_row.cmd == ROW_ACT) begin
      is_act = 1'b1;
      legal  = act_legal(rank, bank);
    end else if (rh_row.cmd == ROW_PRE) begin
      is_act = 1'b0;
      legal  = pre_legal(rank, bank);
    end else begin
      error($sformatf("tracker requests command %0d", rh_row.cmd));
      return;
    end
    if (rank >= NUM_RANKS) begin
      error("tracker request to a rank that is not built");
      return;
    end
    // A held bank changes only by the tracker's own commands, so a request
    // that does not fit the bank state is never right
    if (is_act == bank_open[bank_index(rank, bank)]) begin
      error($sformatf(
            "tracker requests %s of rank %0d bank %0d, which is %s",
            is_act ? "ACT" : "PRE",
            rank,
            bank,
            is_act ? "open" : "closed"
            ));
    end
    if (cycle - request_since > STALL_LIMIT) begin
      error($sformatf("tracker request waits %0d cycles", cycle - request_since));
      request_since = cycle;
    end
    if (!legal || !chance(test.take_rate)) return;
    request_since = cycle;
    taken = 1'b1;
    pick_cmd(is_act, rank, bank, row, 1'b1);
  endtask

  // Bring every hot row to one ACT below the threshold, the middle row of each
  // run last, and then give the middle rows their last ACTs back to back, so
  // that the refreshes of four runs cascade at once
  function automatic bit is_middle(input int k);
    return (k % test.prime_rows) == test.prime_rows / 2;
  endfunction

  task automatic prime_host();
    int pick;
    int b;
    pick = -1;
    for (int k = 0; k < hot_total; k++) begin
      if (pick < 0 && !is_middle(k) && prime_acts[k] < test.threshold - 1) pick = k;
    end
    for (int k = 0; k < hot_total; k++) begin
      if (pick < 0 && is_middle(k) && prime_acts[k] < test.threshold - 1) pick = k;
    end
    for (int k = 0; k < hot_total; k++) begin
      if (pick < 0 && is_middle(k) && prime_acts[k] < test.threshold) pick = k;
    end
    if (pick < 0) begin
      priming = 1'b0;
      return;
    end
    b = bank_index(hot_rank[pick], hot_bank[pick]);
    if (bank_open[b]) begin
      if (!act_block[b] && pre_legal(hot_rank[pick], hot_bank[pick])) begin
        pick_cmd(1'b0, hot_rank[pick], hot_bank[pick], 0, 1'b0);
      end
    end else if (!act_block[b] && !mitig_only && act_legal(hot_rank[pick], hot_bank[pick])) begin
      prime_acts[pick]++;
      host_acts++;
      pick_cmd(1'b1, hot_rank[pick], hot_bank[pick], hot_row[pick], 1'b0);
    end
  endtask

  // Prime every hot row one ACT below the trigger point, close their banks
  // and wait for the tracker to be idle. Then give the aggressor and the four
  // other rows their last ACTs as fast as the scheduler may, so the last two,
  // of different ranks, meet the queue with three places used and the ACT of
  // the cycle before in the broadcast.
  localparam int EDGE_LAST = 5;
  localparam int EDGE_ORDER[EDGE_LAST] = '{2, 5, 6, 7, 8};

  task automatic edge_host();
    int k;
    int b;
    bit legal;
    case (edge_step)
      0: begin
        k = -1;
        for (int h = 0; h < hot_total; h++) begin
          if (k < 0 && prime_acts[h] < test.threshold - 1) k = h;
        end
        if (k < 0) begin
          edge_step = 1;
          return;
        end
        b = bank_index(hot_rank[k], hot_bank[k]);
        if (bank_open[b]) begin
          if (!act_block[b] && pre_legal(hot_rank[k], hot_bank[k])) begin
            pick_cmd(1'b0, hot_rank[k], hot_bank[k], 0, 1'b0);
          end
        end else if (!act_block[b] && !mitig_only && act_legal(hot_rank[k], hot_bank[k])) begin
          prime_acts[k]++;
          host_acts++;
          pick_cmd(1'b1, hot_rank[k], hot_bank[k], hot_row[k], 1'b0);
        end
      end
      1: begin
        legal = 1'b1;
        for (int h = 0; h < hot_total; h++) begin
          b = bank_index(hot_rank[h], hot_bank[h]);
          if (bank_open[b]) begin
            legal = 1'b0;
            if (!pick_now.valid && !act_block[b] && pre_legal(hot_rank[h], hot_bank[h])) begin
              pick_cmd(1'b0, hot_rank[h], hot_bank[h], 0, 1'b0);
            end
          end
        end
        if (legal && !picked.valid && idle && rhm_idle(cycle) != 0) edge_step = 2;
      end
      default: begin
        if (edge_step - 2 >= EDGE_LAST) return;
        k = EDGE_ORDER[edge_step-2];
        b = bank_index(hot_rank[k], hot_bank[k]);
        legal = !act_block[b] && act_legal(hot_rank[k], hot_bank[k]);
        if (legal && !mitig_only) begin
          prime_acts[k]++;
          host_acts++;
          pick_cmd(1'b1, hot_rank[k], hot_bank[k], hot_row[k], 1'b0);
          edge_step++;
        end else if (legal && bcast_counted && used_places == 3 && picked.rank != hot_rank[k]) begin
          edge_refusals++;
        end
      end
    endcase
  endtask

  // Host traffic that honors the held banks and the mitigation-only state
  task automatic play_host();
    int rank;
    int bank;
    int row;
    int b;
    int pick;
    if (test.edge_pair) begin
      edge_host();
      return;
    end
    if (priming) begin
      prime_host();
      return;
    end
    if (!chance(test.act_rate)) return;
    if (chance(50)) begin
      // ACT of a hot or a random row
      if (hot_total > 0 && chance(test.hot_rate)) begin
        pick = rand_range(0, hot_total - 1);
        rank = hot_rank[pick];
        bank = hot_bank[pick];
        row  = hot_row[pick];
      end else begin
        rank = rand_range(0, test.ranks_used - 1);
        bank = rand_range(0, BANKS - 1);
        row  = rand_range(0, ROWS - 1);
      end
      b = bank_index(rank, bank);
      if (act_block[b] || mitig_only || !act_legal(rank, bank)) return;
      host_acts++;
      pick_cmd(1'b1, rank, bank, row, 1'b0);
    end else begin
      // PRE of an open bank that is not held, often one of a hot row
      if (hot_total > 0 && chance(test.hot_rate)) begin
        pick = rand_range(0, hot_total - 1);
        rank = hot_rank[pick];
        bank = hot_bank[pick];
      end else begin
        rank = rand_range(0, test.ranks_used - 1);
        bank = rand_range(0, BANKS - 1);
      end
      b = bank_index(rank, bank);
      if (act_block[b] || !pre_legal(rank, bank)) return;
      pick_cmd(1'b0, rank, bank, 0, 1'b0);
    end
  endtask

  // One test: reset, start-up clear, traffic, drain
  task automatic run_test();
    bit release_seen;
    bit taken;
    bit draining;
    longint traffic_end;
    longint drain_limit;
    longint ready_at;
    longint idle_run;
    errors = 0;
    mitigations_expected = 0;
    mitigations_seen = 0;
    sweeps_seen = 0;
    log_seen = 0;
    counted_acts = 0;
    host_acts = 0;
    tracker_cmds = 0;
    blocked_cycles = 0;
    mitig_only_cycles = 0;
    edge_cycles = 0;
    edge_refusals = 0;
    edge_step = 0;
    picked = '{default: 0};
    pick_now = '{default: 0};
    bcast_counted = 1'b0;
    used_places = 0;

    cfg.threshold = RH_THRESHOLD_W'(test.threshold);
    cfg.window = RH_WINDOW_W'(test.window);
    build_remap();
    build_hot_rows();
    priming = (test.prime_rows != 0);
    for (int k = 0; k < HOT_MAX; k++) prime_acts[k] = 0;
    $display(
        "test %s: threshold %0d, window %0d, tRAS %0d, tRP %0d, %0d hot rows, %0d traffic cycles",
        test.name, test.threshold, test.window, test.tras, test.trp, hot_total,
        test.traffic_cycles);

    // Reset with random banks open, as the scheduler might leave them
    drive_idle();
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      bank_open[b] = chance(30);
      bank_row[b] = rand_range(0, ROWS - 1);
      bank_act_at[b] = -100;
      bank_pre_at[b] = -100;
      bank_counted_at[b] = -100;
    end
    for (int r = 0; r < NUM_RANKS; r++) rank_act_at[r] = -100;
    table_open = bank_open;
    for (int b = 0; b < NUM_BANK_IDX; b++) table_row[b] = bank_row[b];
    drive_bank_state();
    rst_n = 1'b0;
    repeat (rand_range(2, 6)) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;
    start_cycle = 0;
    rhm_init(NUM_RANKS, test.threshold, test.window, start_cycle);
    for (int i = 0; i < RH_REMAP_ENTRIES; i++) begin
      rhm_set_remap(i, int'(cfg.remap[i].valid), int'(cfg.remap[i].logical),
                    int'(cfg.remap[i].physical));
    end
    log_late_since = 0;
    clear_since = 0;
    request_since = 0;

    // Start-up clear
    ready_at = -1;
    while (ready_at < 0 && cycle <= START_LIMIT) begin
      if (ready) ready_at = cycle;
      if (act_block != 0 || rh_row.valid || log_valid || mitigation || sweep) begin
        error("tracker active during its start-up clear");
      end
      @(posedge clk);
      #1;
      cycle++;
    end
    if (ready_at < 0) error("o_ready did not rise after the start-up clear");
    else if (ready_at < 2048) error($sformatf("o_ready rose after %0d cycles", ready_at));

    // Traffic, then drain until the tracker and the model are idle
    traffic_end = cycle + test.traffic_cycles;
    drain_limit = traffic_end + 4000000;
    draining = 1'b0;
    idle_run = 0;
    while (cycle < drain_limit && idle_run < 20 && errors < 20) begin
      // Broadcast the pick of the cycle before, let the outputs settle, check
      drive_broadcast();
      #1;
      check_outputs(release_seen);
      apply_broadcast();

      // Pick this cycle's row command
      pick_now.valid = 1'b0;
      play_tracker(taken);
      // Quiet stretches let counters age by whole windows
      if (!taken && !draining && !(test.idle_gaps != 0 && (cycle % test.idle_gaps) < (test.idle_gaps / 3)))
      begin
        play_host();
      end
      if (draining && !taken && !rh_row.valid && chance(5)) begin
        // Close banks that no request needs any more
        for (int b = 0; b < NUM_BANK_IDX; b++) begin
          if (!pick_now.valid && !act_block[b] && pre_legal(b / BANKS, b % BANKS)) begin
            pick_cmd(1'b0, b / BANKS, b % BANKS, 0, 1'b0);
          end
        end
      end
      if (cycle == traffic_end) draining = 1'b1;
      if (draining && idle && rhm_idle(cycle) != 0 && !rh_row.valid && !picked.valid &&
          !pick_now.valid)
        idle_run++;
      else idle_run = 0;
      if (cycle % PROGRESS_EVERY == 0) begin
        $display("  cycle %0d: %0d counted ACTs, %0d tracker commands, %0d refreshes, %0d sweeps",
                 cycle, counted_acts, tracker_cmds, mitigations_expected, rhm_stat(2));
      end
      @(posedge clk);
      #1;
      cycle++;
      picked = pick_now;
      drive_bank_state();
    end
    drive_idle();
    picked.valid = 1'b0;
    if (idle_run < 20) error("tracker did not become idle after the traffic");
    if (rhm_log_waiting() != 0) error("log records missing at the end");
    if (sweeps_seen != rhm_stat(2))
      error($sformatf("%0d sweep pulses, model %0d", sweeps_seen, rhm_stat(2)));

    $display("  %0d cycles: %0d host ACTs, %0d counted ACTs, %0d tracker commands, %0d log records",
             cycle, host_acts, counted_acts, tracker_cmds, log_seen);
    $display("  %0d cycles with a held bank, %0d with mitig_only", blocked_cycles,
             mitig_only_cycles);
    $display("  %0d counted ACTs broadcast with three places used, %0d ACTs of the other rank refused there",
             edge_cycles, edge_refusals);
    rhm_stats();

    // No trigger of the pair case may turn into a sweep
    if (test.edge_pair) begin
      if (edge_step - 2 < EDGE_LAST) error("the last ACTs of the hot rows were not all issued");
      if (edge_refusals == 0) error("no ACT of the other rank met the queue at its edge");
      if (rhm_stat(5) != 0) error($sformatf("%0d triggers turned into sweeps", rhm_stat(5)));
      if (rhm_stat(0) != rhm_stat(1) || rhm_stat(0) < 9) begin
        error($sformatf("%0d triggers and %0d neighbor refreshes, 9 or more each expected",
                        rhm_stat(0), rhm_stat(1)));
      end
    end
    if (errors == 0) begin
      passed++;
      $display("test %s passed", test.name);
    end else begin
      failed++;
      $display("test %s FAILED with %0d errors", test.name, errors);
    end
  endtask

  function automatic test_t make_test(input string name, input int threshold, input int window,
                                      input int traffic_cycles, input int hot_style,
                                      input int hot_count, input int remap_style);
    test_t t;
    t.name = name;
    t.threshold = threshold;
    t.window = window;
    t.traffic_cycles = traffic_cycles;
    t.act_rate = 70;
    t.take_rate = 60;
    t.tras = 2;
    t.trp = 2;
    t.hot_rate = 70;
    t.ranks_used = NUM_RANKS;
    t.remap_style = remap_style;
    t.hot_style = hot_style;
    t.hot_count = hot_count;
    t.idle_gaps = 0;
    t.prime_rows = 0;
    t.edge_pair = 1'b0;
    return t;
  endfunction

  // Test list, with thresholds and windows scaled down from the reset values
  initial begin
    test_t tests[$];
    test_t t;
    passed = 0;
    failed = 0;
    cycle = 0;
    cfg = '0;
    rst_n = 1'b0;
    drive_idle();
    bank_state = '0;
    $display("row-hammer tracker unit test, seed from the simulator");
    $display("periodic refresh is not played: the victim check counts the ACTs of the current and");
    $display("the previous window instead, which a refresh interval of at most RH_WINDOW allows");

    // Print the commands of one test in a cycle range, +trace=NAME +trace_from=N +trace_to=N
    trace_test = "";
    trace_from = 0;
    trace_to   = 0;
    void'($value$plusargs("trace=%s", trace_test));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));

    t = make_test("exact_threshold", 16, 0, 30000, 0, 6, 0);
    t.tras = rand_range(2, 5);
    t.trp = rand_range(2, 5);
    tests.push_back(t);
    t = make_test("remap_edges", 17, 0, 30000, 1, 0, 1);
    tests.push_back(t);
    t = make_test("collisions", 16, 0, 30000, 2, 0, 0);
    tests.push_back(t);
    t = make_test("threshold_off", 0, 97, 20000, 0, 4, 2);
    tests.push_back(t);
    t = make_test("window_roll", 20, 400, 40000, 0, 5, 0);
    t.idle_gaps = 1700;
    tests.push_back(t);
    t = make_test("epoch_wrap", 18, 150, 40000, 0, 3, 0);
    t.idle_gaps = 2000;
    t.act_rate = 40;
    tests.push_back(t);
    t = make_test("low_threshold", 5, 0, 20000, 0, 4, 0);
    tests.push_back(t);
    t = make_test("queue_pressure", 16, 0, 20000, 4, 32, 0);
    t.take_rate = 30;
    tests.push_back(t);
    t = make_test("cascade", 16, 0, 20000, 5, 0, 0);
    t.prime_rows = 9;
    t.take_rate = 90;
    tests.push_back(t);
    t = make_test("random_mix", 24, 3000, 60000, 0, 12, 2);
    t.tras = rand_range(2, 6);
    t.trp = rand_range(2, 6);
    tests.push_back(t);
    t = make_test("saturation", 0, 0, 700000, 0, 1, 0);
    t.act_rate = 100;
    t.hot_rate = 100;
    t.ranks_used = 1;
    tests.push_back(t);
    t = make_test("table_overflow", 16, 0, 20000, 3, 20, 0);
    t.ranks_used = 1;
    tests.push_back(t);
    t = make_test("rank_pair_edge", 16, 0, 8000, 6, 0, 0);
    t.tras = 5;
    t.take_rate = 100;
    t.edge_pair = 1'b1;
    tests.push_back(t);

    foreach (tests[k]) begin
      test = tests[k];
      run_test();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(0);
    $finish;
  end

endmodule
