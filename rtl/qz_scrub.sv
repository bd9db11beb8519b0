// Patrol scrub

module qz_scrub
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic                        i_enable,
    input logic                        i_drain,
    input logic [SCRUB_INTERVAL_W-1:0] i_scrub_interval,
    input logic [ CAPACITY_UNIT_W-1:0] i_capacity_mib,
    input logic [           CAP_W-1:0] i_starve_cap,

    // Bank table
    input bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    input logic        [NUM_BANK_IDX-1:0] i_bank_has_hit,

    // Requests and takes
    output aux_row_t o_scrub_row,
    input  logic     i_scrub_row_take,
    output aux_col_t o_scrub_col,
    input  logic     i_scrub_col_take,

    // Decoded lines; only the source, rank and verdict are read
    input logic      i_dec_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_line_t i_dec_line,
    /* verilator lint_on UNUSEDSIGNAL */

    // Isolations
    input  logic        i_iso_busy,
    output logic        o_iso_req_valid,
    input  logic        i_iso_req_ready,
    input  logic        i_iso_req_refused,
    output iso_req_t    o_iso_req,
    input  line_bcast_t i_iso_done,
    input  mark_set_t   i_mark_set,
    input  line_bcast_t i_blk,

    // One pulse for each wrap of the last rank
    output logic o_pass
);

  localparam int ROWS_PER_MIB_LOG2 = NUM_SUBCH == 2 ? 1 : 3;
  localparam int ROW_LIMIT_W = ROW_W + 1;
  localparam logic [ROW_LIMIT_W-1:0] MAX_ROWS = ROW_LIMIT_W'(1 << ROW_W);
  localparam int RANK_IDX_W = NUM_RANKS > 1 ? $clog2(NUM_RANKS) : 1;

  typedef enum logic [1:0] {
    RANK_IDLE,
    RANK_WANT,
    RANK_OUT,
    RANK_WAIT
  } rank_state_e;

  // Line position of one rank, incremented column first
  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [COL_W-1:0]  col;
  } pos_t;

  typedef logic [RANK_IDX_W-1:0] rank_t;

  // Per-rank state
  rank_state_e                        state_r         [NUM_RANKS];
  rank_state_e                        state_nxt       [NUM_RANKS];
  pos_t                               pos_r           [NUM_RANKS];
  pos_t                               pos_nxt         [NUM_RANKS];
  logic        [       NUM_RANKS-1:0] retried_r;
  logic        [       NUM_RANKS-1:0] retried_nxt;
  logic        [           CAP_W-1:0] wait_r          [NUM_RANKS];
  logic        [       NUM_RANKS-1:0] advance;
  logic        [       NUM_RANKS-1:0] wrap;
  pos_t                               pos_inc         [NUM_RANKS];

  // Interval and round
  logic        [SCRUB_INTERVAL_W-1:0] count_r;
  logic        [SCRUB_INTERVAL_W-1:0] last_count_r;
  logic                               interval_off_r;
  logic        [     ROW_LIMIT_W-1:0] row_limit_r;
  logic                               stopped;
  logic                               round_idle;
  logic                               round_start;

  // Requests of each rank
  bank_idx_t   [       NUM_RANKS-1:0] rank_bank;
  logic        [       NUM_RANKS-1:0] col_want;
  logic        [       NUM_RANKS-1:0] row_want;
  logic        [       NUM_RANKS-1:0] pre_want;
  rank_t                              col_rank;
  rank_t                              row_rank;
  aux_row_t                           row_r;
  aux_row_t                           row_nxt;
  aux_col_t                           col_r;
  aux_col_t                           col_nxt;

  // Decoded lines
  logic                               dec_scrub;
  rank_t                              dec_rank;
  logic                               dec_ask;
  logic                               dec_retry;
  logic                               iso_req_free;
  iso_req_t                           iso_line;
  logic                               iso_taken;
  rank_t                              iso_owner;
  logic                               iso_owner_valid;
  dram_addr_t  [       NUM_RANKS-1:0] rank_line;
  logic        [       NUM_RANKS-1:0] waiting;
  logic        [       NUM_RANKS-1:0] refused;
  logic        [       NUM_RANKS-1:0] leave;
  logic        [       NUM_RANKS-1:0] release_hit;
  logic        [       NUM_RANKS-1:0] line_hit;
  logic                               dec_again;
  logic                               dec_again_done;
  logic                               iso_load;
  logic                               pass_r;

  // Address of a rank's current line
  function automatic dram_addr_t line_addr(input logic [RANK_W-1:0] rank, input pos_t pos);
    dram_addr_t addr;
    addr.rank = rank;
    addr.row  = pos.row;
    addr.bg   = pos.bg;
    addr.bank = pos.bank;
    addr.col  = pos.col;
    return addr;
  endfunction

  // Lowest rank of a request vector
  function automatic rank_t lowest(input logic [NUM_RANKS-1:0] vec);
    lowest = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (vec[r]) lowest = rank_t'(r);
    end
  endfunction

  // Rows below the capacity, at most the build maximum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_limit_r <= '0;
    end else if (i_capacity_mib >= CAPACITY_UNIT_W'(MAX_ROWS >> ROWS_PER_MIB_LOG2)) begin
      row_limit_r <= MAX_ROWS;
    end else begin
      row_limit_r <= ROW_LIMIT_W'(i_capacity_mib << ROWS_PER_MIB_LOG2);
    end
  end

  // Settle the interval's last count and its off flag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_count_r   <= '0;
      interval_off_r <= 1'b1;
    end else begin
      last_count_r   <= i_scrub_interval - 1'b1;
      interval_off_r <= i_scrub_interval == '0;
    end
  end

  // Count the interval; a round starts once the last one has ended
  assign stopped = !i_enable || i_drain || interval_off_r;

  always_comb begin
    round_idle = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (state_r[r] != RANK_IDLE) round_idle = 1'b0;
    end
  end

  assign round_start = !stopped && count_r >= last_count_r && round_idle && row_limit_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || interval_off_r) begin
      count_r <= '0;
    end else if (round_start) begin
      count_r <= '0;
    end else if (!i_drain && count_r < last_count_r) begin
      count_r <= count_r + 1'b1;
    end
  end

  // Judge a returned scrub line
  assign dec_scrub = i_dec_valid && i_dec_line.src == SRC_SCRUB;
  assign dec_rank = NUM_RANKS > 1 ? rank_t'(i_dec_line.rank) : '0;
  assign dec_retry = dec_scrub && !stopped && i_dec_line.verdict == VERDICT_UNCORR
      && !retried_r[dec_rank];
  assign dec_ask = dec_scrub && !stopped && (i_dec_line.verdict == VERDICT_UNCORR
      ? retried_r[dec_rank]
      : i_dec_line.verdict == VERDICT_CORRECTED && !i_dec_line.erasure);

  // Load the request register only when it is free; a refused line waits
  assign iso_load = dec_ask && iso_req_free;
  assign iso_line = '{
          addr: line_addr(RANK_W'(dec_rank), pos_r[dec_rank]),
          src: ISO_SRC_SCRUB,
          uncorr: i_dec_line.verdict == VERDICT_UNCORR
      };

  qz_iso_req_reg u_iso_req (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (iso_load),
      .i_capture(iso_load),
      .i_req    (iso_line),
      .o_free   (iso_req_free),
      .o_valid  (o_iso_req_valid),
      .i_ready  (i_iso_req_ready),
      .o_req    (o_iso_req)
  );

  // Wait after a request until the engine takes it; a refused rank reads its
  // line again at the next end or a mark of its rank
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_line[r] = line_addr(RANK_W'(r), pos_r[r]);
      waiting[r]   = state_r[r] == RANK_WAIT;
      leave[r]     = waiting[r] && refused[r] && stopped;
    end
  end

  assign iso_taken = o_iso_req_valid && i_iso_req_ready && !i_iso_req_refused;

  qz_iso_wait #(
      .ENTRIES(NUM_RANKS)
  ) u_iso_wait (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_entry_addr    (rank_line),
      .i_waiting       (waiting),
      .i_leave         (leave),
      .i_wait          (dec_ask),
      .i_wait_idx      (dec_rank),
      .i_wait_refused  (!iso_req_free),
      .i_req_load      (iso_load),
      .i_req_valid     (o_iso_req_valid),
      .i_req_ready     (i_iso_req_ready),
      .i_req_refused   (i_iso_req_refused),
      .i_iso_busy      (i_iso_busy),
      .i_iso_done      (i_iso_done),
      .i_iso_bit       ('0),
      .i_mark_set      (i_mark_set),
      .i_forget        ('0),
      .i_wait_bit      ('0),
      .o_release       (release_hit),
      .o_line_hit      (line_hit),
      .o_refused       (refused),
      .o_owner         (iso_owner),
      .o_owner_valid   (iso_owner_valid),
      .o_again         (dec_again),
      .o_again_verified(dec_again_done),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_wait_bit_match()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Next position of each rank, wrapping below the capacity
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      pos_inc[r] = pos_r[r] + 1'b1;
      wrap[r]    = &pos_r[r] || ROW_LIMIT_W'(pos_inc[r].row) >= row_limit_r;
      if (wrap[r]) begin
        pos_inc[r] = '0;
      end
    end
  end

  // Next rank state
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      state_nxt[r]   = state_r[r];
      pos_nxt[r]     = pos_r[r];
      retried_nxt[r] = retried_r[r];
      advance[r]     = 1'b0;

      // Start a round; a rank left past a smaller capacity starts again at row 0
      if (round_start) begin
        state_nxt[r]   = RANK_WANT;
        retried_nxt[r] = 1'b0;
        if (ROW_LIMIT_W'(pos_r[r].row) >= row_limit_r) begin
          pos_nxt[r] = '0;
        end
      end

      // Drop a wanted retry when scrubbing stops, and forget a first read
      if (stopped && state_r[r] == RANK_WANT) begin
        state_nxt[r] = RANK_IDLE;
        advance[r]   = retried_r[r];
      end

      if (i_scrub_col_take && col_r.addr.rank == RANK_W'(r)) begin
        state_nxt[r] = RANK_OUT;
      end

      if (dec_scrub && dec_rank == rank_t'(r)) begin
        if (dec_retry) begin
          state_nxt[r]   = RANK_WANT;
          retried_nxt[r] = 1'b1;
        end else if (dec_ask && !(dec_again && dec_again_done)) begin
          state_nxt[r]   = dec_again ? RANK_WANT : RANK_WAIT;
          retried_nxt[r] = 1'b0;
        end else begin
          state_nxt[r] = RANK_IDLE;
          advance[r]   = 1'b1;
        end
      end

      // End a wait: the line is done once the engine has its request or its
      // isolation has ended, and is read again otherwise
      if (waiting[r]) begin
        if (release_hit[r]) begin
          if (line_hit[r]) begin
            state_nxt[r] = RANK_IDLE;
            advance[r]   = 1'b1;
          end else begin
            state_nxt[r] = RANK_WANT;
          end
        end else if (iso_taken && iso_owner_valid && iso_owner == rank_t'(r) && !refused[r]) begin
          state_nxt[r] = RANK_IDLE;
          advance[r]   = 1'b1;
        end else if (leave[r]) begin
          state_nxt[r] = RANK_IDLE;
        end
      end

      if (advance[r]) begin
        pos_nxt[r]     = pos_inc[r];
        retried_nxt[r] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retried_r <= '0;
      pass_r    <= 1'b0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        state_r[r] <= RANK_IDLE;
        pos_r[r]   <= '0;
        wait_r[r]  <= '0;
      end
    end else begin
      retried_r <= retried_nxt;
      pass_r    <= advance[NUM_RANKS-1] && wrap[NUM_RANKS-1];
      for (int r = 0; r < NUM_RANKS; r++) begin
        state_r[r] <= state_nxt[r];
        pos_r[r]   <= pos_nxt[r];
        if (state_nxt[r] == RANK_WANT && state_r[r] != RANK_WANT) begin
          wait_r[r] <= '0;
        end else if (state_r[r] == RANK_WANT && !(&wait_r[r])) begin
          wait_r[r] <= wait_r[r] + 1'b1;
        end
      end
    end
  end

  assign o_pass = pass_r;

  // Form the requests again every cycle from the bank table. A PRE waits for
  // the queues' hits on the bank unless the read has waited past the cap.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_bank[r] = {RANK_W'(r), pos_r[r].bg, pos_r[r].bank};
      col_want[r] = state_r[r] == RANK_WANT && i_bank_state[rank_bank[r]].open
          && i_bank_state[rank_bank[r]].row == pos_r[r].row;
      pre_want[r] = state_r[r] == RANK_WANT && i_bank_state[rank_bank[r]].open
          && i_bank_state[rank_bank[r]].row != pos_r[r].row
          && (!i_bank_has_hit[rank_bank[r]] || wait_r[r] > i_starve_cap);
      row_want[r] = pre_want[r] || (state_r[r] == RANK_WANT && !i_bank_state[rank_bank[r]].open);
    end
  end

  assign col_rank = lowest(col_want);
  assign row_rank = lowest(row_want);

  // A take changes the bank or the rank's state, so the port rests one cycle
  always_comb begin
    col_nxt       = '0;
    col_nxt.cmd   = COL_RD;
    col_nxt.addr  = line_addr(RANK_W'(col_rank), pos_r[col_rank]);
    col_nxt.valid = |col_want && !i_scrub_col_take && !stopped;
    row_nxt       = '0;
    row_nxt.cmd   = pre_want[row_rank] ? ROW_PRE : ROW_ACT;
    row_nxt.addr  = line_addr(RANK_W'(row_rank), pos_r[row_rank]);
    row_nxt.valid = |row_want && !i_scrub_row_take && !stopped;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_r <= '0;
      row_r <= '0;
    end else begin
      col_r <= col_nxt;
      row_r <= row_nxt;
    end
  end

  // Stop at once in drain mode or when disabled; a blocked line waits
  always_comb begin
    o_scrub_col       = col_r;
    o_scrub_col.valid = col_r.valid && !stopped && !(i_blk.valid && i_blk.addr == col_r.addr);
    o_scrub_row       = row_r;
    o_scrub_row.valid = row_r.valid && !stopped;
  end

`ifndef SYNTHESIS
  a_col_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scrub_col_take |-> o_scrub_col.valid)
  else $error("scrub RD take without a request");

  // The scheduler gives the row take with the row broadcast, a cycle after
  // the pick, and the unit testbench in the cycle of the pick
  a_row_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_scrub_row_take |-> o_scrub_row.valid || $past(
      o_scrub_row.valid
  ))
  else $error("scrub row take without a request in its cycle or the cycle before");

  a_dec_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_scrub |-> int'(dec_rank) < NUM_RANKS && state_r[dec_rank] == RANK_OUT)
  else $error("scrub line for a rank with no read out");

  a_one_read_per_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scrub_col_take |-> state_r[rank_t'(col_r.addr.rank)] == RANK_WANT)
  else $error("second scrub read of a rank");

  // A rank that waits keeps its line unless the wait finishes the line, and a
  // rank never waits while another holds the only request register
  pos_t pos_prev_r[NUM_RANKS];

  always_ff @(posedge i_clk) begin
    pos_prev_r <= pos_r;
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank_assert
    a_wait_keeps_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[r] == RANK_WAIT && state_nxt[r] != RANK_IDLE |=> pos_r[r] == pos_prev_r[r])
    else $error("waiting scrub rank moved to another line");

    a_wait_refused_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[r] == RANK_WAIT && !refused[r] |-> o_iso_req_valid && iso_owner_valid
            && iso_owner == rank_t'(r))
    else $error("scrub rank waits with its request neither held nor refused");
  end

  a_stopped_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      stopped
  ) && stopped |-> !col_r.valid && !row_r.valid)
  else $error("scrub request formed while scrubbing is stopped");

  a_below_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scrub_col.valid |-> ROW_LIMIT_W'(o_scrub_col.addr.row) < row_limit_r)
  else $error("scrub read at or above the capacity");
`endif

endmodule
