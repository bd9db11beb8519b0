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

    // Pattern test verdict, valid two cycles after i_second_pattern
    output logic [NUM_DEVICES-1:0] o_dev_fail,
    output logic                   o_one_bit,
    output logic [   DEVICE_W-1:0] o_bit_device,
    output logic [ BEAT_IDX_W-1:0] o_bit_beat,
    output logic [ SYNDROME_W-1:0] o_bit_syndrome,
    output logic                   o_bit_corrected,
    output logic [NUM_DEVICES-1:0] o_corr_outside,
    output logic [NUM_DEVICES-1:0] o_corr_alias,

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
  localparam int LANE_W = $clog2(DEVICE_BITS);
  localparam int CYCLE_LANES = BEATS_PER_CYCLE * DEVICE_BITS;
  localparam int TREE_LEVELS = $clog2(CYCLE_LANES);

  // Failing bits of one device: any, two or more, and the first of them
  typedef struct packed {
    logic                  any;
    logic                  multi;
    logic [BEAT_IDX_W-1:0] beat;
    logic [LANE_W-1:0]     lane;
  } fail_sum_t;

  typedef fail_sum_t [NUM_DEVICES-1:0] dev_sum_t;

  // Step 2 line
  line_raw_t                      saved_raw_r;
  line_data_t                     saved_data_r;
  logic                           corr_valid_r;
  logic         [ BEAT_IDX_W-1:0] corr_beat_r;
  logic         [ SYNDROME_W-1:0] corr_syndrome_r;
  logic         [  BEAT_BITS-1:0] corr_column_r;

  // Pattern test
  logic                           pattern_read;
  line_raw_t                      read_fail;
  logic         [  BEAT_BITS-1:0] beat_fail;
  logic         [  BEAT_BITS-1:0] corr_beat_fail_r;
  dev_sum_t     [            1:0] half_sum;
  dev_sum_t     [            1:0] half_sum_r;
  logic                           half_valid_r;
  logic                           half_first_r;
  dev_sum_t                       dev_sum;
  dev_sum_t                       dev_sum_r;
  logic         [NUM_DEVICES-1:0] dev_multi;

  // Write data pipeline
  logic                           wr_valid_r;
  logic                           wr_pattern_r;
  logic                           wr_complement_r;
  logic                           wr_raw_r;
  logic                           wr_poison_r;
  rec_wr_data_t                   wr_data_nxt;
  logic                           out_valid_r;
  rec_wr_data_t                   out_data_r;

  function automatic fail_sum_t combine(fail_sum_t first, fail_sum_t second);
    fail_sum_t sum;
    sum.any   = first.any || second.any;
    sum.multi = first.multi || second.multi || (first.any && second.any);
    sum.beat  = first.any ? first.beat : second.beat;
    sum.lane  = first.any ? first.lane : second.lane;
    return sum;
  endfunction

  // Keep the step 2 line and the position of its single-bit correction
  always_ff @(posedge i_clk) begin
    if (i_save) begin
      saved_raw_r     <= i_raw_line;
      saved_data_r    <= i_data;
      corr_valid_r    <= i_single;
      corr_beat_r     <= i_err_beat;
      corr_syndrome_r <= i_err_syndrome;
      for (int b = 0; b < BEAT_BITS; b++) begin
        corr_column_r[b] <= i_err_syndrome == ECC_H_COLS[b];
      end
    end
  end

  // Find the bits that differ from the pattern of this read-back
  assign pattern_read = i_first_pattern || i_second_pattern;
  assign read_fail = i_raw_line ^ (i_second_pattern ? ~PATTERN_LINE : PATTERN_LINE);

  // Reduce each data cycle of 8 beats per device, one tree per cycle
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int d = 0; d < NUM_DEVICES; d++) begin
        fail_sum_t [TREE_LEVELS:0][CYCLE_LANES-1:0] node;
        node = '0;
        for (int j = 0; j < BEATS_PER_CYCLE; j++) begin
          for (int l = 0; l < DEVICE_BITS; l++) begin
            node[0][j*DEVICE_BITS+l].any =
                read_fail[(h*BEATS_PER_CYCLE+j)*BEAT_BITS+d*DEVICE_BITS+l];
            node[0][j*DEVICE_BITS+l].beat = BEAT_IDX_W'(h * BEATS_PER_CYCLE + j);
            node[0][j*DEVICE_BITS+l].lane = LANE_W'(l);
          end
        end
        for (int level = 0; level < TREE_LEVELS; level++) begin
          for (int i = 0; i < (CYCLE_LANES >> (level + 1)); i++) begin
            node[level+1][i] = combine(node[level][2*i], node[level][2*i+1]);
          end
        end
        half_sum[h][d] = node[TREE_LEVELS][0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= 1'b0;
    end else begin
      half_valid_r <= pattern_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pattern_read) begin
      half_sum_r   <= half_sum;
      half_first_r <= i_first_pattern;
    end
  end

  // Merge the two cycles and the earlier read-back. A bit that fails in both
  // read-backs is one bit, so equal first positions stay single.
  always_comb begin
    for (int d = 0; d < NUM_DEVICES; d++) begin
      fail_sum_t back;
      logic same;
      back = combine(half_sum_r[0][d], half_sum_r[1][d]);
      same = dev_sum_r[d].beat == back.beat && dev_sum_r[d].lane == back.lane;
      dev_sum[d] = back;
      if (!half_first_r) begin
        dev_sum[d].any = dev_sum_r[d].any || back.any;
        dev_sum[d].multi = dev_sum_r[d].multi || back.multi ||
            (dev_sum_r[d].any && back.any && !same);
        if (dev_sum_r[d].any) begin
          dev_sum[d].beat = dev_sum_r[d].beat;
          dev_sum[d].lane = dev_sum_r[d].lane;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (half_valid_r) begin
      dev_sum_r <= dev_sum;
    end
  end

  // Collect the failing bits of the beat that step 2 corrected
  always_comb begin
    beat_fail = '0;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      if (corr_beat_r == BEAT_IDX_W'(k)) begin
        beat_fail = read_fail[k*BEAT_BITS+:BEAT_BITS];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_first_pattern) begin
      corr_beat_fail_r <= beat_fail;
    end else if (i_second_pattern) begin
      corr_beat_fail_r <= corr_beat_fail_r | beat_fail;
    end
  end

  // Report the failing devices and the position of a single failing bit
  always_comb begin
    o_bit_device   = '0;
    o_bit_beat     = '0;
    o_bit_syndrome = '0;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      o_dev_fail[d] = dev_sum_r[d].any;
      dev_multi[d]  = dev_sum_r[d].multi;
      if (dev_sum_r[d].any) begin
        o_bit_device   = DEVICE_W'(d);
        o_bit_beat     = dev_sum_r[d].beat;
        o_bit_syndrome = ECC_H_COLS[d*DEVICE_BITS+int'(dev_sum_r[d].lane)];
      end
    end
    o_one_bit = o_dev_fail != '0 && (o_dev_fail & (o_dev_fail - 1'b1)) == '0 &&
        (o_dev_fail & dev_multi) == '0;
  end

  // Find whether a failing bit is the one that step 2 corrected. Each device
  // is compared on its own to keep the path short, so the answer names the
  // single failing bit only when o_one_bit is high.
  always_comb begin
    o_bit_corrected = 1'b0;
    for (int d = 0; d < NUM_DEVICES; d++) begin
      o_bit_corrected |= corr_valid_r && dev_sum_r[d].any && dev_sum_r[d].beat == corr_beat_r &&
          corr_column_r[d*DEVICE_BITS+int'(dev_sum_r[d].lane)];
    end
  end

  // For each device, find whether the step 2 correction lies outside it, and
  // whether its syndrome could also be an error of the device's failing lanes
  // in that beat. Such an error aliases to the corrected bit, so neither the
  // raw line nor the corrected data can be trusted.
  always_comb begin
    for (int d = 0; d < NUM_DEVICES; d++) begin
      logic [DEVICE_BITS-1:0] error;
      for (int b = 0; b < DEVICE_BITS; b++) begin
        error[b] = ^(corr_syndrome_r & ECC_DEV_INV[d][b]);
      end
      o_corr_outside[d] = corr_valid_r && corr_column_r[d*DEVICE_BITS+:DEVICE_BITS] == '0;
      o_corr_alias[d] = o_corr_outside[d] &&
          (error & ~corr_beat_fail_r[d*DEVICE_BITS+:DEVICE_BITS]) == '0;
    end
  end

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

  // Keep the plain map of failing bits and check the trees against it. The
  // position is that of the first read-back that failed, so it is checked for
  // a single bit only.
  line_raw_t shadow_fail_r;
  logic shadow_check;
  logic [NUM_DEVICES-1:0] shadow_bad;

  always_ff @(posedge i_clk) begin
    if (i_first_pattern) begin
      shadow_fail_r <= read_fail;
    end else if (i_second_pattern) begin
      shadow_fail_r <= shadow_fail_r | read_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_check <= 1'b0;
    end else begin
      shadow_check <= half_valid_r && !half_first_r;
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DEVICES; d++) begin
      int count;
      int first;
      count = 0;
      first = -1;
      for (int k = 0; k < BEATS_PER_LINE; k++) begin
        for (int l = 0; l < DEVICE_BITS; l++) begin
          if (shadow_fail_r[k*BEAT_BITS+d*DEVICE_BITS+l]) begin
            count++;
            if (first < 0) begin
              first = k * DEVICE_BITS + l;
            end
          end
        end
      end
      shadow_bad[d] = dev_sum_r[d].any != (count != 0) || dev_multi[d] != (count > 1) ||
          (count == 1 && int'({dev_sum_r[d].beat, dev_sum_r[d].lane}) != first);
    end
  end

  a_tree_matches_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_check |-> shadow_bad == '0)
  else $error("failing-bit summary of devices %b differs from the failing bits", shadow_bad);
`endif

endmodule
