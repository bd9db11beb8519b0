// Recovery engine testbench

// Testbench processes share queues and use blocking assignments on purpose.
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off BLKSEQ */
module tb_qz_recovery;
  import qz_pkg::*;
  import qz_ecc_pkg::*;

  localparam int unsigned SEED = 32'h5eed_1501;
  localparam int NUM_RANKS = 2;
  localparam int QUEUE_DEPTH = 4;
  localparam int NUM_PORTS = 3;
  localparam int LINE_BEAT_BITS = BEATS_PER_LINE * BEAT_BITS;
  localparam int MAX_REPORTS = 30;
  localparam int IDLE_LIMIT = 20000;
  localparam int ISO_LIMIT = 5000;
  localparam int RANDOM_ISOLATIONS = 800;
  localparam int LINE_POOL = 10;

  // Pattern A of the specification: data 0 and check byte 0x03 in every beat
  localparam logic [BEAT_BITS-1:0] PATTERN_BEAT = {8'h03, 32'h0};

  typedef logic [LINE_BEAT_BITS-1:0] raw_line_t;
  typedef logic [$bits(dram_addr_t)-1:0] line_key_t;

  // Faults of one line in the DRAM model
  typedef enum int {
    DEAD_ZERO,
    DEAD_ONE,
    DEAD_RANDOM
  } dead_mode_e;

  typedef struct {
    int         dead_device[2];
    dead_mode_e dead_mode[2];
    int         stuck_bit;
    bit         stuck_value;
    int         second_bit;
    bit         second_value;
    int         lane_device;
    int         lane_mask;
    int         invert_bit;
  } fault_t;

  // Steps of the running isolation as seen from outside
  typedef enum int {
    SEEN_NONE,
    SEEN_BLOCK,
    SEEN_READ_TAKE,
    SEEN_READ_DATA,
    SEEN_ZERO_WR_TAKE,
    SEEN_ZERO_RD_DATA,
    SEEN_ONE_WR_TAKE,
    SEEN_ONE_RD_DATA,
    SEEN_RESTORE_TAKE
  } seen_e;

  typedef struct {
    dram_addr_t addr;
    bit         scrub;
    bit         uncorr;
  } iso_entry_t;

  // Kinds of refusal
  typedef enum int {
    REFUSED_FULL,
    REFUSED_DRAIN,
    REFUSED_RESERVED
  } refusal_e;

  typedef struct {
    longint       cycle;
    rec_wr_data_t data;
  } wr_expect_t;

  typedef struct {
    longint cycle;
    int     index;
  } rd_pending_t;

  import "DPI-C" function void ecc_model_set_column(
    input int bit_index,
    input int column
  );
  import "DPI-C" function int ecc_model_check_bits(input int data);
  import "DPI-C" function void ecc_model_decode(
    input bit [LINE_BEAT_BITS-1:0] beats,
    input int mark_valid,
    input int mark_device,
    output bit [LINE_BITS-1:0] data,
    output int verdict,
    output int err_beat,
    output int err_syndrome,
    output int err_device
  );

  logic                             clk;
  logic                             rst_n;
  longint                           cycle;

  timing_t                          timing;
  dev_mark_t     [   NUM_RANKS-1:0] dev_mark;
  logic                             drain;
  bank_state_t   [NUM_BANK_IDX-1:0] bank_table;
  logic          [   NUM_PORTS-1:0] req_valid;
  iso_req_t      [   NUM_PORTS-1:0] req;
  logic          [   NUM_PORTS-1:0] req_ready;
  logic          [   NUM_PORTS-1:0] req_refused;
  aux_row_t                         rec_row;
  logic                             row_take;
  aux_col_t                         rec_col;
  logic                             col_take;
  line_bcast_t                      hold;
  logic                             wr_data_valid;
  rec_wr_data_t                     wr_data;
  logic                             dec_valid;
  dec_line_t                        dec_line;
  line_raw_t                        raw_line;
  line_bcast_t                      blk;
  line_bcast_t                      iso_done;
  hard_bit_t                        iso_bit;
  logic                             iso_busy;
  logic                             engine_idle;
  mark_set_t                        mark_set;
  logic                             log_valid;
  log_rec_t                         log_rec;
  subch_events_t                    events;

  // Scheduler model
  logic                             row_go;
  logic                             col_go;
  logic                             row_legal;
  logic                             col_legal;
  int                               take_percent;
  int                               bank_noise;

  // Results
  int                               passed;
  int                               failed;
  int                               reports;
  int unsigned                      rng_state;

  // DRAM and PHY model
  raw_line_t                        store            [line_key_t];
  fault_t                           faults           [line_key_t];
  rd_pending_t                      rd_pending_q     [         $];
  wr_expect_t                       wr_expect_q      [         $];
  int                               min_latency;
  int                               max_latency;
  int                               noise_percent;

  // Requesters
  iso_entry_t                       port_q           [ NUM_PORTS] [$];

  // Model of the queue and the running isolation
  iso_entry_t                       model_q          [         $];
  bit                               run_valid;
  iso_entry_t                       run;
  longint                           blk_start;
  seen_e                            seen;
  int                               col_index;
  int                               col_count;
  longint                           first_take;
  raw_line_t                        read_raw;
  dec_line_t                        read_dec;
  raw_line_t                        zero_back;
  iso_result_e                      exp_result;
  bit                               exp_mark;
  int                               exp_mark_device;
  bit                               exp_hard;
  hard_bit_t                        exp_iso_bit;
  bit                               exp_scrub_event;
  rec_wr_data_t                     exp_restore;
  int                               marks_seen;
  int                               hard_seen;
  int                               scrub_seen;
  log_rec_t                         exp_log_q        [         $];
  bit                               blk_prev;
  bit                               auto_unmark;
  bit                               stale_mark;

  // Software mark applied when the running isolation reaches a step
  seen_e                            soft_mark_at;
  int                               soft_mark_device;

  // Coverage of the results
  int                               result_count     [         8];
  int                               hard_cases       [         2] [2];
  int                               alias_seen       [         2];
  int                               merges;
  int                               drops;
  int                               refusals         [         3];
  int                               last_entry_takes;
  int                               isolations;

  qz_recovery #(
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_timing         (timing),
      .i_dev_mark       (dev_mark),
      .i_drain          (drain),
      .i_bank_state     (bank_table),
      .i_rmw_req_valid  (req_valid[0]),
      .i_rmw_req        (req[0]),
      .o_rmw_req_ready  (req_ready[0]),
      .i_host_req_valid (req_valid[1]),
      .i_host_req       (req[1]),
      .o_host_req_ready (req_ready[1]),
      .i_scrub_req_valid(req_valid[2]),
      .i_scrub_req      (req[2]),
      .o_scrub_req_ready(req_ready[2]),
      .o_rmw_req_refused  (req_refused[0]),
      .o_host_req_refused (req_refused[1]),
      .o_scrub_req_refused(req_refused[2]),
      .o_rec_row        (rec_row),
      .i_rec_row_take   (row_take),
      .o_rec_col        (rec_col),
      .i_rec_col_take   (col_take),
      .o_rec_hold       (hold),
      .o_wr_data_valid  (wr_data_valid),
      .o_wr_data        (wr_data),
      .i_dec_valid      (dec_valid),
      .i_dec_line       (dec_line),
      .i_raw_line       (raw_line),
      .o_blk            (blk),
      .o_iso_done       (iso_done),
      .o_iso_bit        (iso_bit),
      .o_iso_busy       (iso_busy),
      .o_idle           (engine_idle),
      .o_mark_set       (mark_set),
      .o_log_valid      (log_valid),
      .o_log_rec        (log_rec),
      .o_events         (events)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  `include "tb_ecc_common.svh"

  function automatic void record(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        $display("MISMATCH cycle %0d: %s", cycle, what);
        reports++;
      end
    end
  endfunction

  function automatic line_key_t key_of(dram_addr_t addr);
    return line_key_t'(addr);
  endfunction

  function automatic bank_idx_t bank_of(dram_addr_t addr);
    return {addr.rank, addr.bg, addr.bank};
  endfunction

  function automatic raw_line_t pattern_line(bit complement);
    raw_line_t beats;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      beats[k*BEAT_BITS+:BEAT_BITS] = complement ? ~PATTERN_BEAT : PATTERN_BEAT;
    end
    return beats;
  endfunction

  function automatic fault_t no_fault();
    fault_t fault;
    fault.dead_device = '{-1, -1};
    fault.dead_mode   = '{DEAD_ZERO, DEAD_ZERO};
    fault.stuck_bit    = -1;
    fault.stuck_value  = 1'b0;
    fault.second_bit   = -1;
    fault.second_value = 1'b0;
    fault.lane_device  = -1;
    fault.lane_mask    = 0;
    fault.invert_bit   = -1;
    return fault;
  endfunction

  // Line as the DRAM returns it, with its faults
  function automatic raw_line_t read_dram(dram_addr_t addr);
    raw_line_t beats;
    fault_t fault;
    if (!store.exists(key_of(addr))) begin
      store[key_of(addr)] = encode_line(random_line());
    end
    beats = store[key_of(addr)];
    fault = faults.exists(key_of(addr)) ? faults[key_of(addr)] : no_fault();
    for (int i = 0; i < 2; i++) begin
      if (fault.dead_device[i] >= 0) begin
        for (int k = 0; k < BEATS_PER_LINE; k++) begin
          case (fault.dead_mode[i])
            DEAD_ZERO: beats[k*BEAT_BITS+fault.dead_device[i]*DEVICE_BITS+:DEVICE_BITS] = '0;
            DEAD_ONE: beats[k*BEAT_BITS+fault.dead_device[i]*DEVICE_BITS+:DEVICE_BITS] = '1;
            default:
            beats[k*BEAT_BITS+fault.dead_device[i]*DEVICE_BITS+:DEVICE_BITS] =
                DEVICE_BITS'(next_random());
          endcase
        end
      end
    end
    if (fault.stuck_bit >= 0) begin
      beats[fault.stuck_bit] = fault.stuck_value;
    end
    if (fault.second_bit >= 0) begin
      beats[fault.second_bit] = fault.second_value;
    end
    if (fault.invert_bit >= 0) begin
      beats[fault.invert_bit] = !beats[fault.invert_bit];
    end
    if (fault.lane_device >= 0) begin
      for (int k = 0; k < BEATS_PER_LINE; k++) begin
        for (int l = 0; l < DEVICE_BITS; l++) begin
          if (fault.lane_mask[l]) begin
            beats[k*BEAT_BITS+fault.lane_device*DEVICE_BITS+l] = 1'b0;
          end
        end
      end
    end
    return beats;
  endfunction

  function automatic dec_line_t decode(raw_line_t beats, dev_mark_t mark, logic [RANK_W-1:0] rank);
    dec_line_t line;
    bit [LINE_BITS-1:0] data;
    int verdict;
    int err_beat;
    int err_syndrome;
    int err_device;
    ecc_model_decode(beats, int'(mark.valid), int'(mark.device), data, verdict, err_beat,
                     err_syndrome, err_device);
    line              = '0;
    line.src          = SRC_RECOVERY;
    line.idx          = WQ_IDX_W'(next_random());
    line.rank         = rank;
    line.erasure      = mark.valid;
    line.verdict      = verdict_e'(verdict[1:0]);
    line.err_beat     = BEAT_IDX_W'(err_beat);
    line.err_syndrome = SYNDROME_W'(err_syndrome);
    line.err_device   = DEVICE_W'(err_device);
    line.data         = data;
    return line;
  endfunction

  function automatic log_rec_t line_record(log_type_e kind, dram_addr_t addr);
    log_rec_t rec;
    rec      = '0;
    rec.kind = kind;
    rec.rank = addr.rank;
    rec.row  = addr.row;
    rec.bg   = addr.bg;
    rec.bank = addr.bank;
    rec.col  = addr.col;
    return rec;
  endfunction

  // Syndrome of one bit of a beat, from the model's check bits
  function automatic logic [SYNDROME_W-1:0] bit_syndrome(int position);
    if (position >= BEAT_DATA_BITS) begin
      return SYNDROME_W'(1) << (position - BEAT_DATA_BITS);
    end
    return SYNDROME_W'(ecc_model_check_bits(1 << position));
  endfunction

  // Error byte of a device whose syndrome equals the given one
  function automatic int device_error(int device, logic [SYNDROME_W-1:0] syndrome);
    for (int e = 1; e < (1 << DEVICE_BITS); e++) begin
      logic [SYNDROME_W-1:0] sum;
      sum = '0;
      for (int l = 0; l < DEVICE_BITS; l++) begin
        if (e[l]) begin
          sum ^= bit_syndrome(device * DEVICE_BITS + l);
        end
      end
      if (sum == syndrome) begin
        return e;
      end
    end
    return 0;
  endfunction

  // Classify the pattern test as the specification's table says
  task automatic classify(raw_line_t one_back);
    raw_line_t fail;
    raw_line_t corrected;
    int dev_bits[NUM_DEVICES];
    int fail_count;
    int fail_device;
    int fail_bit;
    int corrected_bit;
    bit single;
    bit uncorr;
    bit poison;
    log_rec_t rec;

    // A bit fails when it differs from the pattern in either read-back
    fail = (zero_back ^ pattern_line(1'b0)) | (one_back ^ pattern_line(1'b1));
    fail_count  = 0;
    fail_device = 0;
    fail_bit    = -1;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      dev_bits[d] = 0;
      for (int k = 0; k < BEATS_PER_LINE; k++) begin
        for (int l = 0; l < DEVICE_BITS; l++) begin
          if (fail[k*BEAT_BITS+d*DEVICE_BITS+l]) begin
            dev_bits[d]++;
            fail_bit = k * BEAT_BITS + d * DEVICE_BITS + l;
          end
        end
      end
      if (dev_bits[d] != 0) begin
        fail_count++;
        fail_device = d;
      end
    end

    // The corrected bit is where the step 2 line differs from its own correction
    single = read_dec.verdict == VERDICT_CORRECTED;
    uncorr = read_dec.verdict == VERDICT_UNCORR;
    corrected_bit = -1;
    if (single) begin
      corrected = encode_line(read_dec.data) ^ read_raw;
      record($countones(corrected) == 1, "step 2 correction is not one bit");
      for (int b = 0; b < LINE_BEAT_BITS; b++) begin
        if (corrected[b]) begin
          corrected_bit = b;
        end
      end
    end

    exp_mark    = 1'b0;
    exp_hard    = 1'b0;
    exp_iso_bit = '0;
    exp_restore = '0;
    poison      = 1'b0;
    if (fail_count == 0) begin
      exp_result = ISO_TRANSIENT;
      poison     = uncorr;
    end else if (fail_count == 1 && dev_bits[fail_device] == 1) begin
      exp_result = ISO_HARD_BIT;
      exp_hard   = 1'b1;
      poison     = uncorr;
    end else if (fail_count == 1) begin
      // A correction outside the failing device is written back, unless the
      // failing lanes of its beat could hold an error with the same syndrome
      bit outside;
      outside = single && (corrected_bit % BEAT_BITS) / DEVICE_BITS != fail_device;
      if (outside) begin
        int beat;
        int error;
        beat  = corrected_bit / BEAT_BITS;
        error = device_error(fail_device, bit_syndrome(corrected_bit % BEAT_BITS));
        record(error != 0, "no error byte of the failing device has the corrected syndrome");
        poison = 1'b1;
        for (int l = 0; l < DEVICE_BITS; l++) begin
          if (error[l] && !fail[beat*BEAT_BITS+fail_device*DEVICE_BITS+l]) begin
            poison = 1'b0;
          end
        end
        alias_seen[int'(poison)]++;
      end else begin
        exp_restore.raw   = 1'b1;
        exp_restore.beats = read_raw;
      end
      if (dev_mark[run.addr.rank].valid) begin
        exp_result = ISO_SKIPPED;
      end else begin
        exp_result      = ISO_MARKED;
        exp_mark        = 1'b1;
        exp_mark_device = fail_device;
      end
    end else begin
      exp_result = ISO_MULTI;
      poison     = 1'b1;
    end
    if (!exp_restore.raw) begin
      exp_restore.beats[LINE_BITS-1:0] = poison ? poison_line() : read_dec.data;
    end

    // Records of the classification, the write-back and the result
    if (exp_mark) begin
      rec        = line_record(LOG_DEV_MARKED, run.addr);
      rec.device = DEVICE_W'(exp_mark_device);
      exp_log_q.push_back(rec);
    end
    // Name the failing bit at the end only when step 2 corrected it
    if (exp_hard && single && corrected_bit == fail_bit) begin
      exp_iso_bit.beat   = BEAT_IDX_W'(fail_bit / BEAT_BITS);
      exp_iso_bit.column = bit_syndrome(fail_bit % BEAT_BITS);
    end
    if (exp_hard) begin
      rec          = line_record(LOG_HARD_BIT, run.addr);
      rec.device   = DEVICE_W'((fail_bit % BEAT_BITS) / DEVICE_BITS);
      rec.beat     = BEAT_IDX_W'(fail_bit / BEAT_BITS);
      rec.syndrome = bit_syndrome(fail_bit % BEAT_BITS);
      exp_log_q.push_back(rec);
      hard_cases[int'(single && corrected_bit == fail_bit)][int'(uncorr)]++;
    end
    exp_scrub_event = 1'b0;
    if (poison) begin
      exp_log_q.push_back(line_record(run.scrub ? LOG_SCRUB_POISON : LOG_POISON_SET, run.addr));
      exp_scrub_event = run.scrub;
    end else if (!exp_restore.raw && run.scrub) begin
      exp_log_q.push_back(line_record(LOG_SCRUB_FIX, run.addr));
      exp_scrub_event = 1'b1;
    end
    rec        = line_record(LOG_ISO_RESULT, run.addr);
    rec.result = exp_result;
    if (exp_mark) begin
      rec.device = DEVICE_W'(exp_mark_device);
    end
    exp_log_q.push_back(rec);
    col_count = 6;
  endtask

  // Verdict of step 2: skip or clean ends the isolation there
  task automatic step2_done(dec_line_t line);
    log_rec_t rec;
    read_dec = line;
    if (line.erasure || dev_mark[run.addr.rank].valid) begin
      exp_result = ISO_SKIPPED;
    end else if (line.verdict == VERDICT_CLEAN || line.verdict == VERDICT_POISON) begin
      exp_result = ISO_CLEAN;
    end else begin
      col_count = 6;
      return;
    end
    col_count  = 1;
    rec        = line_record(LOG_ISO_RESULT, run.addr);
    rec.result = exp_result;
    exp_log_q.push_back(rec);
  endtask

  // Whether the scheduler may take the requests of this cycle
  always_comb begin
    bank_state_t state;
    state     = bank_table[bank_of(rec_row.addr)];
    row_legal = rec_row.cmd == ROW_ACT ? !state.open : rec_row.cmd == ROW_PRE && state.open;
    state     = bank_table[bank_of(rec_col.addr)];
    col_legal = state.open && state.row == rec_col.addr.row;
  end

  assign row_take = rst_n && rec_row.valid && row_go && row_legal;
  assign col_take = rst_n && rec_col.valid && col_go && col_legal;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Scheduler: random takes, the bank table, and banks moved by higher requesters
  always @(posedge clk) begin
    row_go <= int'(next_random() % 100) < take_percent;
    col_go <= int'(next_random() % 100) < take_percent;
    if (row_take) begin
      bank_table[bank_of(rec_row.addr)].open <= rec_row.cmd == ROW_ACT;
      bank_table[bank_of(rec_row.addr)].row  <= rec_row.addr.row;
    end else if (col_take && next_random() % 4 == 0) begin
      bank_table[bank_of(rec_col.addr)].open <= 1'b0;
    end else if (bank_noise != 0 && int'(next_random() % 1000) < bank_noise) begin
      bank_idx_t bank;
      bank = (run_valid && next_random() % 2 == 0) ? bank_of(run.addr) : BANK_IDX_W'(next_random());
      bank_table[bank].open <= !bank_table[bank].open;
      bank_table[bank].row  <= next_random() % 2 == 0 ? run.addr.row : ROW_W'(next_random());
    end
  end

  // PHY model: decoded lines of the engine's reads, and lines of other sources
  always @(posedge clk) begin
    dec_valid <= 1'b0;
    dec_line  <= '0;
    if (rst_n && rd_pending_q.size() != 0 && rd_pending_q[0].cycle == cycle + 1) begin
      raw_line_t   beats;
      dec_line_t   line;
      rd_pending_t pending;
      pending = rd_pending_q.pop_front();
      beats = read_dram(run.addr);
      line = decode(beats, pending.index == 0 && !stale_mark ? dev_mark[run.addr.rank] : '0,
                    run.addr.rank);
      dec_valid <= 1'b1;
      dec_line  <= line;
      raw_line  <= beats;
      if (pending.index == 0) begin
        read_raw = beats;
      end else if (pending.index == 2) begin
        zero_back = beats;
      end
    end else if (rst_n && int'(next_random() % 100) < noise_percent) begin
      dec_line_t line;
      line = decode(
        encode_line(
          random_line()
        ) ^ (LINE_BEAT_BITS'(next_random()) << 300),
        '0,
        RANK_W'(next_random())
      );
      line.src = src_e'(next_random() % 3);
      line.erasure = next_random() % 2 == 0;
      dec_valid <= 1'b1;
      dec_line  <= line;
      raw_line  <= {LINE_BEAT_BITS / 32{next_random()}};
    end
  end

  // Check the engine against the model, one cycle at a time
  always @(posedge clk) begin
    if (rst_n) begin
      bit model_busy;
      bit merged_new;
      bit match[NUM_PORTS];
      model_busy = run_valid || model_q.size() != 0;
      record(iso_busy == model_busy, $sformatf("busy %0b, model %0b", iso_busy, model_busy));
      record(engine_idle == (!model_busy && wr_expect_q.size() == 0), $sformatf(
             "idle %0b with model busy %0b and %0d writes due",
             engine_idle,
             model_busy,
             wr_expect_q.size()
             ));
      record(
          events.iso_done == iso_done.valid && !events.scrub_pass && !events.rh_mitigation &&
                 !events.rh_sweep,
          "event pulses");

      // Start of an isolation: the oldest queued line, blocked at once
      if (blk.valid && !blk_prev) begin
        if (model_q.size() == 0) begin
          record(1'b0, "block without a queued isolation");
        end else begin
          run = model_q.pop_front();
          record(blk.addr == run.addr, "isolation of a line out of order");
        end
        run_valid       = 1'b1;
        blk_start       = cycle;
        seen            = SEEN_BLOCK;
        col_index       = 0;
        col_count       = 1;
        first_take      = -1;
        marks_seen      = 0;
        hard_seen       = 0;
        scrub_seen      = 0;
        exp_mark        = 1'b0;
        exp_hard        = 1'b0;
        exp_iso_bit     = '0;
        exp_scrub_event = 1'b0;
        isolations++;
        exp_log_q.push_back(line_record(LOG_ISO_START, run.addr));
      end
      if (blk.valid) begin
        record(run_valid && blk.addr == run.addr, "block of another line");
      end else if (run_valid && !iso_done.valid) begin
        record(1'b0, "block dropped before the release");
      end
      blk_prev = blk.valid;

      // Stop at once when an isolation hangs, so that the run ends with its result
      if (run_valid && cycle - blk_start > ISO_LIMIT) begin
        record(1'b0, $sformatf("isolation still running %0d cycles after its block", ISO_LIMIT));
        finish_run();
      end

      // Requests of the engine
      record(!(rec_row.valid && rec_col.valid), "row and column request at once");
      if (rec_row.valid || rec_col.valid) begin
        record(run_valid && blk.valid && rd_pending_q.size() == 0,
               "command request outside an isolation or with a read outstanding");
        record(hold.valid && hold.addr == run.addr, "request without the hold of its line");
      end
      if (hold.valid) begin
        record(blk.valid && hold.addr == run.addr, "hold outside the block");
      end
      if (rec_row.valid) begin
        record(rec_row.addr == run.addr, "row request for another line");
      end
      if (rec_col.valid) begin
        record(rec_col.addr == run.addr, "column request for another line");
      end
      if (row_take || col_take) begin
        if (first_take < 0) begin
          first_take = cycle;
          record(cycle >= blk_start + longint'(timing.wl) + 2, $sformatf(
                 "first command %0d cycles after the block, T_WL %0d", cycle - blk_start, timing.wl
                 ));
        end
      end
      if (row_take) begin
        record(rec_row.cmd == ROW_ACT ? rec_row.addr.row == run.addr.row : 1'b1,
               "ACT of another row");
      end

      // Column commands in the order of the steps
      if (col_take) begin
        bit expect_raw;
        col_cmd_e expect_cmd;
        expect_cmd = (col_index == 1 || col_index == 3 || col_index == 5) ? COL_WR : COL_RD;
        expect_raw = col_index == 5 ? exp_restore.raw : col_index != 0;
        record(col_index < col_count, $sformatf("column command %0d of %0d", col_index, col_count));
        record(rec_col.cmd == expect_cmd && rec_col.raw == expect_raw, $sformatf(
               "step %0d: %s raw %0b, expected %s raw %0b",
               col_index,
               rec_col.cmd.name(),
               rec_col.raw,
               expect_cmd.name(),
               expect_raw
               ));
        if (rec_col.cmd == COL_RD) begin
          rd_pending_q.push_back('{
                                 cycle:
                                 cycle
                                 + longint'(
                                 min_latency
                                 ) + longint'(
                                 next_random() % (max_latency - min_latency + 1)
                                 ),
                                 index: col_index});
        end else begin
          rec_wr_data_t data;
          data = exp_restore;
          if (col_index != 5) begin
            data.raw   = 1'b1;
            data.beats = pattern_line(col_index == 3);
          end
          wr_expect_q.push_back('{cycle: cycle + 2, data: data});
        end
        case (col_index)
          0: seen = SEEN_READ_TAKE;
          1: seen = SEEN_ZERO_WR_TAKE;
          3: seen = SEEN_ONE_WR_TAKE;
          5: seen = SEEN_RESTORE_TAKE;
          default: ;
        endcase
        col_index++;
      end

      // Lines delivered to the engine this cycle
      if (dec_valid && dec_line.src == SRC_RECOVERY) begin
        case (col_index)
          1: begin
            seen = SEEN_READ_DATA;
            step2_done(dec_line);
          end
          3: seen = SEEN_ZERO_RD_DATA;
          5: begin
            seen = SEEN_ONE_RD_DATA;
            classify(raw_line);
          end
          default: record(1'b0, "recovery line out of step");
        endcase
      end

      // Write data two cycles after the take, then into the DRAM
      if (wr_expect_q.size() != 0 && wr_expect_q[0].cycle == cycle) begin
        wr_expect_t expected;
        expected = wr_expect_q.pop_front();
        record(
            wr_data_valid && wr_data.raw == expected.data.raw && (wr_data.raw ?
               wr_data.beats == expected.data.beats :
               wr_data.beats[LINE_BITS-1:0] == expected.data.beats[LINE_BITS-1:0]),
            $sformatf("write data raw %0b, expected raw %0b", wr_data.raw, expected.data.raw));
        store[key_of(run.addr)] = wr_data.raw ? wr_data.beats :
            encode_line(wr_data.beats[LINE_BITS-1:0]);
      end else begin
        record(!wr_data_valid, "write data without a WR");
      end

      // Marks go to the register model for the next cycle
      if (mark_set.valid) begin
        marks_seen++;
        record(
            run_valid && exp_mark && mark_set.rank == run.addr.rank &&
                   int'(mark_set.device) == exp_mark_device,
            $sformatf("mark of device %0d in rank %0d", mark_set.device, mark_set.rank));
        record(!dev_mark[mark_set.rank].valid, "mark set over a marked rank");
        dev_mark[mark_set.rank] <= '{valid: 1'b1, device: mark_set.device};
      end
      hard_seen += int'(events.hard_bit);
      scrub_seen += int'(events.scrub_fix);
      record(!events.hard_bit || iso_done.valid, "hard-bit event outside the release cycle");
      if ((events.hard_bit || events.scrub_fix) && !run_valid) begin
        record(1'b0, "event outside an isolation");
      end

      // Records in the order of the steps
      if (log_valid) begin
        if (exp_log_q.size() == 0) begin
          record(1'b0, $sformatf("unexpected record %s", log_rec.kind.name()));
        end else begin
          log_rec_t expected;
          expected = exp_log_q.pop_front();
          record(log_rec == expected, $sformatf("record %p, expected %p", log_rec, expected));
        end
      end

      // End of the isolation
      if (iso_done.valid) begin
        record(run_valid && iso_done.addr == run.addr, "end of an isolation that does not run");
        record(col_index == col_count, $sformatf(
               "isolation ended after %0d of %0d column commands", col_index, col_count));
        record(marks_seen == int'(exp_mark), $sformatf(
               "%0d marks, expected %0d", marks_seen, exp_mark));
        record(hard_seen == int'(exp_hard) && scrub_seen == int'(exp_scrub_event), $sformatf(
               "hard-bit events %0d, scrub events %0d", hard_seen, scrub_seen));
        record(events.hard_bit == exp_hard, $sformatf(
               "hard-bit event %0b in the release cycle, expected %0b", events.hard_bit, exp_hard));
        record(exp_iso_bit.column != '0 ? iso_bit == exp_iso_bit : iso_bit.column == '0, $sformatf(
               "hard bit beat %0d column %02h at the end of %s, expected beat %0d column %02h",
               iso_bit.beat,
               iso_bit.column,
               exp_result.name(),
               exp_iso_bit.beat,
               exp_iso_bit.column
               ));
        result_count[int'(exp_result)]++;
        run_valid = 1'b0;
        if (auto_unmark) begin
          dev_mark <= '0;
        end
        seen = SEEN_NONE;
      end

      // Requests taken this cycle, in priority order, each compared with the
      // queue as it was before the cycle
      merged_new = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        match[p] = run_valid && req[p].addr == run.addr;
        foreach (model_q[i]) begin
          match[p] |= model_q[i].addr == req[p].addr;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit refuse;
        refuse = 1'b0;
        if (req_valid[p] && req_ready[p]) begin
          if (match[p]) begin
            merges++;
          end else begin
            record(!merged_new, "two requests queued in one cycle");
            merged_new = 1'b1;

            // The last free entry is kept for lines read uncorrectable twice
            if (drain && p != 0) begin
              refuse = 1'b1;
              refusals[REFUSED_DRAIN]++;
            end else if (model_q.size() >= QUEUE_DEPTH) begin
              refuse = 1'b1;
              refusals[REFUSED_FULL]++;
            end else if (model_q.size() == QUEUE_DEPTH - 1 && !req[p].uncorr) begin
              refuse = 1'b1;
              refusals[REFUSED_RESERVED]++;
            end else begin
              if (model_q.size() == QUEUE_DEPTH - 1) last_entry_takes++;
              model_q.push_back('{addr: req[p].addr, scrub: p == 2, uncorr: req[p].uncorr});
            end
            if (refuse) drops++;
          end
        end else if (req_valid[p] && !match[p] && !merged_new) begin
          record(1'b0, $sformatf("request on port %0d refused with no other taken", p));
        end else if (req_valid[p] && match[p]) begin
          record(1'b0, $sformatf("request on port %0d for a queued line refused", p));
        end
        record(req_refused[p] == refuse, $sformatf(
               "port %0d refused %0b, model %0b", p, req_refused[p], refuse));
      end
    end else begin
      blk_prev = 1'b0;
    end
  end

  // Requesters: each port offers its lines in turn and holds one until it is taken
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!rst_n) begin
        req_valid[p] <= 1'b0;
      end else if (!req_valid[p] || req_ready[p]) begin
        if (port_q[p].size() != 0 && next_random() % 2 == 0) begin
          iso_entry_t entry;
          entry = port_q[p].pop_front();
          req_valid[p] <= 1'b1;
          req[p].addr   <= entry.addr;
          req[p].src    <= p == 0 ? ISO_SRC_RMW : p == 1 ? ISO_SRC_HOST : ISO_SRC_SCRUB;
          req[p].uncorr <= entry.uncorr;
        end else begin
          req_valid[p] <= 1'b0;
        end
      end
    end
  end

  // Software marks at a chosen step of the running isolation
  always @(posedge clk) begin
    if (rst_n && soft_mark_at != SEEN_NONE && seen == soft_mark_at) begin
      dev_mark[run.addr.rank] <= '{valid: 1'b1, device: DEVICE_W'(soft_mark_device)};
      soft_mark_at = SEEN_NONE;
    end
  end

  function automatic dram_addr_t random_addr();
    dram_addr_t addr;
    addr.rank = RANK_W'(next_random() % NUM_RANKS);
    addr.row  = ROW_W'(next_random());
    addr.bg   = BG_W'(next_random());
    addr.bank = BANK_W'(next_random());
    addr.col  = COL_W'(next_random());
    return addr;
  endfunction

  // Give a line fresh data and the named faults
  function automatic void set_line(dram_addr_t addr, fault_t fault, line_data_t data);
    store[key_of(addr)]  = encode_line(data);
    faults[key_of(addr)] = fault;
  endfunction

  function automatic fault_t dead(int device, dead_mode_e mode);
    fault_t fault;
    fault                = no_fault();
    fault.dead_device[0] = device;
    fault.dead_mode[0]   = mode;
    return fault;
  endfunction

  function automatic fault_t stuck(int position, bit value);
    fault_t fault;
    fault             = no_fault();
    fault.stuck_bit   = position;
    fault.stuck_value = value;
    return fault;
  endfunction

  function automatic fault_t random_fault();
    fault_t fault;
    fault = no_fault();
    case (next_random() % 8)
      0: ;
      7: begin
        fault = no_fault();
        fault.invert_bit = int'(next_random() % LINE_BEAT_BITS);
        if (next_random() % 2 == 0) begin
          fault.stuck_bit   = int'(next_random() % LINE_BEAT_BITS);
          fault.stuck_value = next_random() % 2 == 0;
        end
      end
      6: begin
        fault = stuck(int'(next_random() % LINE_BEAT_BITS), next_random() % 2 == 0);
        fault.second_bit = int'(next_random() % LINE_BEAT_BITS);
        fault.second_value = next_random() % 2 == 0;
      end
      1: fault = dead(int'(next_random() % NUM_DEVICES), dead_mode_e'(next_random() % 3));
      2, 3: fault = stuck(int'(next_random() % LINE_BEAT_BITS), next_random() % 2 == 0);
      4: begin
        fault = dead(int'(next_random() % NUM_DEVICES), dead_mode_e'(next_random() % 3));
        fault.dead_device[1] = (fault.dead_device[0] + 1 + int'(next_random() % 4)) % NUM_DEVICES;
        fault.dead_mode[1] = dead_mode_e'(next_random() % 3);
      end
      default: begin
        fault = dead(int'(next_random() % NUM_DEVICES), dead_mode_e'(next_random() % 3));
        fault.stuck_bit = int'(next_random() % LINE_BEAT_BITS);
        fault.stuck_value = next_random() % 2 == 0;
      end
    endcase
    return fault;
  endfunction

  // Flip stored bits once, as a soft error would
  function automatic void flip(dram_addr_t addr, int position);
    void'(read_dram(addr));
    store[key_of(addr)][position] = !store[key_of(addr)][position];
  endfunction

  task automatic request(int port, dram_addr_t addr, bit uncorr = 1'b0);
    port_q[port].push_back('{addr: addr, scrub: port == 2, uncorr: uncorr});
  endtask

  task automatic wait_idle(string what);
    int waited;
    waited = 0;
    while ((run_valid || model_q.size() != 0 || port_q[0].size() != 0 || port_q[1].size() != 0 ||
            port_q[2].size() != 0 || req_valid != '0 || !engine_idle) && waited < IDLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    record(waited < IDLE_LIMIT, $sformatf("%s: engine not idle after %0d cycles", what, waited));
    if (waited >= IDLE_LIMIT) begin
      finish_run();
    end
    record(exp_log_q.size() == 0, $sformatf("%s: %0d records missing", what, exp_log_q.size()));
    exp_log_q.delete();
  endtask

  // One isolation of a line with a known outcome
  task automatic run_one(string what, int port, dram_addr_t addr, iso_result_e expected);
    int count_before;
    count_before = result_count[int'(expected)];
    request(port, addr);
    wait_idle(what);
    record(result_count[int'(expected)] == count_before + 1, $sformatf(
           "%s: result is not %s", what, expected.name()));
  endtask

  task automatic clear_marks();
    @(posedge clk);
    dev_mark <= '0;
    @(posedge clk);
  endtask

  // Each fault kind once, with the result that the specification's table gives
  task automatic run_directed();
    dram_addr_t addr;
    line_data_t data;
    fault_t fault;
    $display("directed: one isolation per fault kind");

    addr = random_addr();
    set_line(addr, no_fault(), random_line());
    run_one("clean line", 1, addr, ISO_CLEAN);

    addr = random_addr();
    data = random_line();
    set_line(addr, no_fault(), data);
    flip(addr, 77);
    run_one("transient single-bit flip", 1, addr, ISO_TRANSIENT);
    record(store[key_of(addr)] == encode_line(data), "transient flip not written back corrected");

    addr = random_addr();
    set_line(addr, no_fault(), random_line());
    flip(addr, 3 * BEAT_BITS + 2);
    flip(addr, 3 * BEAT_BITS + 9);
    run_one("transient double-bit flip", 0, addr, ISO_TRANSIENT);
    record(store[key_of(addr)] == encode_line(poison_line()), "uncorrectable line not poisoned");

    // One stuck cell at each polarity, with step 2 corrected at that cell,
    // corrected at another bit, and uncorrectable
    for (int value = 0; value < 2; value++) begin
      addr = random_addr();
      data = random_line();
      data[5*BEAT_DATA_BITS+12] = !value;
      set_line(addr, stuck(5 * BEAT_BITS + 12, value), data);
      run_one($sformatf("data cell stuck at %0d", value), 1, addr, ISO_HARD_BIT);
      record(store[key_of(addr)] == encode_line(data), "hard bit not written back corrected");
      run_one("stuck data cell again", 0, addr, ISO_HARD_BIT);

      addr = random_addr();
      data = random_line();
      while (encode_line(data) [9*BEAT_BITS+35] == value) begin
        data = random_line();
      end
      set_line(addr, stuck(9 * BEAT_BITS + 35, value), data);
      run_one($sformatf("check-bit cell stuck at %0d", value), 2, addr, ISO_HARD_BIT);

      addr = random_addr();
      data = random_line();
      data[2*BEAT_DATA_BITS+7] = value;
      set_line(addr, stuck(2 * BEAT_BITS + 7, value), data);
      flip(addr, 11 * BEAT_BITS + 30);
      run_one("stuck cell and a flip of another bit", 1, addr, ISO_HARD_BIT);
      record(read_dec.verdict == VERDICT_CORRECTED, "flip of another bit: step 2 not a correction");
      record(store[key_of(addr)] == encode_line(data),
             "correction of another bit not written back");

      // A check bit of device 4 in beat 2 and a flip of device 0 in beat 9
      addr = random_addr();
      data = random_line();
      while (encode_line(data) [2*BEAT_BITS+33] == value) begin
        data = random_line();
      end
      set_line(addr, stuck(2 * BEAT_BITS + 33, value), data);
      flip(addr, 9 * BEAT_BITS + 3);
      run_one("stuck check bit and a flip in another beat", 0, addr, ISO_HARD_BIT);
      record(read_dec.verdict == VERDICT_UNCORR, "stuck bit and flip: step 2 not uncorrectable");
      record(store[key_of(addr)] == encode_line(poison_line()),
             "uncorrectable line with one failing bit not poisoned");
      record(!dev_mark[addr.rank].valid, "one failing bit marked its device");
    end

    // A cell that reads inverted fails in both read-backs, as one bit
    addr = random_addr();
    data = random_line();
    fault = no_fault();
    fault.invert_bit = 13 * BEAT_BITS + 26;
    set_line(addr, fault, data);
    run_one("cell that reads inverted", 1, addr, ISO_HARD_BIT);
    record(store[key_of(addr)] == encode_line(data), "inverted cell not written back corrected");

    // Two stuck cells of device 2, which step 2 sees in two beats
    addr = random_addr();
    data = random_line();
    fault = stuck(3 * BEAT_BITS + 2 * DEVICE_BITS + 1, !data[3*BEAT_DATA_BITS+17]);
    fault.second_bit = 10 * BEAT_BITS + 2 * DEVICE_BITS + 6;
    fault.second_value = !data[10*BEAT_DATA_BITS+22];
    set_line(addr, fault, data);
    run_one("two stuck cells of one device", 1, addr, ISO_MARKED);
    record(read_dec.verdict == VERDICT_UNCORR, "two stuck cells: step 2 not uncorrectable");
    record(dev_mark[addr.rank].valid && dev_mark[addr.rank].device == 3'd2,
           "two stuck cells: device 2 not marked");
    record(store[key_of(addr)] == read_raw, "two stuck cells: raw line not written back");
    clear_marks();

    // The same cells holding their values, and a flip of device 0 that step 2
    // corrects: the corrected data is written back, marked or skipped
    for (int skip = 0; skip < 2; skip++) begin
      addr = random_addr();
      data = random_line();
      fault = stuck(3 * BEAT_BITS + 2 * DEVICE_BITS + 1, data[3*BEAT_DATA_BITS+17]);
      fault.second_bit = 10 * BEAT_BITS + 2 * DEVICE_BITS + 6;
      fault.second_value = data[10*BEAT_DATA_BITS+22];
      set_line(addr, fault, data);
      flip(addr, 6 * BEAT_BITS + 4);
      if (skip != 0) begin
        soft_mark_at     = SEEN_ZERO_WR_TAKE;
        soft_mark_device = 2;
      end
      run_one(skip != 0 ? "flip outside a failing device, rank marked meanwhile" :
                  "flip outside a failing device", 1, addr, skip != 0 ? ISO_SKIPPED : ISO_MARKED);
      record(read_dec.verdict == VERDICT_CORRECTED, "flip outside a device: step 2 not a correction");
      record(store[key_of(addr)] == encode_line(data),
             "correction outside the failing device not written back");
      clear_marks();
    end

    // A dead device that reads its own data, and a flip of device 0: the flip
    // and an error of the dead device give the same syndrome
    addr = random_addr();
    data = random_line();
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      data[k*BEAT_DATA_BITS+3*DEVICE_BITS+:DEVICE_BITS] = '0;
    end
    set_line(addr, dead(3, DEAD_ZERO), data);
    flip(addr, 7 * BEAT_BITS + 5);
    run_one("unseen dead device and a flip in another device", 1, addr, ISO_MARKED);
    record(read_dec.verdict == VERDICT_CORRECTED, "unseen dead device: step 2 not a correction");
    record(store[key_of(addr)] == encode_line(poison_line()),
           "correction that the failing device could explain not poisoned");
    clear_marks();

    // Stuck lanes of device 2 whose error in one beat has the syndrome of bit 5
    begin
      int error;
      addr  = random_addr();
      data  = '0;
      error = device_error(2, bit_syndrome(5));
      data[7*BEAT_DATA_BITS+2*DEVICE_BITS+:DEVICE_BITS] = DEVICE_BITS'(error);
      data[12*BEAT_DATA_BITS+:BEAT_DATA_BITS] = 32'h0010_0081;
      fault = no_fault();
      fault.lane_device = 2;
      fault.lane_mask = error;
      set_line(addr, fault, data);
      run_one("stuck lanes aliasing to a bit of another device", 0, addr, ISO_MARKED);
      record(read_dec.verdict == VERDICT_CORRECTED && read_dec.data != data,
             "stuck lanes: step 2 not a wrong correction");
      record(store[key_of(addr)] == encode_line(poison_line()),
             "aliased correction written back as data");
      clear_marks();
    end

    // One stuck cell in each of two devices
    addr = random_addr();
    data = random_line();
    fault = stuck(4 * BEAT_BITS + 9, !data[4*BEAT_DATA_BITS+9]);
    fault.second_bit = 8 * BEAT_BITS + 36;
    fault.second_value = !encode_line(data) [8*BEAT_BITS+36];
    set_line(addr, fault, data);
    run_one("one stuck cell in each of two devices", 0, addr, ISO_MULTI);
    record(store[key_of(addr)] == encode_line(poison_line()), "two failing devices not poisoned");

    addr = random_addr();
    data = random_line();
    set_line(addr, stuck(40, data[32]), data);
    run_one("stuck cell holding its own value", 1, addr, ISO_CLEAN);

    for (int d = 0; d < NUM_DEVICES; d++) begin
      for (int mode = 0; mode < 3; mode++) begin
        addr      = random_addr();
        addr.rank = RANK_W'(d % NUM_RANKS);
        set_line(addr, dead(d, dead_mode_e'(mode)), random_line());
        run_one($sformatf("device %0d dead, mode %0d", d, mode), mode, addr, ISO_MARKED);
        record(dev_mark[addr.rank].valid && dev_mark[addr.rank].device == DEVICE_W'(d),
               "mark not set for the dead device");

        // A second line of the marked rank is skipped
        addr.col = addr.col + 1'b1;
        set_line(addr, dead(d, dead_mode_e'(mode)), random_line());
        run_one("line of a marked rank", 1, addr, ISO_SKIPPED);
        clear_marks();
      end
    end

    // Two failing devices: the step 2 correction cannot be trusted
    addr = random_addr();
    fault = dead(2, DEAD_ZERO);
    fault.stuck_bit = 3;
    fault.stuck_value = 1'b1;
    set_line(addr, fault, random_line());
    run_one("dead device and a stuck cell in another", 1, addr, ISO_MULTI);
    record(store[key_of(addr)] == encode_line(poison_line()), "several devices not poisoned");

    // A dead device that step 2 cannot see, and a correction in another device
    addr = random_addr();
    data = random_line();
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      data[k*BEAT_DATA_BITS+DEVICE_BITS+:DEVICE_BITS] = '0;
    end
    fault = dead(1, DEAD_ZERO);
    fault.stuck_bit = 6 * BEAT_BITS + 20;
    fault.stuck_value = !data[6*BEAT_DATA_BITS+20];
    set_line(addr, fault, data);
    run_one("hidden dead device and a correction", 0, addr, ISO_MULTI);
    record(read_dec.verdict == VERDICT_CORRECTED, "hidden dead device: step 2 not a correction");
    record(store[key_of(addr)] == encode_line(poison_line()),
           "several devices after a correction not poisoned");

    addr = random_addr();
    fault = dead(0, DEAD_ONE);
    fault.dead_device[1] = 4;
    fault.dead_mode[1] = DEAD_RANDOM;
    set_line(addr, fault, random_line());
    run_one("two dead devices", 0, addr, ISO_MULTI);

    // Scrub isolations give scrub records
    addr = random_addr();
    data = random_line();
    set_line(addr, no_fault(), data);
    flip(addr, 600);
    run_one("scrub correction", 2, addr, ISO_TRANSIENT);
    addr = random_addr();
    set_line(addr, no_fault(), random_line());
    flip(addr, 0);
    flip(addr, 1);
    run_one("scrub poison", 2, addr, ISO_TRANSIENT);

    // A mark written before step 2 skips the isolation
    addr = random_addr();
    set_line(addr, dead(1, DEAD_RANDOM), random_line());
    dev_mark[addr.rank] <= '{valid: 1'b1, device: 3'd1};
    run_one("rank marked before step 2", 1, addr, ISO_SKIPPED);
    clear_marks();

    // A mark that arrives while the step 2 line is in flight, decoded without it
    addr = random_addr();
    set_line(addr, dead(4, DEAD_RANDOM), random_line());
    stale_mark       = 1'b1;
    soft_mark_at     = SEEN_READ_TAKE;
    soft_mark_device = 4;
    run_one("rank marked with step 2 in flight", 1, addr, ISO_SKIPPED);
    stale_mark = 1'b0;
    clear_marks();

    // A mark written during the pattern steps stops the engine's own mark
    for (int step = int'(SEEN_READ_DATA); step <= int'(SEEN_ONE_WR_TAKE); step++) begin
      addr = random_addr();
      set_line(addr, dead(3, DEAD_ZERO), random_line());
      soft_mark_at     = seen_e'(step);
      soft_mark_device = 1;
      run_one($sformatf("rank marked at step %0d", step), 1, addr, ISO_SKIPPED);
      record(store[key_of(addr)] == read_raw && dev_mark[addr.rank].device == 3'd1,
             "software mark replaced or saved line not written back");
      clear_marks();
    end
  endtask

  // Many isolations of a small pool of lines from all ports, with random faults
  task automatic run_random(int count);
    dram_addr_t pool[LINE_POOL];
    $display("random: %0d requests over %0d lines, T_WL %0d, takes %0d%%", count, LINE_POOL,
             timing.wl, take_percent);
    for (int i = 0; i < LINE_POOL; i++) begin
      pool[i] = random_addr();
    end
    for (int n = 0; n < count; n++) begin
      int line;
      int port;
      line = int'(next_random() % LINE_POOL);
      port = int'(next_random() % NUM_PORTS);
      if (!run_valid || run.addr != pool[line]) begin
        bit queued;
        queued = 1'b0;
        foreach (model_q[i]) begin
          queued |= model_q[i].addr == pool[line];
        end
        if (!queued) begin
          set_line(pool[line], random_fault(), random_line());
          if (next_random() % 3 == 0) begin
            flip(pool[line], int'(next_random() % LINE_BEAT_BITS));
          end
        end
      end
      request(port, pool[line], next_random() % 3 == 0);
      repeat (next_random() % 40) @(posedge clk);
    end
    wait_idle("random requests");
    clear_marks();
  endtask

  // Queue overflow, merges and one request per cycle on every port
  task automatic run_queue();
    dram_addr_t first;
    dram_addr_t addr;
    int drops_before;
    $display("queue: full queue, merges and same-cycle requests");
    take_percent = 10;
    first = random_addr();
    set_line(first, dead(2, DEAD_ONE), random_line());
    request(1, first);
    while (!run_valid) @(posedge clk);

    // Eight new lines while the first one runs: the queue fills and the rest are refused
    drops_before = drops;
    for (int i = 0; i < 8; i++) begin
      addr = random_addr();
      set_line(addr, no_fault(), random_line());
      request(i % NUM_PORTS, addr);
      if (i == 1) begin
        request(2, addr);
        request(0, first);
      end
    end
    while (port_q[0].size() != 0 || port_q[1].size() != 0 || port_q[2].size() != 0) begin
      @(posedge clk);
    end
    record(drops > drops_before, "full queue dropped nothing");
    take_percent = 60;
    wait_idle("full queue");
    clear_marks();
  endtask

  // Offer one request on the host port and wait until the engine takes it
  task automatic offer(dram_addr_t addr, bit uncorr);
    request(1, addr, uncorr);
    while (port_q[1].size() != 0) @(posedge clk);
    @(posedge clk);
    while (req_valid[1] && !req_ready[1]) @(posedge clk);
    @(posedge clk);
  endtask

  // The last free entry of the queue takes only lines read uncorrectable twice
  task automatic run_reserve();
    dram_addr_t lines[7];
    int reserved_before;
    int full_before;
    int last_before;
    int merges_before;
    $display("reserve: the last free entry is kept for uncorrectable lines");
    for (int i = 0; i < 7; i++) begin
      lines[i] = random_addr();
      set_line(lines[i], no_fault(), random_line());
      flip(lines[i], int'(next_random() % LINE_BEAT_BITS));
    end
    reserved_before = refusals[REFUSED_RESERVED];
    full_before     = refusals[REFUSED_FULL];
    last_before     = last_entry_takes;
    merges_before   = merges;

    // Hold the scheduler so that the first isolation keeps running
    take_percent = 0;
    offer(lines[0], 1'b0);
    while (!run_valid) @(posedge clk);

    // Queue three corrected lines and see the fourth refused
    for (int i = 1; i <= 3; i++) offer(lines[i], 1'b0);
    record(model_q.size() == 3, $sformatf("%0d lines queued, expected 3", model_q.size()));
    offer(lines[4], 1'b0);
    record(refusals[REFUSED_RESERVED] == reserved_before + 1,
           "corrected line with one entry free not refused");

    // Merge a corrected request for a queued line
    offer(lines[2], 1'b0);
    record(merges == merges_before + 1, "request for a queued line not merged");

    // Queue an uncorrectable line in the last entry, and see the next one find the queue full
    offer(lines[5], 1'b1);
    record(last_entry_takes == last_before + 1, "uncorrectable line refused the last entry");
    offer(lines[6], 1'b1);
    record(refusals[REFUSED_FULL] == full_before + 1, "uncorrectable line with the queue full not refused");
    take_percent = 60;
    wait_idle("reserve");
  endtask

  // Queued isolations finish in a drain, and only RMW requests are taken
  task automatic run_drain();
    dram_addr_t addr;
    int count_before;
    int refused_before;
    $display("drain: queued isolations finish, host and scrub requests are refused");
    count_before   = isolations;
    refused_before = refusals[REFUSED_DRAIN];

    // Queue two lines before the drain, with the scheduler held
    take_percent = 0;
    for (int i = 0; i < 2; i++) begin
      addr = random_addr();
      set_line(addr, no_fault(), random_line());
      flip(addr, int'(next_random() % LINE_BEAT_BITS));
      offer(addr, 1'b0);
    end
    drain = 1'b1;
    for (int i = 0; i < 3; i++) begin
      addr = random_addr();
      set_line(addr, no_fault(), random_line());
      flip(addr, int'(next_random() % LINE_BEAT_BITS));
      request(i, addr, 1'b1);
    end
    take_percent = 60;
    wait_idle("drain");
    record(isolations == count_before + 3, $sformatf(
           "%0d isolations in the drain, expected 3", isolations - count_before));
    record(refusals[REFUSED_DRAIN] == refused_before + 2, $sformatf(
           "%0d requests refused in the drain, expected 2", refusals[REFUSED_DRAIN] - refused_before));
    drain = 1'b0;
  endtask

  // Reset at each step of an isolation, then one more isolation runs normally
  task automatic run_reset(string name, seen_e step, int delay, bit hold_takes = 1'b0);
    dram_addr_t addr;
    $display("reset in step %s", name);
    addr = random_addr();
    set_line(addr, dead(int'(next_random() % NUM_DEVICES), DEAD_ONE), random_line());
    request(1, addr);

    // Count from the middle of the cycle after the step was seen, so that the
    // reset is sampled at the end of that cycle plus the delay
    while (seen != step) @(negedge clk);
    if (hold_takes) begin
      take_percent = 0;
    end
    repeat (delay) @(negedge clk);
    rst_n <= 1'b0;
    take_percent = 60;
    @(posedge clk);

    // Forget everything that the reset clears
    model_q.delete();
    rd_pending_q.delete();
    wr_expect_q.delete();
    exp_log_q.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_q[p].delete();
    end
    run_valid = 1'b0;
    seen      = SEEN_NONE;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    dev_mark <= '0;
    repeat (3) @(posedge clk);
    record(
        !blk.valid && !iso_busy && engine_idle && !rec_row.valid && !rec_col.valid &&
               !wr_data_valid && !log_valid && !mark_set.valid && !hold.valid,
        "engine not idle after reset");

    addr = random_addr();
    set_line(addr, no_fault(), random_line());
    flip(addr, 200);
    run_one("isolation after reset", 0, addr, ISO_TRANSIENT);
  endtask

  function automatic void finish_run();
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "recovery engine test failed");
  endfunction

  initial begin
    int unsigned plus_seed;
    passed    = 0;
    failed    = 0;
    reports   = 0;
    rng_state = SEED;
    if ($value$plusargs("seed=%d", plus_seed)) begin
      rng_state = SEED ^ (plus_seed * 32'h9e37_79b9);
    end
    rst_n            = 1'b0;
    timing           = '0;
    timing.wl        = 8'd5;
    dev_mark         = '0;
    drain            = 1'b0;
    req_valid        = '0;
    req              = '0;
    dec_valid        = 1'b0;
    dec_line         = '0;
    raw_line         = '0;
    row_go           = 1'b0;
    col_go           = 1'b0;
    take_percent     = 60;
    bank_noise       = 0;
    min_latency      = 3;
    max_latency      = 12;
    noise_percent    = 10;
    run_valid        = 1'b0;
    seen             = SEEN_NONE;
    blk_prev         = 1'b0;
    auto_unmark      = 1'b0;
    stale_mark       = 1'b0;
    soft_mark_at     = SEEN_NONE;
    soft_mark_device = 0;
    merges           = 0;
    drops            = 0;
    refusals         = '{0, 0, 0};
    last_entry_takes = 0;
    isolations       = 0;
    for (int i = 0; i < 8; i++) begin
      result_count[i] = 0;
    end
    hard_cases = '{'{0, 0}, '{0, 0}};
    alias_seen = '{0, 0};
    for (int b = 0; b < BEAT_BITS; b++) begin
      ecc_model_set_column(b, int'(ECC_H_COLS[b]));
    end
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      bank_table[b].open = next_random() % 2 == 0;
      bank_table[b].row  = ROW_W'(next_random());
    end
    $display("recovery engine test, seed %08h", rng_state);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_directed();
    run_queue();
    run_reserve();

    // Random traffic over the range of T_WL, take rates and bank moves
    for (int round = 0; round < 4; round++) begin
      timing.wl    = 8'(4 + next_random() % 13);
      take_percent = (round == 0) ? 100 : 20 + int'(next_random() % 70);
      bank_noise   = (round < 2) ? 0 : 20;
      max_latency  = (round == 3) ? 40 : 12;

      // Unmark after most isolations, so that most lines see a rank without a mark
      auto_unmark  = round != 1;
      run_random(RANDOM_ISOLATIONS / 4);
    end
    bank_noise  = 0;
    max_latency = 12;
    auto_unmark = 1'b0;
    timing.wl   = 8'd16;
    run_drain();

    // Reset in every step, found from the commands and lines seen outside
    run_reset("BLOCK", SEEN_BLOCK, int'(next_random() % 3));
    run_reset("READ", SEEN_READ_TAKE, 0);
    run_reset("ZERO_WR", SEEN_READ_DATA, int'(next_random() % 2));
    run_reset("ZERO_RD", SEEN_ZERO_WR_TAKE, 1);
    run_reset("ONE_WR", SEEN_ZERO_RD_DATA, int'(next_random() % 2));
    run_reset("ONE_RD", SEEN_ONE_WR_TAKE, 1);
    run_reset("CLASSIFY, first cycle", SEEN_ONE_RD_DATA, 0);
    run_reset("CLASSIFY, second cycle", SEEN_ONE_RD_DATA, 1);
    run_reset("RESTORE", SEEN_ONE_RD_DATA, 6, 1'b1);
    run_reset("RELEASE", SEEN_RESTORE_TAKE, 0);

    $display(
        "%0d isolations: clean %0d, transient %0d, hard bit %0d, marked %0d, several %0d, skipped %0d; %0d merged, %0d dropped",
        isolations, result_count[0], result_count[1], result_count[2], result_count[3],
        result_count[4], result_count[5], merges, drops);
    for (int r = 0; r <= int'(ISO_SKIPPED); r++) begin
      record(result_count[r] != 0, $sformatf("no isolation with result %0d", r));
    end
    record(merges != 0, "no request was merged");
    $display(
        "hard bits: %0d with step 2 corrected at the bit, %0d corrected elsewhere, %0d uncorrectable",
        hard_cases[1][0], hard_cases[0][0], hard_cases[0][1]);
    record(hard_cases[1][0] != 0 && hard_cases[0][0] != 0 && hard_cases[0][1] != 0,
           "a kind of hard single-bit fault was never seen");
    $display("corrections outside a failing device: %0d written back, %0d poisoned",
             alias_seen[0], alias_seen[1]);
    record(alias_seen[0] != 0 && alias_seen[1] != 0,
           "a correction outside a failing device was never written back or poisoned");
    $display(
        "refused: %0d with the queue full, %0d host and scrub requests in the drain, %0d corrected lines with one entry free",
        refusals[REFUSED_FULL], refusals[REFUSED_DRAIN], refusals[REFUSED_RESERVED]);
    record(refusals[REFUSED_FULL] != 0 && refusals[REFUSED_DRAIN] != 0 &&
               refusals[REFUSED_RESERVED] != 0, "a kind of refusal was never seen");
    $display("%0d uncorrectable lines took the last free entry", last_entry_takes);
    record(last_entry_takes != 0, "no uncorrectable line took the last free entry");
    if (failed != 0) begin
      finish_run();
    end
    $finish;
  end

  // Print a passing result last, after the simulator's own end-of-run lines
  final begin
    if (failed == 0) begin
      $display("%0d passed, %0d failed", passed, failed);
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on MULTIDRIVENPROC */
