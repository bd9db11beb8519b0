// Recovery engine data path

module qz_recovery_data
  import qz_pkg::*;
  import qz_ecc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lines read by the engine
    input line_data_t                  i_data,
    input logic                        i_single,
    input logic       [BEAT_IDX_W-1:0] i_err_beat,
    input logic       [SYNDROME_W-1:0] i_err_syndrome,
    input line_raw_t                   i_raw_line,
    input logic                        i_save,
    input logic                        i_first_pattern,
    input logic                        i_second_pattern,

    // Pattern test verdict, valid in the cycle after i_classify
    input  logic                   i_classify,
    output logic [NUM_DEVICES-1:0] o_dev_fail,
    output logic                   o_only_corrected,

    // Write data, two cycles after the WR take
    input  logic         i_wr_take,
    input  logic         i_wr_pattern,
    input  logic         i_wr_complement,
    input  logic         i_wr_raw,
    input  logic         i_wr_poison,
    output logic         o_wr_data_valid,
    output rec_wr_data_t o_wr_data,
    output logic         o_wr_busy
);

  localparam line_raw_t PATTERN_LINE = {BEATS_PER_LINE{ECC_ISO_PATTERN}};

  // Step 2 line
  line_raw_t                      saved_raw_r;
  line_data_t                     saved_data_r;
  logic                           corr_valid_r;
  logic         [ BEAT_IDX_W-1:0] corr_beat_r;
  logic         [  BEAT_BITS-1:0] corr_column_r;

  // Pattern test
  line_raw_t                      fail_r;
  line_raw_t                      corr_mask;
  logic         [NUM_DEVICES-1:0] dev_fail;
  logic         [NUM_DEVICES-1:0] dev_fail_r;
  logic                           other_fail_r;
  logic                           corr_fail_r;

  // Write data pipeline
  logic                           wr_valid_r;
  logic                           wr_pattern_r;
  logic                           wr_complement_r;
  logic                           wr_raw_r;
  logic                           wr_poison_r;
  rec_wr_data_t                   wr_data_nxt;
  logic                           out_valid_r;
  rec_wr_data_t                   out_data_r;

  // Keep the step 2 line and the position of its single-bit correction
  always_ff @(posedge i_clk) begin
    if (i_save) begin
      saved_raw_r  <= i_raw_line;
      saved_data_r <= i_data;
      corr_valid_r <= i_single;
      corr_beat_r  <= i_err_beat;
      for (int b = 0; b < BEAT_BITS; b++) begin
        corr_column_r[b] <= i_err_syndrome == ECC_H_COLS[b];
      end
    end
  end

  // Collect the bits that differ from each pattern
  always_ff @(posedge i_clk) begin
    if (i_first_pattern) begin
      fail_r <= i_raw_line ^ PATTERN_LINE;
    end else if (i_second_pattern) begin
      fail_r <= fail_r | (i_raw_line ^ ~PATTERN_LINE);
    end
  end

  // Place the corrected bit in the line
  always_comb begin
    corr_mask = '0;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      if (corr_valid_r && corr_beat_r == BEAT_IDX_W'(k)) begin
        corr_mask[k*BEAT_BITS+:BEAT_BITS] = corr_column_r;
      end
    end
  end

  // Reduce the failing bits per device
  always_comb begin
    dev_fail = '0;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      for (int d = 0; d < NUM_DEVICES; d++) begin
        dev_fail[d] |= |fail_r[k*BEAT_BITS+d*DEVICE_BITS+:DEVICE_BITS];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_classify) begin
      dev_fail_r   <= dev_fail;
      other_fail_r <= |(fail_r & ~corr_mask);
      corr_fail_r  <= |(fail_r & corr_mask);
    end
  end

  assign o_dev_fail = dev_fail_r;
  assign o_only_corrected = corr_fail_r && !other_fail_r;

  // Choose the write data in the cycle after the take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_wr_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_take) begin
      wr_pattern_r    <= i_wr_pattern;
      wr_complement_r <= i_wr_complement;
      wr_raw_r        <= i_wr_raw;
      wr_poison_r     <= i_wr_poison;
    end
  end

  always_comb begin
    wr_data_nxt = '0;
    if (wr_pattern_r) begin
      wr_data_nxt.raw   = 1'b1;
      wr_data_nxt.beats = wr_complement_r ? ~PATTERN_LINE : PATTERN_LINE;
    end else if (wr_raw_r) begin
      wr_data_nxt.raw   = 1'b1;
      wr_data_nxt.beats = saved_raw_r;
    end else if (wr_poison_r) begin
      wr_data_nxt.beats[LINE_BITS-1:0] = ECC_POISON_WORDS;
    end else begin
      wr_data_nxt.beats[LINE_BITS-1:0] = saved_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= wr_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_valid_r) begin
      out_data_r <= wr_data_nxt;
    end
  end

  assign o_wr_data_valid = out_valid_r;
  assign o_wr_data = out_data_r;
  assign o_wr_busy = wr_valid_r || out_valid_r;

`ifndef SYNTHESIS
  a_one_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_save, i_first_pattern, i_second_pattern}
  ))
  else $error("two captures of the read line in one cycle");

  a_one_write_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_take |-> $onehot0(
      {i_wr_pattern, i_wr_raw, i_wr_poison}
  ))
  else $error("write data of more than one kind");

  a_take_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_take |-> !wr_valid_r)
  else $error("WR take while the previous write data is still chosen");

  a_single_correction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_classify |-> $onehot0(corr_mask))
  else $error("more than one corrected bit in the step 2 line");
`endif

endmodule
