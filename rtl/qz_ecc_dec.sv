// ECC decoder

module qz_ecc_dec
  import qz_pkg::*;
  import qz_ecc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic                       i_first,
    input  logic      [PHY_DATA_W-1:0] i_beats,
    input  src_e                       i_src,
    input  logic      [  WQ_IDX_W-1:0] i_idx,
    input  logic      [    RANK_W-1:0] i_rank,
    input  dev_mark_t                  i_mark,
    output logic                       o_valid,
    output dec_line_t                  o_line
);

  localparam int CYCLE_BEAT_W = $clog2(BEATS_PER_CYCLE);

  typedef logic [BEATS_PER_CYCLE-1:0][BEAT_BITS-1:0] beats_t;
  typedef logic [BEATS_PER_CYCLE-1:0][SYNDROME_W-1:0] syndromes_t;

  // Per-half summary, held for the first half until the second arrives
  typedef struct packed {
    logic                    uncorr;
    logic                    single;
    logic                    single_multi;
    logic                    erased;
    logic                    fail;
    logic [CYCLE_BEAT_W-1:0] fail_beat;
    logic [SYNDROME_W-1:0]   fail_syndrome;
    logic [DEVICE_W-1:0]     fail_device;
    logic                    poison;
  } half_t;

  // Stage 1 registers
  logic                                             s1_valid_r;
  logic                                             s1_first_r;
  beats_t                                           s1_beats_r;
  syndromes_t                                       s1_syndromes_r;
  src_e                                             s1_src_r;
  logic       [       WQ_IDX_W-1:0]                 s1_idx_r;
  logic       [         RANK_W-1:0]                 s1_rank_r;
  dev_mark_t                                        s1_mark_r;

  // Stage 2 logic
  logic       [BEATS_PER_CYCLE-1:0][ BEAT_BITS-1:0] flips;
  logic       [BEATS_PER_CYCLE-1:0]                 beat_nonzero;
  logic       [BEATS_PER_CYCLE-1:0]                 beat_single;
  logic       [BEATS_PER_CYCLE-1:0][  DEVICE_W-1:0] beat_device;
  logic       [ HALF_LINE_BITS-1:0]                 half_data;
  half_t                                            half;
  logic       [    DEVICE_BITS-1:0][SYNDROME_W-1:0] mark_inverse;
  logic       [    DEVICE_BITS-1:0]                 erasure_error  [BEATS_PER_CYCLE];

  // Stage 2 registers
  half_t                                            held_r;
  logic       [ HALF_LINE_BITS-1:0]                 held_data_r;
  logic                                             out_valid_r;
  dec_line_t                                        out_line_r;
  dec_line_t                                        line_nxt;
  logic                                             line_uncorr;
  logic                                             line_corrected;

  function automatic logic [SYNDROME_W-1:0] syndrome_of(logic [BEAT_BITS-1:0] beat);
    logic [SYNDROME_W-1:0] syndrome;
    for (int r = 0; r < SYNDROME_W; r++) begin
      syndrome[r] = ^(beat & ECC_H_ROWS[r]);
    end
    return syndrome;
  endfunction

  // Stage 1: syndromes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s1_first_r <= i_valid && i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_beats_r <= i_beats;
      for (int j = 0; j < BEATS_PER_CYCLE; j++) begin
        s1_syndromes_r[j] <= syndrome_of(i_beats[j*BEAT_BITS+:BEAT_BITS]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_src_r  <= SRC_HOST;
      s1_idx_r  <= '0;
      s1_rank_r <= '0;
      s1_mark_r <= '0;
    end else if (i_valid && i_first) begin
      s1_src_r  <= i_src;
      s1_idx_r  <= i_idx;
      s1_rank_r <= i_rank;
      s1_mark_r <= i_mark;
    end
  end

  // Select the inverse block of the marked device
  always_comb begin
    mark_inverse = '0;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      if (s1_mark_r.device == DEVICE_W'(d)) begin
        mark_inverse = ECC_DEV_INV[d];
      end
    end
  end

  // Stage 2: locate and flip the error of each beat
  always_comb begin
    for (int j = 0; j < BEATS_PER_CYCLE; j++) begin
      logic [NUM_DEVICES-1:0] device_hit;
      beat_nonzero[j] = |s1_syndromes_r[j];

      // Match the syndrome against every column
      for (int b = 0; b < BEAT_BITS; b++) begin
        flips[j][b] = (s1_syndromes_r[j] == ECC_H_COLS[b]);
      end
      beat_single[j] = |flips[j];
      for (int d = 0; d < NUM_DEVICES; d++) begin
        device_hit[d] = |flips[j][d*DEVICE_BITS+:DEVICE_BITS];
      end
      beat_device[j] = '0;
      for (int d = 0; d < NUM_DEVICES; d++) begin
        beat_device[j] |= device_hit[d] ? DEVICE_W'(d) : '0;
      end

      // Erasure: the marked byte's error is its inverse block times the syndrome
      for (int b = 0; b < DEVICE_BITS; b++) begin
        erasure_error[j][b] = ^(s1_syndromes_r[j] & mark_inverse[b]);
      end
      if (s1_mark_r.valid) begin
        flips[j] = '0;
        for (int d = 0; d < NUM_DEVICES; d++) begin
          if (s1_mark_r.device == DEVICE_W'(d)) begin
            flips[j][d*DEVICE_BITS+:DEVICE_BITS] = erasure_error[j];
          end
        end
        beat_device[j] = s1_mark_r.device;
      end
    end
  end

  // Correct the data words
  always_comb begin
    for (int j = 0; j < BEATS_PER_CYCLE; j++) begin
      half_data[j*BEAT_DATA_BITS+:BEAT_DATA_BITS] =
          s1_beats_r[j][BEAT_DATA_BITS-1:0] ^ flips[j][BEAT_DATA_BITS-1:0];
    end
  end

  // Summarize the half
  always_comb begin
    half = '0;
    for (int j = 0; j < BEATS_PER_CYCLE; j++) begin
      if (!s1_mark_r.valid) begin
        half.uncorr |= beat_nonzero[j] && !beat_single[j];
        half.single_multi |= half.single && beat_single[j];
        half.single |= beat_single[j];
      end else begin
        half.erased |= beat_nonzero[j];
      end
    end

    // Find the first failing beat
    for (int j = BEATS_PER_CYCLE - 1; j >= 0; j--) begin
      if (beat_nonzero[j]) begin
        half.fail          = 1'b1;
        half.fail_beat     = CYCLE_BEAT_W'(j);
        half.fail_syndrome = s1_syndromes_r[j];
        half.fail_device   = beat_single[j] || s1_mark_r.valid ? beat_device[j] : '0;
      end
    end

    // Compare with the poison signature
    if (s1_first_r) begin
      half.poison = (half_data == ECC_POISON_WORDS[BEATS_PER_CYCLE-1:0]);
    end else begin
      half.poison = (half_data == ECC_POISON_WORDS[BEATS_PER_LINE-1:BEATS_PER_CYCLE]);
    end
  end

  // Hold the first half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (s1_valid_r && s1_first_r) begin
      held_r <= half;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_first_r) begin
      held_data_r <= half_data;
    end
  end

  // Combine both halves into the line verdict
  always_comb begin
    line_uncorr = held_r.uncorr || half.uncorr || held_r.single_multi || half.single_multi ||
        (held_r.single && half.single);
    line_corrected = held_r.single || half.single || held_r.erased || half.erased;

    line_nxt = '0;
    line_nxt.src = s1_src_r;
    line_nxt.idx = s1_idx_r;
    line_nxt.rank = s1_rank_r;
    line_nxt.erasure = s1_mark_r.valid;
    line_nxt.data = {half_data, held_data_r};
    if (held_r.poison && half.poison) begin
      line_nxt.verdict = VERDICT_POISON;
    end else if (line_uncorr) begin
      line_nxt.verdict = VERDICT_UNCORR;
    end else if (line_corrected) begin
      line_nxt.verdict = VERDICT_CORRECTED;
    end else begin
      line_nxt.verdict = VERDICT_CLEAN;
    end

    if (held_r.fail) begin
      line_nxt.err_beat     = {1'b0, held_r.fail_beat};
      line_nxt.err_syndrome = held_r.fail_syndrome;
      line_nxt.err_device   = held_r.fail_device;
    end else if (half.fail) begin
      line_nxt.err_beat     = {1'b1, half.fail_beat};
      line_nxt.err_syndrome = half.fail_syndrome;
      line_nxt.err_device   = half.fail_device;
    end

    // Name no device for an uncorrectable line
    if (line_nxt.verdict == VERDICT_UNCORR) begin
      line_nxt.err_device = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= s1_valid_r && !s1_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && !s1_first_r) begin
      out_line_r <= line_nxt;
    end
  end

  assign o_valid = out_valid_r;
  assign o_line  = out_line_r;

`ifndef SYNTHESIS
  a_second_follows_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_first |=> i_valid && !i_first)
  else $error("first half of a line not followed by its second half");

  a_first_precedes_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_valid && !i_first |-> $past(
      i_valid && i_first
  ))
  else $error("second half of a line without its first half");

  a_mark_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_first && i_mark.valid |-> i_mark.device < DEVICE_W'(NUM_DEVICES))
  else $error("marked device out of range");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("decoder input valid unknown");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_first, i_mark}
  ))
  else $error("decoder control input unknown");

  a_erasure_never_uncorrectable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_valid && $past(
      s1_mark_r.valid
  ) |-> o_line.verdict != VERDICT_UNCORR)
  else $error("uncorrectable verdict in erasure mode");

  a_uncorr_no_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_line.verdict == VERDICT_UNCORR |-> o_line.err_device == '0)
  else $error("uncorrectable line names a device");

  a_output_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("decoder output valid unknown");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_line.verdict, o_line.src, o_line.idx}
  ))
  else $error("decoder output unknown");
`endif

endmodule
