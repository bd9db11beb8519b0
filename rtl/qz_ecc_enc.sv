// ECC encoder

module qz_ecc_enc
  import qz_pkg::*;
  import qz_ecc_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_valid,
    input  logic                                            i_second,
    input  logic                                            i_poison,
    input  logic                                            i_raw,
    input  logic [ HALF_LINE_BITS-1:0]                      i_data,
    input  logic [BEATS_PER_CYCLE-1:0][BEAT_CHECK_BITS-1:0] i_check,
    output logic                                            o_valid,
    output logic [     PHY_DATA_W-1:0]                      o_beats
);

  typedef logic [BEAT_DATA_BITS-1:0] word_t;
  typedef logic [BEAT_CHECK_BITS-1:0] check_t;

  logic [BEATS_PER_CYCLE-1:0][BEAT_DATA_BITS-1:0] words;
  logic [BEATS_PER_CYCLE-1:0][     BEAT_BITS-1:0] beats_nxt;
  logic                                           valid_r;
  logic                                           raw_r;
  logic [BEATS_PER_CYCLE-1:0][     BEAT_BITS-1:0] beats_r;

  function automatic check_t check_bits(word_t word);
    check_t check;
    for (int r = 0; r < BEAT_CHECK_BITS; r++) begin
      check[r] = ^(word & ECC_H_ROWS[r][BEAT_DATA_BITS-1:0]);
    end
    return check;
  endfunction

  // Select data or the poison signature
  always_comb begin
    for (int j = 0; j < BEATS_PER_CYCLE; j++) begin
      if (i_poison && !i_raw) begin
        words[j] = i_second ? ECC_POISON_WORDS[j+BEATS_PER_CYCLE] : ECC_POISON_WORDS[j];
      end else begin
        words[j] = i_data[j*BEAT_DATA_BITS+:BEAT_DATA_BITS];
      end
    end
  end

  // Append check bits, or pass raw beats unchanged
  always_comb begin
    for (int j = 0; j < BEATS_PER_CYCLE; j++) begin
      beats_nxt[j] = {i_raw ? i_check[j] : check_bits(words[j]), words[j]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      beats_r <= beats_nxt;
      raw_r   <= i_raw;
    end
  end

  assign o_valid = valid_r;
  assign o_beats = beats_r;

`ifndef SYNTHESIS
  function automatic logic all_codewords(logic [BEATS_PER_CYCLE-1:0][BEAT_BITS-1:0] beats);
    logic ok;
    ok = 1'b1;
    for (int j = 0; j < BEATS_PER_CYCLE; j++) begin
      for (int r = 0; r < SYNDROME_W; r++) begin
        if (^(beats[j] & ECC_H_ROWS[r]) != 1'b0) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("encoder valid unknown");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_second, i_poison, i_raw}
  ))
  else $error("encoder control unknown");

  a_codewords :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !raw_r && !$isunknown(
      o_beats
  ) |-> all_codewords(
      beats_r
  ))
  else $error("encoder produced a beat with a nonzero syndrome");
`endif

endmodule
