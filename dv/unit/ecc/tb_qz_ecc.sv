// ECC unit testbench

module tb_qz_ecc;
  import qz_pkg::*;
  import qz_ecc_pkg::*;

  localparam int unsigned SEED = 32'h5eed_ecc1;
  localparam int LINE_BEAT_BITS = BEATS_PER_LINE * BEAT_BITS;
  localparam int MAX_REPORTS = 20;
  localparam int RANDOM_LINES = 3000;
  localparam int DRAIN_CYCLES = 8;

  typedef logic [LINE_BEAT_BITS-1:0] raw_line_t;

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

  logic                                                   clk;
  logic                                                   rst_n;

  logic                                                   dec_in_valid;
  logic                                                   dec_in_first;
  logic        [     PHY_DATA_W-1:0]                      dec_in_beats;
  src_e                                                   dec_in_src;
  logic        [       WQ_IDX_W-1:0]                      dec_in_idx;
  logic        [         RANK_W-1:0]                      dec_in_rank;
  dev_mark_t                                              dec_in_mark;
  logic                                                   dec_out_valid;
  dec_line_t                                              dec_out_line;

  logic                                                   enc_in_valid;
  logic                                                   enc_in_second;
  logic                                                   enc_in_poison;
  logic                                                   enc_in_raw;
  logic        [ HALF_LINE_BITS-1:0]                      enc_in_data;
  logic        [BEATS_PER_CYCLE-1:0][BEAT_CHECK_BITS-1:0] enc_in_check;
  logic                                                   enc_out_valid;
  logic        [     PHY_DATA_W-1:0]                      enc_out_beats;

  int                                                     passed;
  int                                                     failed;
  int                                                     reports;
  int unsigned                                            rng_state;
  int                                                     line_count;

  dec_line_t                                              expected_q            [$];
  string                                                  label_q               [$];
  logic        [     PHY_DATA_W-1:0]                      enc_expected_q        [$];
  logic                                                   enc_second_seen;
  raw_line_t                                              enc_last_line;

  qz_ecc_dec u_dec (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(dec_in_valid),
      .i_first(dec_in_first),
      .i_beats(dec_in_beats),
      .i_src(dec_in_src),
      .i_idx(dec_in_idx),
      .i_rank(dec_in_rank),
      .i_mark(dec_in_mark),
      .o_valid(dec_out_valid),
      .o_line(dec_out_line)
  );

  qz_ecc_enc u_enc (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (enc_in_valid),
      .i_second(enc_in_second),
      .i_poison(enc_in_poison),
      .i_raw   (enc_in_raw),
      .i_data  (enc_in_data),
      .i_check (enc_in_check),
      .o_valid (enc_out_valid),
      .o_beats (enc_out_beats)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  `include "tb_ecc_common.svh"

  function automatic raw_line_t beat_error(int beat, logic [BEAT_BITS-1:0] pattern);
    raw_line_t error;
    error = '0;
    error[beat*BEAT_BITS+:BEAT_BITS] = pattern;
    return error;
  endfunction

  function automatic dev_mark_t make_mark(int device);
    dev_mark_t mark;
    mark.valid  = (device >= 0);
    mark.device = (device >= 0) ? DEVICE_W'(device) : '0;
    return mark;
  endfunction

  function automatic string mode_name(int device);
    return (device < 0) ? "normal" : $sformatf("erasure of device %0d", device);
  endfunction

  function automatic void record(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        $display("MISMATCH %s", what);
        reports++;
      end
    end
  endfunction

  // Send one line through the decoder and queue the model's answer
  task automatic send_line(raw_line_t beats, int device, string label, int expect_verdict = -1,
                           int gap = 0, int expect_device = -1);
    dec_line_t expected;
    bit [LINE_BITS-1:0] model_data;
    int verdict;
    int err_beat;
    int err_syndrome;
    int err_device;
    dev_mark_t mark;

    mark = make_mark(device);
    ecc_model_decode(beats, int'(mark.valid), int'(mark.device), model_data, verdict, err_beat,
                     err_syndrome, err_device);
    record(verdict >= 0, $sformatf("%s: model found no unique fix", label));
    record(
        err_beat < BEATS_PER_LINE && err_syndrome < (1 << SYNDROME_W) && err_device < NUM_DEVICES,
        $sformatf("%s: model fields out of range", label));
    if (expect_verdict >= 0) begin
      record(verdict == expect_verdict, $sformatf(
             "%s: model verdict %0d, spec expects %0d", label, verdict, expect_verdict));
    end
    if (expect_device >= 0) begin
      record(err_device == expect_device, $sformatf(
             "%s: model device %0d, spec expects %0d", label, err_device, expect_device));
    end

    expected              = '0;
    expected.src          = src_e'(next_random() % 4);
    expected.idx          = WQ_IDX_W'(next_random());
    expected.rank         = RANK_W'(next_random());
    expected.erasure      = mark.valid;
    expected.verdict      = verdict_e'(verdict[1:0]);
    expected.err_beat     = BEAT_IDX_W'(err_beat);
    expected.err_syndrome = SYNDROME_W'(err_syndrome);
    expected.err_device   = DEVICE_W'(err_device);
    expected.data         = model_data;

    expected_q.push_back(expected);
    label_q.push_back(label);
    line_count++;

    // First half carries the line's source, index and mark
    dec_in_valid          <= 1'b1;
    dec_in_first          <= 1'b1;
    dec_in_beats          <= beats[PHY_DATA_W-1:0];
    dec_in_src            <= expected.src;
    dec_in_idx            <= expected.idx;
    dec_in_rank           <= expected.rank;
    dec_in_mark           <= mark;
    @(posedge clk);

    // Second half: the decoder must ignore these fields
    dec_in_first <= 1'b0;
    dec_in_beats <= beats[LINE_BEAT_BITS-1:PHY_DATA_W];
    dec_in_src <= src_e'(next_random() % 4);
    dec_in_idx <= WQ_IDX_W'(next_random());
    dec_in_rank <= RANK_W'(next_random());
    dec_in_mark <= make_mark(int'(next_random() % 6) - 1);
    @(posedge clk);

    // Leave valid high for a line that follows at once, to avoid two writes of it in one step
    if (gap > 0) begin
      dec_in_valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
  endtask

  task automatic drain();
    dec_in_valid <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    record(expected_q.size() == 0, $sformatf("%0d lines never came out", expected_q.size()));
    expected_q.delete();
    label_q.delete();
  endtask

  // Split raw beats into data words and check bytes
  function automatic line_data_t raw_words(raw_line_t beats);
    line_data_t data;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      data[k*BEAT_DATA_BITS+:BEAT_DATA_BITS] = beats[k*BEAT_BITS+:BEAT_DATA_BITS];
    end
    return data;
  endfunction

  function automatic logic [BEATS_PER_LINE-1:0][BEAT_CHECK_BITS-1:0] raw_checks(raw_line_t beats);
    logic [BEATS_PER_LINE-1:0][BEAT_CHECK_BITS-1:0] checks;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      checks[k] = beats[k*BEAT_BITS+BEAT_DATA_BITS+:BEAT_CHECK_BITS];
    end
    return checks;
  endfunction

  // Encode one line with the design and queue the model's beats
  task automatic encode_with_design(line_data_t data, bit poison);
    raw_line_t expected;
    expected = encode_line(poison ? poison_line() : data);
    enc_expected_q.push_back(expected[PHY_DATA_W-1:0]);
    enc_expected_q.push_back(expected[LINE_BEAT_BITS-1:PHY_DATA_W]);
    dec_in_valid  <= 1'b0;
    enc_in_valid  <= 1'b1;
    enc_in_second <= 1'b0;
    enc_in_poison <= poison;
    enc_in_raw    <= 1'b0;
    enc_in_data   <= data[HALF_LINE_BITS-1:0];
    enc_in_check  <= {next_random(), next_random()};
    @(posedge clk);
    enc_in_second <= 1'b1;
    enc_in_data   <= data[LINE_BITS-1:HALF_LINE_BITS];
    enc_in_check  <= {next_random(), next_random()};
    @(posedge clk);
    enc_in_valid <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Pass raw beats through the encoder, with the poison flag set at random to be ignored
  task automatic send_raw(raw_line_t beats);
    logic [BEATS_PER_LINE-1:0][BEAT_CHECK_BITS-1:0] checks;
    line_data_t data;
    int unsigned gap;
    data   = raw_words(beats);
    checks = raw_checks(beats);
    enc_expected_q.push_back(beats[PHY_DATA_W-1:0]);
    enc_expected_q.push_back(beats[LINE_BEAT_BITS-1:PHY_DATA_W]);
    dec_in_valid  <= 1'b0;
    enc_in_valid  <= 1'b1;
    enc_in_second <= 1'b0;
    enc_in_poison <= next_random() % 2 == 0;
    enc_in_raw    <= 1'b1;
    enc_in_data   <= data[HALF_LINE_BITS-1:0];
    enc_in_check  <= checks[BEATS_PER_CYCLE-1:0];
    @(posedge clk);
    enc_in_second <= 1'b1;
    enc_in_data   <= data[LINE_BITS-1:HALF_LINE_BITS];
    enc_in_check  <= checks[BEATS_PER_LINE-1:BEATS_PER_CYCLE];
    @(posedge clk);

    // Leave valid high into the next line when there is no gap. Verilator's
    // timing mode can apply two nonblocking writes of one signal in one step
    // out of order, which dropped the next line.
    gap = next_random() % 2;
    if (gap != 0) begin
      enc_in_valid <= 1'b0;
      enc_in_raw   <= 1'b0;
      repeat (gap) @(posedge clk);
    end
  endtask

  // Compare decoder output with the model
  always @(posedge clk) begin
    if (rst_n && dec_out_valid) begin
      if (expected_q.size() == 0) begin
        record(1'b0, "decoder produced a line nobody sent");
      end else begin
        dec_line_t expected;
        string label;
        expected = expected_q.pop_front();
        label    = label_q.pop_front();
        record(dec_out_line === expected, $sformatf(
               "%s: got verdict %s beat %0d syndrome %02h device %0d data %s, model verdict %s beat %0d syndrome %02h device %0d",
               label,
               dec_out_line.verdict.name(),
               dec_out_line.err_beat,
               dec_out_line.err_syndrome,
               dec_out_line.err_device,
               dec_out_line.data === expected.data ? "equal" : "differs",
               expected.verdict.name(),
               expected.err_beat,
               expected.err_syndrome,
               expected.err_device
               ));
        if (expected.verdict == VERDICT_UNCORR) begin
          record(dec_out_line.verdict != VERDICT_CLEAN, $sformatf(
                 "%s: uncorrectable line reported clean", label));
          record(dec_out_line.verdict != VERDICT_UNCORR || dec_out_line.err_device == '0, $sformatf(
                 "%s: uncorrectable line names device %0d", label, dec_out_line.err_device));
        end
      end
    end
  end

  // Compare encoder output with the model
  always @(posedge clk) begin
    if (!rst_n) begin
      enc_second_seen <= 1'b0;
    end else if (enc_out_valid) begin
      if (enc_expected_q.size() == 0) begin
        record(1'b0, "encoder produced beats nobody sent");
      end else begin
        logic [PHY_DATA_W-1:0] expected;
        expected = enc_expected_q.pop_front();
        record(enc_out_beats === expected, "encoder beats differ from the model");
        if (enc_second_seen) begin
          enc_last_line[LINE_BEAT_BITS-1:PHY_DATA_W] <= enc_out_beats;
        end else begin
          enc_last_line[PHY_DATA_W-1:0] <= enc_out_beats;
        end
        enc_second_seen <= !enc_second_seen;
      end
    end
  end

  // Every single-bit, double-bit and single-device error in one beat
  task automatic run_beat_errors(int device);
    int beat;
    int start;
    start = passed + failed;
    beat  = 0;
    $display("beat errors, %s: single-bit", mode_name(device));
    for (int b = 0; b < BEAT_BITS; b++) begin
      send_line(encode_line(random_line()) ^ beat_error(beat, BEAT_BITS'(1) << b), device,
                $sformatf("%s single bit %0d beat %0d", mode_name(device), b, beat));
      beat = (beat + 1) % BEATS_PER_LINE;
    end
    $display("beat errors, %s: double-bit", mode_name(device));
    for (int b0 = 0; b0 < BEAT_BITS; b0++) begin
      for (int b1 = b0 + 1; b1 < BEAT_BITS; b1++) begin
        send_line(encode_line(random_line()) ^ beat_error(
                  beat, (BEAT_BITS'(1) << b0) | (BEAT_BITS'(1) << b1)), device, $sformatf(
                  "%s bits %0d and %0d beat %0d", mode_name(device), b0, b1, beat));
        beat = (beat + 1) % BEATS_PER_LINE;
      end
    end
    $display("beat errors, %s: single-device patterns", mode_name(device));
    for (int d = 0; d < NUM_DEVICES; d++) begin
      for (int pattern = 1; pattern < (1 << DEVICE_BITS); pattern++) begin
        send_line(encode_line(random_line()) ^ beat_error(
                  beat, BEAT_BITS'(pattern) << (d * DEVICE_BITS)), device, $sformatf(
                  "%s device %0d pattern %02h beat %0d", mode_name(device), d, pattern, beat));
        beat = (beat + 1) % BEATS_PER_LINE;
      end
    end
    drain();
    $display("beat errors, %s: %0d checks", mode_name(device), passed + failed - start);
  endtask

  // Directed multi-beat verdicts
  task automatic run_line_verdicts();
    raw_line_t line;
    $display("line verdicts: directed");
    send_line(encode_line(random_line()), -1, "clean line", int'(VERDICT_CLEAN));
    send_line(encode_line(random_line()) ^ beat_error(15, 40'h1), -1, "single bit in beat 15",
              int'(VERDICT_CORRECTED));
    send_line(encode_line(random_line()) ^ beat_error(0, 40'h1 << 39), -1,
              "single check bit in beat 0", int'(VERDICT_CORRECTED));
    send_line(encode_line(random_line()) ^ beat_error(2, 40'h10) ^ beat_error(5, 40'h10), -1,
              "single bits in beats 2 and 5", int'(VERDICT_UNCORR));
    send_line(encode_line(random_line()) ^ beat_error(7, 40'h100) ^ beat_error(8, 40'h4), -1,
              "single bits in beats 7 and 8", int'(VERDICT_UNCORR));
    send_line(encode_line(random_line()) ^ beat_error(3, 40'h3) ^ beat_error(12, 40'h1), -1,
              "double bit in beat 3 and single bit in beat 12", int'(VERDICT_UNCORR));
    send_line(encode_line(random_line()) ^ beat_error(9, 40'h3), -1, "double bit in beat 9",
              int'(VERDICT_UNCORR));

    // Give device 0 for uncorrectable lines, also where the first beat has one flipped bit
    line = encode_line(random_line()) ^ beat_error(3, 40'h1 << 37) ^ beat_error(10, 40'h1 << 37);
    send_line(line, -1, "check bit 5 in beats 3 and 10", int'(VERDICT_UNCORR), 0, 0);
    send_line(encode_line(random_line()) ^ beat_error(3, 40'h1 << 37), -1, "check bit 5 in beat 3",
              int'(VERDICT_CORRECTED), 0, 4);
    send_line(encode_line(random_line()) ^ beat_error(4, 40'h1 << 29) ^ beat_error(11, 40'h3), -1,
              "single bit in beat 4 and double bit in beat 11", int'(VERDICT_UNCORR), 0, 0);

    // A dead device under its mark corrects every beat
    for (int d = 0; d < NUM_DEVICES; d++) begin
      line = encode_line(random_line());
      for (int k = 0; k < BEATS_PER_LINE; k++) begin
        line[k*BEAT_BITS+d*DEVICE_BITS+:DEVICE_BITS] = DEVICE_BITS'(next_random());
      end
      line ^= beat_error(4, BEAT_BITS'(1) << (d * DEVICE_BITS));
      send_line(line, d, $sformatf("device %0d garbage under its mark", d),
                int'(VERDICT_CORRECTED));
      send_line(encode_line(random_line()), d, $sformatf("clean line, device %0d marked", d),
                int'(VERDICT_CLEAN));
    end
    drain();

    // Random lines with errors in several beats
    $display("line verdicts: %0d random lines", RANDOM_LINES);
    for (int n = 0; n < RANDOM_LINES; n++) begin
      int device;
      int beats;
      device = int'(next_random() % 7) - 2;
      device = (device < -1) ? -1 : device;
      line   = encode_line(random_line());
      beats  = int'(next_random() % 5);
      for (int e = 0; e < beats; e++) begin
        int kind;
        int beat;
        logic [BEAT_BITS-1:0] pattern;
        kind = int'(next_random() % 10);
        beat = int'(next_random() % BEATS_PER_LINE);
        if (kind < 4) begin
          pattern = BEAT_BITS'(1) << (next_random() % BEAT_BITS);
        end else if (kind < 6) begin
          pattern = (BEAT_BITS'(1) << (next_random() % BEAT_BITS)) |
              (BEAT_BITS'(1) << (next_random() % BEAT_BITS));
        end else if (kind < 9) begin
          int d;
          d = (device >= 0 && kind < 8) ? device : int'(next_random() % NUM_DEVICES);
          pattern = BEAT_BITS'(DEVICE_BITS'(next_random())) << (d * DEVICE_BITS);
        end else begin
          pattern = BEAT_BITS'({next_random(), next_random()});
        end
        line ^= beat_error(beat, pattern);
      end
      send_line(line, device, $sformatf(
                "random line %0d, %s, %0d beats hit", n, mode_name(device), beats), -1,
                int'(next_random() % 3) == 0 ? int'(next_random() % 3) : 0);
    end
    drain();
  endtask

  // Stored-poison lines
  task automatic run_poison();
    raw_line_t line;
    $display("stored poison: encoder writes the signature");
    for (int n = 0; n < 8; n++) begin
      encode_with_design(random_line(), 1'b1);
      line = enc_last_line;
      send_line(line, -1, $sformatf("poisoned line %0d", n), int'(VERDICT_POISON));
      send_line(line ^ beat_error(n * 2, BEAT_BITS'(1) << (n * 5)), -1, $sformatf(
                "poisoned line %0d with a single-bit error", n), int'(VERDICT_POISON));

      // Dead device under its mark
      for (int d = 0; d < NUM_DEVICES; d++) begin
        raw_line_t dead;
        dead = line;
        for (int k = 0; k < BEATS_PER_LINE; k++) begin
          dead[k*BEAT_BITS+d*DEVICE_BITS+:DEVICE_BITS] = (n % 3 == 0) ? '0 : (n % 3 == 1) ? '1 :
              DEVICE_BITS'(next_random());
        end
        send_line(dead, d, $sformatf("poisoned line %0d, device %0d dead and marked", n, d),
                  int'(VERDICT_POISON));
        send_line(dead, -1, $sformatf("poisoned line %0d, device %0d dead, no mark", n, d));
      end
    end
    drain();

    $display("stored poison: encoder without poison");
    for (int n = 0; n < 8; n++) begin
      line_data_t data;
      data = random_line();
      encode_with_design(data, 1'b0);
      send_line(enc_last_line, -1, $sformatf("encoded line %0d", n), int'(VERDICT_CLEAN));
    end
    encode_with_design(poison_line(), 1'b0);
    send_line(enc_last_line, -1, "host data equal to the signature", int'(VERDICT_POISON));
    begin
      line_data_t near;
      near = poison_line();
      near[300] = !near[300];
      send_line(encode_line(near), -1, "signature with one data bit changed", int'(VERDICT_CLEAN));
      send_line(encode_line(near) ^ beat_error(9, 40'h1 << 12), -1,
                "signature with one data bit changed and a single-bit error there",
                int'(VERDICT_CORRECTED));
    end
    drain();
  endtask

  // Raw beats pass the encoder unchanged, also where they are no codeword
  task automatic run_raw();
    raw_line_t line;
    $display("raw beats through the encoder");
    send_raw('0);
    send_raw('1);
    for (int n = 0; n < 200; n++) begin
      line = encode_line(random_line());
      if (n % 2 == 1) begin
        for (int k = 0; k < BEATS_PER_LINE; k++) begin
          line[k*BEAT_BITS+:BEAT_BITS] = BEAT_BITS'({next_random(), next_random()});
        end
      end
      send_raw(line);
    end

    // A normal line right after a raw one is encoded again
    send_raw('1);
    encode_with_design(random_line(), 1'b0);
    send_raw('0);
    encode_with_design(random_line(), 1'b1);
    repeat (4) @(posedge clk);
  endtask

  // Reset with lines in the pipeline
  task automatic run_reset();
    raw_line_t line;
    $display("reset with a line in the pipeline");
    line = encode_line(random_line());
    dec_in_valid <= 1'b1;
    dec_in_first <= 1'b1;
    dec_in_beats <= line[PHY_DATA_W-1:0];
    dec_in_mark  <= make_mark(-1);
    @(posedge clk);
    dec_in_first <= 1'b0;
    dec_in_beats <= line[LINE_BEAT_BITS-1:PHY_DATA_W];
    @(posedge clk);
    dec_in_valid <= 1'b0;
    rst_n        <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    // A line in the first cycle after reset decodes normally
    send_line(encode_line(random_line()) ^ beat_error(6, 40'h80), -1, "line right after reset",
              int'(VERDICT_CORRECTED));
    drain();
  endtask

  initial begin
    passed                = 0;
    failed                = 0;
    reports               = 0;
    line_count            = 0;
    rng_state             = SEED;
    rst_n                 = 1'b0;
    dec_in_valid          = 1'b0;
    dec_in_first          = 1'b0;
    dec_in_beats          = '0;
    dec_in_src            = SRC_HOST;
    dec_in_idx            = '0;
    dec_in_rank           = '0;
    dec_in_mark           = '0;
    enc_in_valid          = 1'b0;
    enc_in_second         = 1'b0;
    enc_in_poison         = 1'b0;
    enc_in_raw            = 1'b0;
    enc_in_data           = '0;
    enc_in_check          = '0;
    enc_last_line         = '0;

    for (int b = 0; b < BEAT_BITS; b++) begin
      ecc_model_set_column(b, int'(ECC_H_COLS[b]));
    end
    $display("ECC unit test, seed %08h", SEED);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_beat_errors(-1);
    for (int d = 0; d < NUM_DEVICES; d++) begin
      run_beat_errors(d);
    end
    run_line_verdicts();
    run_poison();
    run_raw();
    run_reset();

    record(enc_expected_q.size() == 0, "encoder lost beats");
    $display("%0d lines decoded", line_count);
    if (failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "ECC unit test failed");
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
