// ECC testbench helpers
//
// Included inside a testbench module that declares rng_state, raw_line_t and
// record(ok, what).

  // Random numbers, identical in every simulator
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      data[k*BEAT_DATA_BITS+:BEAT_DATA_BITS] = next_random();
    end
    return data;
  endfunction

  function automatic line_data_t poison_line();
    line_data_t data;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      data[k*BEAT_DATA_BITS+:BEAT_DATA_BITS] = 32'h9e37_79b9 * (k + 1);
    end
    return data;
  endfunction

  // Encode with the model
  function automatic raw_line_t encode_line(line_data_t data);
    raw_line_t beats;
    for (int k = 0; k < BEATS_PER_LINE; k++) begin
      logic [BEAT_DATA_BITS-1:0] word;
      int check;
      word  = data[k*BEAT_DATA_BITS+:BEAT_DATA_BITS];
      check = ecc_model_check_bits(int'(word));
      if (check >= (1 << BEAT_CHECK_BITS)) begin
        record(1'b0, "model check bits out of range");
      end
      beats[k*BEAT_BITS+:BEAT_BITS] = {check[BEAT_CHECK_BITS-1:0], word};
    end
    return beats;
  endfunction
