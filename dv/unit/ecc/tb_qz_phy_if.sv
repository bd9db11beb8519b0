// PHY interface testbench

// Testbench processes share queues and use blocking assignments on purpose.
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off BLKSEQ */
module tb_qz_phy_if;
  import qz_pkg::*;
  import qz_ecc_pkg::*;

  localparam int unsigned SEED = 32'h0bad_f00d;
  localparam int NUM_RANKS = 2;
  localparam int RD_DEPTH = 32;
  localparam int LINE_BEAT_BITS = BEATS_PER_LINE * BEAT_BITS;
  localparam int MAX_REPORTS = 20;
  localparam int TRAFFIC_CYCLES = 3000;
  localparam int WL_VALUES[4] = '{4, 5, 7, 16};

  typedef logic [LINE_BEAT_BITS-1:0] raw_line_t;

  typedef struct {
    longint       cycle;
    bit           rec;
    wr_data_t     data;
    rec_wr_data_t rec_data;
  } wr_sched_t;

  typedef struct {
    longint    cycle;
    raw_line_t beats;
  } wr_due_t;

  typedef struct {
    longint    cycle;
    raw_line_t beats;
  } rd_return_t;

  typedef struct {
    src_e                src;
    logic [WQ_IDX_W-1:0] idx;
    logic [RANK_W-1:0]   rank;
    logic [BG_W-1:0]     bg;
    logic [BANK_W-1:0]   bank;
    logic [COL_W-1:0]    col;
    logic [ROW_W-1:0]    row;
    bit                  raw;
    raw_line_t           beats;
  } rd_issue_t;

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

  logic                          clk;
  logic                          rst_n;
  longint                        cycle;

  timing_t                       timing;
  dev_mark_t    [ NUM_RANKS-1:0] dev_mark;
  logic                          phy_init_done;
  logic                          init_done;
  logic                          phy_idle;
  row_issue_t                    row_issue;
  col_issue_t                    col_issue;
  logic                          wr_data_valid;
  wr_data_t                      wr_data;
  logic                          rec_wr_data_valid;
  rec_wr_data_t                  rec_wr_data;
  line_raw_t                     raw_line;
  logic                          rd_credit_ok;
  logic                          dec_valid;
  dec_line_t                     dec_line;
  logic                          log_valid;
  log_rec_t                      log_rec;
  logic                          phy_row_valid;
  logic         [           3:0] phy_row_cmd;
  logic         [    RANK_W-1:0] phy_row_rank;
  logic         [      BG_W-1:0] phy_row_bg;
  logic         [    BANK_W-1:0] phy_row_bank;
  logic         [     ROW_W-1:0] phy_row_row;
  logic                          phy_col_valid;
  logic                          phy_col_wr;
  logic                          phy_col_ap;
  logic         [    RANK_W-1:0] phy_col_rank;
  logic         [      BG_W-1:0] phy_col_bg;
  logic         [    BANK_W-1:0] phy_col_bank;
  logic         [     COL_W-1:0] phy_col_col;
  logic                          phy_wrdata_valid;
  logic         [PHY_DATA_W-1:0] phy_wrdata;
  logic                          phy_rddata_valid;
  logic         [PHY_DATA_W-1:0] phy_rddata;

  int                            passed;
  int                            failed;
  int                            reports;
  int unsigned                   rng_state;
  int                            rd_latency;
  int                            outstanding;
  logic         [     ROW_W-1:0] open_row          [NUM_RANKS*BANKS_PER_RANK];
  logic                          wr_second_due;

  wr_sched_t                     wr_sched_q        [                       $];
  wr_due_t                       wr_due_q          [                       $];
  rd_issue_t                     rd_sent_q         [                       $];
  rd_issue_t                     rd_port_q         [                       $];
  rd_return_t                    rd_return_q       [                       $];
  rd_issue_t                     rd_expect_q       [                       $];
  longint                        rd_started_q      [                       $];
  log_rec_t                      log_expect_q      [                       $];
  row_issue_t                    row_expect;
  row_issue_t                    last_row;
  // The source and index of a column command do not reach the port.
  /* verilator lint_off UNUSEDSIGNAL */
  col_issue_t                    col_expect;
  /* verilator lint_on UNUSEDSIGNAL */
  longint                        rd_last_end;
  raw_line_t                     stray_beats;
  logic                          stray_pending;
  bit                            stray_allowed;
  int                            stray_seen;
  int                            dead_device;
  int                            mark_changes;
  bit                            mark_toggle;
  bit                            rd_first_real;
  int                            rec_outstanding;
  dev_mark_t    [ NUM_RANKS-1:0] mark_first_q      [                       $];

  qz_phy_if #(
      .NUM_RANKS(NUM_RANKS),
      .RD_DEPTH(RD_DEPTH)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_timing           (timing),
      .i_dev_mark         (dev_mark),
      .i_phy_init_done    (phy_init_done),
      .o_init_done        (init_done),
      .o_idle             (phy_idle),
      .i_row_issue        (row_issue),
      .i_col_issue        (col_issue),
      .i_wr_data_valid    (wr_data_valid),
      .i_wr_data          (wr_data),
      .i_rec_wr_data_valid(rec_wr_data_valid),
      .i_rec_wr_data      (rec_wr_data),
      .o_rd_credit_ok     (rd_credit_ok),
      .o_dec_valid        (dec_valid),
      .o_dec_line         (dec_line),
      .o_raw_line         (raw_line),
      .o_log_valid        (log_valid),
      .o_log_rec          (log_rec),
      .o_phy_row_valid    (phy_row_valid),
      .o_phy_row_cmd      (phy_row_cmd),
      .o_phy_row_rank     (phy_row_rank),
      .o_phy_row_bg       (phy_row_bg),
      .o_phy_row_bank     (phy_row_bank),
      .o_phy_row_row      (phy_row_row),
      .o_phy_col_valid    (phy_col_valid),
      .o_phy_col_wr       (phy_col_wr),
      .o_phy_col_ap       (phy_col_ap),
      .o_phy_col_rank     (phy_col_rank),
      .o_phy_col_bg       (phy_col_bg),
      .o_phy_col_bank     (phy_col_bank),
      .o_phy_col_col      (phy_col_col),
      .o_phy_wrdata_valid (phy_wrdata_valid),
      .o_phy_wrdata       (phy_wrdata),
      .i_phy_rddata_valid (phy_rddata_valid),
      .i_phy_rddata       (phy_rddata)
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

  // Position of a random bit of one beat
  function automatic int random_bit(int beat);
    return beat * BEAT_BITS + int'(next_random() % BEAT_BITS);
  endfunction

  // Raw beats of a recovery write: a pattern, a codeword line or any bits
  function automatic raw_line_t random_raw();
    raw_line_t beats;
    case (next_random() % 4)
      0: beats = '0;
      1: beats = '1;
      2: beats = encode_line(random_line());
      default: begin
        for (int k = 0; k < LINE_BEAT_BITS / 32; k++) begin
          beats[k*32+:32] = next_random();
        end
      end
    endcase
    return beats;
  endfunction

  // A read line with a random fault
  function automatic raw_line_t read_line(logic [RANK_W-1:0] rank);
    raw_line_t beats;
    int kind;
    kind  = int'(next_random() % 10);
    beats = encode_line(kind == 9 ? poison_line() : random_line());
    if (kind == 5 || kind == 6) begin
      beats ^= LINE_BEAT_BITS'(1) << random_bit(int'(next_random() % BEATS_PER_LINE));
    end else if (kind == 7) begin
      int beat;
      beat = int'(next_random() % BEATS_PER_LINE);
      beats ^= LINE_BEAT_BITS'(1) << random_bit(beat);
      beats ^= LINE_BEAT_BITS'(1) << random_bit((beat + 1) % BEATS_PER_LINE);
    end else if (kind == 8 && (dev_mark[rank].valid || dead_device >= 0)) begin
      int device;
      device = (dead_device >= 0) ? dead_device : int'(dev_mark[rank].device);
      for (int k = 0; k < BEATS_PER_LINE; k++) begin
        beats[k*BEAT_BITS+device*DEVICE_BITS+:DEVICE_BITS] = DEVICE_BITS'(next_random());
      end
    end
    return beats;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Write queue and recovery engine models: data two cycles after the take
  always @(posedge clk) begin
    wr_data_valid     <= 1'b0;
    wr_data           <= '0;
    rec_wr_data_valid <= 1'b0;
    rec_wr_data       <= '0;
    if (wr_sched_q.size() != 0 && wr_sched_q[0].cycle == cycle + 1) begin
      if (wr_sched_q[0].rec) begin
        rec_wr_data_valid <= 1'b1;
        rec_wr_data       <= wr_sched_q[0].rec_data;
      end else begin
        wr_data_valid <= 1'b1;
        wr_data       <= wr_sched_q[0].data;
      end
      void'(wr_sched_q.pop_front());
    end
  end

  // PHY read model: two cycles per RD, in order
  always @(posedge clk) begin
    phy_rddata_valid <= 1'b0;
    phy_rddata       <= '0;
    rd_first_real    <= 1'b0;
    if (stray_pending) begin
      phy_rddata_valid <= 1'b1;
      phy_rddata <= (rd_last_end == cycle) ? stray_beats[LINE_BEAT_BITS-1:PHY_DATA_W] :
          stray_beats[PHY_DATA_W-1:0];
    end else if (rd_return_q.size() != 0) begin
      if (rd_return_q[0].cycle == cycle + 1) begin
        phy_rddata_valid <= 1'b1;
        phy_rddata       <= rd_return_q[0].beats[PHY_DATA_W-1:0];
        rd_first_real    <= 1'b1;
      end else if (rd_return_q[0].cycle == cycle) begin
        phy_rddata_valid <= 1'b1;
        phy_rddata       <= rd_return_q[0].beats[LINE_BEAT_BITS-1:PHY_DATA_W];
        void'(rd_return_q.pop_front());
      end
    end
  end

  // Check the command ports and the write data
  always @(posedge clk) begin
    if (rst_n) begin
      record(
          phy_row_valid == (row_expect.cmd != ROW_NOP) && (!phy_row_valid ||
             (phy_row_cmd == row_expect.cmd && phy_row_rank == row_expect.rank &&
              phy_row_bg == row_expect.bg && phy_row_bank == row_expect.bank &&
              phy_row_row == row_expect.row)),
          "row command port");
      record(
          phy_col_valid == col_expect.valid && (!phy_col_valid ||
             (phy_col_wr == (col_expect.cmd == COL_WR) && phy_col_ap == col_expect.ap &&
              phy_col_rank == col_expect.rank && phy_col_bg == col_expect.bg &&
              phy_col_bank == col_expect.bank && phy_col_col == col_expect.col)),
          "column command port");
      record(init_done == phy_init_done, "init done passes through");

      // Schedule the data of each WR and RD seen on the port
      if (phy_col_valid && !phy_col_wr) begin
        rd_issue_t sent;
        longint start;
        sent  = rd_sent_q.pop_front();
        start = cycle + 1 + longint'(rd_latency) + longint'(int'(next_random() % 3));
        if (start <= rd_last_end) begin
          start = rd_last_end + 1;
        end
        rd_return_q.push_back('{cycle: start, beats: sent.beats});
        rd_started_q.push_back(start);
        rd_last_end = start + 1;
        rd_expect_q.push_back(sent);
      end

      // Write data in cycles W + T_WL and W + T_WL + 1
      if (wr_due_q.size() != 0 && wr_due_q[0].cycle == cycle) begin
        record(phy_wrdata_valid && phy_wrdata === wr_due_q[0].beats[PHY_DATA_W-1:0],
               "first write data cycle");
        wr_second_due <= 1'b1;
      end else if (wr_second_due) begin
        record(phy_wrdata_valid && phy_wrdata === wr_due_q[0].beats[LINE_BEAT_BITS-1:PHY_DATA_W],
               "second write data cycle");
        void'(wr_due_q.pop_front());
        wr_second_due <= 1'b0;
      end else begin
        record(!phy_wrdata_valid, "write data valid outside a burst");
      end
    end else begin
      wr_second_due <= 1'b0;
    end
  end

  // Decode one line as the specification says, with the mark of its rank
  function automatic dec_line_t model_line(rd_issue_t sent, dev_mark_t mark);
    dec_line_t line;
    bit [LINE_BITS-1:0] data;
    int verdict;
    int err_beat;
    int err_syndrome;
    int err_device;
    ecc_model_decode(sent.beats, int'(mark.valid), int'(mark.device), data, verdict, err_beat,
                     err_syndrome, err_device);
    line              = '0;
    line.src          = sent.src;
    line.idx          = sent.idx;
    line.rank         = sent.rank;
    line.erasure      = mark.valid;
    line.verdict      = verdict_e'(verdict[1:0]);
    line.err_beat     = BEAT_IDX_W'(err_beat);
    line.err_syndrome = SYNDROME_W'(err_syndrome);
    line.err_device   = DEVICE_W'(err_device);
    line.data         = data;
    return line;
  endfunction

  // Note the marks in the first data cycle of each returned line
  always @(posedge clk) begin
    if (phy_rddata_valid && rd_first_real) begin
      mark_first_q.push_back(dev_mark);
    end
  end

  // Check decoded lines against the model, in command order
  always @(posedge clk) begin
    if (rst_n) begin
      // The FIFO counts a RD from its port cycle until two cycles after its first data cycle
      if (phy_col_valid && !phy_col_wr) begin
        outstanding++;
      end
      while (rd_started_q.size() != 0 && rd_started_q[0] <= cycle - 2) begin
        outstanding--;
        void'(rd_started_q.pop_front());
      end
      record(rd_credit_ok == (outstanding < RD_DEPTH), $sformatf(
             "read credit %0b with %0d reads outstanding", rd_credit_ok, outstanding));
      if (dec_valid) begin
        if (rd_expect_q.size() == 0) begin
          record(1'b0, "decoded line without a read");
        end else begin
          rd_issue_t sent;
          dec_line_t expected;
          dev_mark_t [NUM_RANKS-1:0] marks;
          sent = rd_expect_q.pop_front();
          if (mark_first_q.size() == 0) begin
            record(1'b0, "decoded line before its data returned");
            marks = dev_mark;
          end else begin
            marks = mark_first_q.pop_front();
          end

          // The mark of the first data cycle holds for the whole line
          expected = model_line(sent, marks[sent.rank]);
          record(dec_line.src == sent.src && dec_line.idx == sent.idx && dec_line.rank == sent.rank,
                 "decoded line routing");
          record(dec_line == expected, $sformatf(
                 "decoded line, verdict %s erasure %0b, model %s erasure %0b",
                 dec_line.verdict.name(),
                 dec_line.erasure,
                 expected.verdict.name(),
                 expected.erasure
                 ));
          if (marks[sent.rank] != dev_mark[sent.rank]) begin
            mark_changes++;
          end
          if (sent.src == SRC_RECOVERY) begin
            record(raw_line == sent.beats, "raw line of a recovery read");
            rec_outstanding--;
          end
          if (expected.verdict != VERDICT_CLEAN && !sent.raw) begin
            log_rec_t rec_expected;
            rec_expected          = '0;
            rec_expected.rank     = sent.rank;
            rec_expected.device   = expected.err_device;
            rec_expected.beat     = expected.err_beat;
            rec_expected.syndrome = expected.err_syndrome;
            rec_expected.row      = sent.row;
            rec_expected.bg       = sent.bg;
            rec_expected.bank     = sent.bank;
            rec_expected.col      = sent.col;
            case (expected.verdict)
              VERDICT_CORRECTED: rec_expected.kind = LOG_CORRECTED;
              VERDICT_UNCORR:    rec_expected.kind = LOG_UNCORR;
              default:           rec_expected.kind = LOG_POISON_READ;
            endcase
            log_expect_q.push_back(rec_expected);
          end
        end
      end
      if (log_valid && stray_allowed && log_rec.kind == LOG_STRAY_DATA) begin
        stray_seen++;
      end else if (log_valid) begin
        if (log_expect_q.size() == 0) begin
          record(1'b0, $sformatf("unexpected error record of kind %s", log_rec.kind.name()));
        end else begin
          log_rec_t expected;
          expected = log_expect_q.pop_front();
          record(log_rec === expected, $sformatf("error record %p, expected %p", log_rec, expected
                 ));
          record(log_rec.kind != LOG_UNCORR || log_rec.device == '0, $sformatf(
                 "uncorrectable record names device %0d", log_rec.device));
        end
      end
    end
  end

  // Drive one cycle of commands
  // Present a row command in the cycle after its pick, as the scheduler's row issue register does
  task automatic issue(row_issue_t row, col_issue_t col);
    col_issue <= col;
    @(posedge clk);
    row_issue  <= row;
    row_expect <= row;
    last_row = row;
    col_expect <= col;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) issue('{cmd: ROW_NOP, default: '0}, '0);
  endtask

  // Random commands at full rate: a column command at most every second cycle
  task automatic run_traffic(int cycles, int rd_percent, bit drain = 1'b1);
    int col_gap;
    col_gap = 0;
    for (int n = 0; n < cycles; n++) begin
      row_issue_t row;
      col_issue_t col;
      row = '{cmd: ROW_NOP, default: '0};
      col = '0;
      if (col_gap == 0 && (next_random() % 4) != 0) begin
        col.valid = 1'b1;
        col.cmd   = (int'(next_random() % 100) < rd_percent) ? COL_RD : COL_WR;
        col.ap    = next_random() % 2 == 0;
        col.rank  = RANK_W'(next_random() % NUM_RANKS);
        col.bg    = BG_W'(next_random());
        col.bank  = BANK_W'(next_random());
        col.col   = COL_W'(next_random());
        col.src   = src_e'(next_random() % 4);
        col.idx   = WQ_IDX_W'(next_random());
        col.raw   = col.src == SRC_RECOVERY && next_random() % 2 == 0;
        if (col.cmd == COL_RD && !rd_credit_ok) begin
          col.valid = 1'b0;
        end

        // Keep the column off the bank of the ACT still in the row issue register
        if (last_row.cmd == ROW_ACT && col.rank == last_row.rank && col.bg == last_row.bg &&
            col.bank == last_row.bank) begin
          col.valid = 1'b0;
        end

        // The recovery engine keeps one read outstanding
        if (col.cmd == COL_RD && col.src == SRC_RECOVERY && rec_outstanding != 0) begin
          col.src = SRC_SCRUB;
          col.raw = 1'b0;
        end
      end
      if (next_random() % 3 == 0) begin
        row.cmd  = (next_random() % 2 == 0) ? ROW_ACT : row_cmd_e'(2 + next_random() % 9);
        row.rank = RANK_W'(next_random() % NUM_RANKS);
        row.bg   = BG_W'(next_random());
        row.bank = BANK_W'(next_random());
        row.row  = ROW_W'(next_random());
        if (col.valid && row.rank == col.rank && row.bg == col.bg && row.bank == col.bank) begin
          row.bank = row.bank + 1'b1;
        end
      end

      if (row.cmd == ROW_ACT) begin
        open_row[{row.rank, row.bg, row.bank}] = row.row;
      end
      if (col.valid) begin
        col_gap = 1;
        if (col.cmd == COL_WR && col.src == SRC_RECOVERY) begin
          rec_wr_data_t data;
          data.raw   = col.raw;
          data.beats = random_raw();
          wr_sched_q.push_back('{cycle: cycle + 3, rec: 1'b1, data: '0, rec_data: data});
          wr_due_q.push_back('{cycle: cycle + 2 + longint'(timing.wl),
                             beats: col.raw ? data.beats : encode_line(data.beats[LINE_BITS-1:0])
                             });
        end else if (col.cmd == COL_WR) begin
          wr_data_t data;
          bit poison;
          poison      = next_random() % 8 == 0;
          data.poison = poison;
          data.data   = random_line();
          wr_sched_q.push_back('{cycle: cycle + 3, rec: 1'b0, data: data, rec_data: '0});
          wr_due_q.push_back('{cycle: cycle + 2 + longint'(timing.wl),
                             beats: encode_line(poison ? poison_line() : data.data)});
        end else begin
          rd_issue_t sent;
          sent.src   = col.src;
          sent.idx   = col.idx;
          sent.rank  = col.rank;
          sent.bg    = col.bg;
          sent.bank  = col.bank;
          sent.col   = col.col;
          sent.row   = open_row[{col.rank, col.bg, col.bank}];
          sent.raw   = col.raw;
          sent.beats = read_line(col.rank);
          rec_outstanding += int'(col.src == SRC_RECOVERY);
          rd_sent_q.push_back(sent);
        end
      end else begin
        col_gap = 0;
      end
      if (mark_toggle && next_random() % 8 == 0) begin
        dev_mark[1] <= dev_mark[1].valid ? '0 : '{valid: 1'b1, device: DEVICE_W'(dead_device)};
      end
      issue(row, col);
    end
    if (drain) begin
      idle(4 * RD_DEPTH + 40);
      record(rd_expect_q.size() == 0 && rd_return_q.size() == 0 && wr_due_q.size() == 0,
             "traffic did not drain");
    end
  endtask

  // Reset with reads and writes in flight; the PHY keeps returning the old reads
  task automatic run_reset();
    $display("reset in mid-traffic");
    rd_latency = 20;
    run_traffic(200, 60, 1'b0);
    rst_n <= 1'b0;
    issue('{cmd: ROW_NOP, default: '0}, '0);
    wr_sched_q.delete();
    wr_due_q.delete();
    rd_sent_q.delete();
    rd_expect_q.delete();
    rd_started_q.delete();
    log_expect_q.delete();
    rec_outstanding = 0;
    outstanding = 0;
    stray_allowed = 1;
    idle(2);
    rst_n <= 1'b1;
    record(rd_return_q.size() != 0, "no read data in flight at the reset");

    // Old data must be dropped, never decoded
    while (rd_return_q.size() != 0) begin
      idle(1);
    end
    idle(8);
    mark_first_q.delete();
    record(stray_seen != 0, "old read data not reported as stray");
    stray_allowed = 0;
    rd_latency = 6;
    run_traffic(TRAFFIC_CYCLES, 50);
  endtask

  // Read data while no read is outstanding
  task automatic run_stray();
    log_rec_t expected;
    $display("stray read data");
    stray_beats = encode_line(random_line());
    rd_last_end = cycle + 2;
    stray_pending <= 1'b1;
    idle(1);
    stray_pending <= 1'b1;
    idle(1);
    stray_pending <= 1'b0;
    expected      = '0;
    expected.kind = LOG_STRAY_DATA;
    log_expect_q.push_back(expected);
    idle(8);
    record(log_expect_q.size() == 0, "stray data not reported");
  endtask

  // Mark and unmark a device while reads are in flight
  task automatic run_mark_in_flight();
    $display("device 3 of rank 1 marked and unmarked with reads in flight");
    dead_device  = 3;
    rd_latency   = 12;
    mark_toggle  = 1'b1;
    mark_changes = 0;
    run_traffic(TRAFFIC_CYCLES, 80);
    mark_toggle = 1'b0;
    dead_device = -1;
    rd_latency  = 6;
    dev_mark <= '0;
    idle(2);
    $display("%0d lines returned across a mark change", mark_changes);
    record(mark_changes != 0, "no line returned across a mark change");
  endtask

  // Fill the read FIFO with the PHY slow to return
  task automatic run_credit();
    $display("read credit with a slow PHY");
    rd_latency = 100;
    run_traffic(200, 100);
    rd_latency = 6;
  endtask

  initial begin
    passed          = 0;
    failed          = 0;
    reports         = 0;
    rng_state       = SEED;
    rd_latency      = 6;
    outstanding     = 0;
    rd_last_end     = 0;
    stray_pending   = 1'b0;
    stray_allowed   = 1'b0;
    stray_seen      = 0;
    dead_device     = -1;
    mark_changes    = 0;
    mark_toggle     = 1'b0;
    rd_first_real   = 1'b0;
    rec_outstanding = 0;
    rst_n           = 1'b0;
    timing          = '0;
    timing.wl       = 8'd5;
    dev_mark        = '0;
    phy_init_done   = 1'b0;
    row_issue       = '{cmd: ROW_NOP, default: '0};
    col_issue       = '0;
    row_expect      = '{cmd: ROW_NOP, default: '0};
    last_row        = '{cmd: ROW_NOP, default: '0};
    col_expect      = '0;
    for (int b = 0; b < BEAT_BITS; b++) begin
      ecc_model_set_column(b, int'(ECC_H_COLS[b]));
    end
    for (int s = 0; s < NUM_RANKS * BANKS_PER_RANK; s++) begin
      open_row[s] = '0;
    end
    $display("PHY interface test, seed %08h", SEED);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idle(2);
    phy_init_done <= 1'b1;

    run_stray();

    // Open every bank, so that each read has a row
    $display("activate every bank");
    for (int s = 0; s < NUM_RANKS * BANKS_PER_RANK; s++) begin
      row_issue_t row;
      row.cmd = ROW_ACT;
      {row.rank, row.bg, row.bank} = BANK_IDX_W'(s);
      row.row = ROW_W'(next_random());
      open_row[s] = row.row;
      issue(row, '0);
    end

    for (int i = 0; i < 4; i++) begin
      timing.wl = 8'(WL_VALUES[i]);
      $display("traffic with T_WL %0d", timing.wl);
      run_traffic(TRAFFIC_CYCLES, 50);
    end

    $display("traffic with device 2 of rank 1 marked");
    dev_mark[1] = '{valid: 1'b1, device: 3'd2};
    run_traffic(TRAFFIC_CYCLES, 70);
    dev_mark[1] = '0;

    run_mark_in_flight();
    run_credit();
    run_reset();
    run_stray();

    record(log_expect_q.size() == 0, "error records missing");
    if (failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "PHY interface test failed");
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
