// Row-hammer count-min tables

module qz_rh_count
  import qz_pkg::*;
#(
    parameter  int NUM_RANKS  = 2,
    localparam int RANK_SEL_W = RANK_W,
    localparam int BANK_SEL_W = BG_W + BANK_W,
    localparam int EST_W      = RH_THRESHOLD_W + 1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [ RH_WINDOW_W-1:0] i_window,
    // Counted ACT of cycle t
    input  logic                    i_act_valid,
    input  logic [  RANK_SEL_W-1:0] i_act_rank,
    input  logic [  BANK_SEL_W-1:0] i_act_bank,
    input  logic [       ROW_W-1:0] i_act_row,
    // Table lookup at t + 3
    output logic                    o_lookup_valid,
    output logic [  RANK_SEL_W-1:0] o_lookup_rank,
    output logic [  BANK_SEL_W-1:0] o_lookup_bank,
    output logic [       ROW_W-1:0] o_lookup_row,
    // Estimate at t + 4
    output logic                    o_est_valid,
    output logic [       EST_W-1:0] o_est,
    // Banks and count of the ACTs whose verdict is still to come
    output logic [NUM_BANK_IDX-1:0] o_pending,
    output logic [             2:0] o_pending_count,
    // Reset of one bank's counters after its sweep
    input  logic                    i_clear_valid,
    input  logic [  RANK_SEL_W-1:0] i_clear_rank,
    input  logic [  BANK_SEL_W-1:0] i_clear_bank,
    output logic                    o_clear_done,
    output logic                    o_ready
);

  localparam int HASH_W = 9;
  localparam int SLOT_W = 3;
  localparam int SLOTS = 1 << SLOT_W;
  localparam int COUNT_W = 16;
  localparam int EPOCH_W = 2;
  localparam int CELL_W = 2 * COUNT_W + EPOCH_W;
  localparam int WORD_W = SLOTS * CELL_W;
  localparam int WORDS = 2048;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int LINE_W = HASH_W - SLOT_W;
  localparam int NUM_HASHES = 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic [COUNT_W-1:0] current;
    logic [COUNT_W-1:0] previous;
    logic [EPOCH_W-1:0] epoch;
  } cell_t;

  typedef logic [HASH_W-1:0] hash_t;

  // Hashes of a row, the second is the top nine bits
  function automatic hash_t hash0(input logic [ROW_W-1:0] row);
    return row[8:0] ^ {2'b00, row[15:9]};
  endfunction

  // Window counter and epoch
  logic [RH_WINDOW_W-1:0] window_count_r;
  logic [RH_WINDOW_W-1:0] window_count_nxt;
  logic [EPOCH_W-1:0] epoch_r;
  logic [EPOCH_W-1:0] epoch_nxt;

  always_comb begin
    window_count_nxt = window_count_r;
    epoch_nxt = epoch_r;
    if (i_window != '0) begin
      if ({1'b0, window_count_r} + 1'b1 >= {1'b0, i_window}) begin
        window_count_nxt = '0;
        epoch_nxt = epoch_r + 1'b1;
      end else begin
        window_count_nxt = window_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_count_r <= '0;
      epoch_r <= '0;
    end else begin
      window_count_r <= window_count_nxt;
      epoch_r <= epoch_nxt;
    end
  end

  // Pipeline stages
  logic s1_valid_r;
  logic [RANK_SEL_W-1:0] s1_rank_r;
  logic [BANK_SEL_W-1:0] s1_bank_r;
  logic [ROW_W-1:0] s1_row_r;
  hash_t [NUM_HASHES-1:0] s1_hash_r;

  logic s2_valid_r;
  logic [RANK_SEL_W-1:0] s2_rank_r;
  logic [BANK_SEL_W-1:0] s2_bank_r;
  logic [ROW_W-1:0] s2_row_r;
  hash_t [NUM_HASHES-1:0] s2_hash_r;

  logic s3_valid_r;
  logic [RANK_SEL_W-1:0] s3_rank_r;
  logic [BANK_SEL_W-1:0] s3_bank_r;
  logic [ROW_W-1:0] s3_row_r;
  logic [NUM_HASHES-1:0][EST_W-1:0] s3_sum_r;

  logic s4_valid_r;
  logic [RANK_SEL_W-1:0] s4_rank_r;
  logic [BANK_SEL_W-1:0] s4_bank_r;
  logic [EST_W-1:0] s4_est_r;

  logic [NUM_HASHES-1:0][EST_W-1:0] s2_sum;
  logic [NUM_HASHES-1:0][WORD_W-1:0] s2_word;
  logic [EST_W-1:0] s3_est;

  // Compute the hashes of the broadcast row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_act_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_rank_r    <= i_act_rank;
    s1_bank_r    <= i_act_bank;
    s1_row_r     <= i_act_row;
    s1_hash_r[0] <= hash0(i_act_row);
    s1_hash_r[1] <= i_act_row[15:7];
    s2_rank_r    <= s1_rank_r;
    s2_bank_r    <= s1_bank_r;
    s2_row_r     <= s1_row_r;
    s2_hash_r    <= s1_hash_r;
    s3_rank_r    <= s2_rank_r;
    s3_bank_r    <= s2_bank_r;
    s3_row_r     <= s2_row_r;
    s3_sum_r     <= s2_sum;
    s4_rank_r    <= s3_rank_r;
    s4_bank_r    <= s3_bank_r;
    s4_est_r     <= s3_est;
  end

  // Start-up clear of every word, then clears of one bank
  typedef enum logic [1:0] {
    CLR_START,
    CLR_IDLE,
    CLR_BANK
  } clear_state_e;

  clear_state_e clear_state_r;
  clear_state_e clear_state_nxt;
  logic [ADDR_W-1:0] clear_addr_r;
  logic [ADDR_W-1:0] clear_addr_nxt;
  logic [RANK_SEL_W-1:0] clear_rank_r;
  logic [RANK_SEL_W-1:0] clear_rank_nxt;
  logic [EPOCH_W-1:0] clear_epoch_r;
  logic [EPOCH_W-1:0] clear_epoch_nxt;
  logic [NUM_RANKS-1:0] clear_write;
  logic clear_step;
  logic [WORD_W-1:0] clear_word;

  // Steal the RAM cycles of a rank in which no ACT reads or writes
  always_comb begin
    clear_write = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (clear_state_r == CLR_START) begin
        clear_write[r] = 1'b1;
      end else if (clear_state_r == CLR_BANK && clear_rank_r == RANK_SEL_W'(r)) begin
        clear_write[r] = !(s1_valid_r && s1_rank_r == RANK_SEL_W'(r)) &&
            !(s2_valid_r && s2_rank_r == RANK_SEL_W'(r));
      end
    end
  end

  assign clear_step = |clear_write;

  always_comb begin
    clear_state_nxt = clear_state_r;
    clear_addr_nxt = clear_addr_r;
    clear_rank_nxt = clear_rank_r;
    clear_epoch_nxt = clear_epoch_r;
    o_clear_done = 1'b0;
    case (clear_state_r)
      CLR_START: begin
        clear_addr_nxt = clear_addr_r + 1'b1;
        if (clear_addr_r == ADDR_W'(WORDS - 1)) begin
          clear_state_nxt = CLR_IDLE;
        end
      end
      CLR_IDLE: begin
        if (i_clear_valid) begin
          clear_state_nxt = CLR_BANK;
          clear_rank_nxt  = i_clear_rank;
          clear_addr_nxt  = {i_clear_bank, LINE_W'(0)};
          clear_epoch_nxt = epoch_r;
        end
      end
      default: begin
        if (clear_step) begin
          clear_addr_nxt = clear_addr_r + 1'b1;
          if (clear_addr_r[LINE_W-1:0] == '1) begin
            clear_state_nxt = CLR_IDLE;
            o_clear_done = 1'b1;
          end
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_state_r <= CLR_START;
      clear_addr_r  <= '0;
    end else begin
      clear_state_r <= clear_state_nxt;
      clear_addr_r  <= clear_addr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    clear_rank_r  <= clear_rank_nxt;
    clear_epoch_r <= clear_epoch_nxt;
  end

  // A swept bank restarts at a count of one, because the sweep activated
  // every row of it once without counting.
  always_comb begin
    clear_word = '0;
    if (clear_state_r == CLR_BANK) begin
      for (int s = 0; s < SLOTS; s++) begin
        clear_word[s*CELL_W+:CELL_W] = {COUNT_W'(1), COUNT_W'(0), clear_epoch_r};
      end
    end
  end

  assign o_ready = (clear_state_r != CLR_START);

  // Counter RAMs, one per rank and hash
  logic [NUM_RANKS-1:0][NUM_HASHES-1:0][WORD_W-1:0] ram_rd_data;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic read_here;
    logic write_here;

    assign read_here  = s1_valid_r && (s1_rank_r == RANK_SEL_W'(r));
    assign write_here = s2_valid_r && (s2_rank_r == RANK_SEL_W'(r));

    for (genvar h = 0; h < NUM_HASHES; h++) begin : g_hash
      logic ram_en;
      logic ram_wr;
      logic [ADDR_W-1:0] ram_addr;
      logic [WORD_W-1:0] ram_wr_data;

      always_comb begin
        ram_en = read_here || write_here || clear_write[r];
        ram_wr = write_here || clear_write[r];
        ram_addr = clear_addr_r;
        ram_wr_data = clear_word;
        if (write_here) begin
          ram_addr = {s2_bank_r, s2_hash_r[h][HASH_W-1:SLOT_W]};
          ram_wr_data = s2_word[h];
        end else if (read_here) begin
          ram_addr = {s1_bank_r, s1_hash_r[h][HASH_W-1:SLOT_W]};
        end
      end

      qz_ram_sp #(
          .DEPTH(WORDS),
          .WIDTH(WORD_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_en     (ram_en),
          .i_wr     (ram_wr),
          .i_addr   (ram_addr),
          .i_wr_data(ram_wr_data),
          .o_rd_data(ram_rd_data[r][h])
      );
    end
  end

  // Age, count and write back the selected counter of each hash
  for (genvar h = 0; h < NUM_HASHES; h++) begin : g_update
    logic [WORD_W-1:0] word;
    logic [SLOT_W-1:0] slot;
    cell_t counter_old;
    cell_t counter_new;
    logic [EPOCH_W-1:0] age;
    logic [COUNT_W-1:0] current;
    logic [COUNT_W-1:0] previous;

    assign word = ram_rd_data[(NUM_RANKS>1)?s2_rank_r : '0][h];
    assign slot = s2_hash_r[h][SLOT_W-1:0];
    assign counter_old = word[slot*CELL_W+:CELL_W];
    assign age = epoch_r - counter_old.epoch;

    // A counter one epoch old moves to the previous count, an older one reads 0
    always_comb begin
      current  = '0;
      previous = '0;
      if (age == '0) begin
        current  = counter_old.current;
        previous = counter_old.previous;
      end else if (age == EPOCH_W'(1)) begin
        previous = counter_old.current;
      end
    end

    always_comb begin
      counter_new.current = (current == COUNT_MAX) ? current : current + 1'b1;
      counter_new.previous = previous;
      counter_new.epoch = epoch_r;
      s2_word[h] = word;
      s2_word[h][slot*CELL_W+:CELL_W] = counter_new;
      s2_sum[h] = EST_W'(counter_new.current) + EST_W'(previous);
    end
  end

  // Take the smaller sum as the estimate
  assign s3_est = (s3_sum_r[0] < s3_sum_r[1]) ? s3_sum_r[0] : s3_sum_r[1];

  assign o_lookup_valid = s3_valid_r;
  assign o_lookup_rank = s3_rank_r;
  assign o_lookup_bank = s3_bank_r;
  assign o_lookup_row = s3_row_r;
  assign o_est_valid = s4_valid_r;
  assign o_est = s4_est_r;

  // Hold every bank with an ACT in the pipeline
  always_comb begin
    o_pending = '0;
    if (s1_valid_r) o_pending[{s1_rank_r, s1_bank_r}] = 1'b1;
    if (s2_valid_r) o_pending[{s2_rank_r, s2_bank_r}] = 1'b1;
    if (s3_valid_r) o_pending[{s3_rank_r, s3_bank_r}] = 1'b1;
    if (s4_valid_r) o_pending[{s4_rank_r, s4_bank_r}] = 1'b1;
    o_pending_count = 3'(s1_valid_r) + 3'(s2_valid_r) + 3'(s3_valid_r) + 3'(s4_valid_r);
  end

`ifndef SYNTHESIS
  logic [NUM_RANKS-1:0] pipeline_ranks;

  always_comb begin
    pipeline_ranks = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      pipeline_ranks[r] = (s1_valid_r && s1_rank_r == RANK_SEL_W'(r)) ||
          (s2_valid_r && s2_rank_r == RANK_SEL_W'(r));
    end
  end

  a_no_act_in_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready |-> !i_act_valid)
  else $error("ACT counted during the start-up clear");

  a_no_lost_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(s1_valid_r && s2_valid_r && s1_rank_r == s2_rank_r))
  else
    $error(
        "ACT of rank %0d in the cycle after another, RAM read and write in one cycle", s1_rank_r
    );

  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (clear_write & pipeline_ranks) == '0)
  else $error("counter clear and an ACT in one RAM cycle");

  a_rank_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_act_valid |-> 32'(i_act_rank) < NUM_RANKS)
  else $error("ACT of a rank that is not built");

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_valid |-> clear_state_r == CLR_IDLE)
  else $error("bank clear requested while another runs");
`endif

endmodule
