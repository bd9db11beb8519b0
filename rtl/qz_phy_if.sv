// PHY interface of one subchannel

module qz_phy_if
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter int WL_MAX = 16,
    parameter int RD_DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration. Only T_WL of the timing set is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t                   i_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dev_mark_t [NUM_RANKS-1:0] i_dev_mark,
    input  logic                      i_phy_init_done,
    output logic                      o_init_done,
    output logic                      o_idle,
    output logic      [NUM_RANKS-1:0] o_rank_idle,

    // Scheduler, write queue and recovery engine
    input  row_issue_t   i_row_issue,
    input  col_issue_t   i_col_issue,
    input  logic         i_wr_data_valid,
    input  wr_data_t     i_wr_data,
    input  logic         i_rec_wr_data_valid,
    input  rec_wr_data_t i_rec_wr_data,
    output logic         o_rd_credit_ok,

    // Decoded lines and error records
    output logic      o_dec_valid,
    output dec_line_t o_dec_line,
    output line_raw_t o_raw_line,
    output logic      o_log_valid,
    output log_rec_t  o_log_rec,

    // PHY
    output logic                  o_phy_row_valid,
    output logic [           3:0] o_phy_row_cmd,
    output logic [    RANK_W-1:0] o_phy_row_rank,
    output logic [      BG_W-1:0] o_phy_row_bg,
    output logic [    BANK_W-1:0] o_phy_row_bank,
    output logic [     ROW_W-1:0] o_phy_row_row,
    output logic                  o_phy_col_valid,
    output logic                  o_phy_col_wr,
    output logic                  o_phy_col_ap,
    output logic [    RANK_W-1:0] o_phy_col_rank,
    output logic [      BG_W-1:0] o_phy_col_bg,
    output logic [    BANK_W-1:0] o_phy_col_bank,
    output logic [     COL_W-1:0] o_phy_col_col,
    output logic                  o_phy_wrdata_valid,
    output logic [PHY_DATA_W-1:0] o_phy_wrdata,
    input  logic                  i_phy_rddata_valid,
    input  logic [PHY_DATA_W-1:0] i_phy_rddata
);

  // Write latency limits in controller cycles
  localparam int WL_MIN = 4;

  // Writes in flight between their data and its second PHY cycle, at one WR per two cycles
  localparam int WR_DEPTH = WL_MAX / 2;
  localparam int WR_PTR_W = $clog2(WR_DEPTH);
  localparam int WR_CNT_W = $clog2(WR_DEPTH + 1);
  localparam int RD_PTR_W = $clog2(RD_DEPTH);
  localparam int RD_CNT_W = $clog2(RD_DEPTH + 1);
  localparam int ROW_TABLE_DEPTH = NUM_RANKS * BANKS_PER_RANK;
  localparam int ROW_TABLE_W = $clog2(ROW_TABLE_DEPTH);

  localparam logic [WR_CNT_W-1:0] WR_FULL = WR_CNT_W'(WR_DEPTH);
  localparam logic [RD_CNT_W-1:0] RD_FULL = RD_CNT_W'(RD_DEPTH);

  // Address of a read, for its error record
  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [COL_W-1:0]  col;
    logic [ROW_W-1:0]  row;
  } rd_addr_t;

  // Read issued to the PHY
  typedef struct packed {
    src_e                src;
    logic [WQ_IDX_W-1:0] idx;
    logic                raw;
    rd_addr_t            addr;
  } rd_entry_t;

  typedef logic [BEATS_PER_LINE-1:0][BEAT_CHECK_BITS-1:0] line_check_t;

  // Command ports
  logic                                                   col_valid_r;
  logic                                                   col_wr_r;
  logic                                                   col_ap_r;
  logic        [         RANK_W-1:0]                      col_rank_r;
  logic        [           BG_W-1:0]                      col_bg_r;
  logic        [         BANK_W-1:0]                      col_bank_r;
  logic        [          COL_W-1:0]                      col_col_r;

  // Write data path
  logic                                                   wr_issue;
  logic        [         WL_MAX-1:0]                      wr_due_r;
  logic                                                   wr_start;
  logic                                                   wr_second_r;
  line_data_t                                             wr_mem_r        [       WR_DEPTH];
  line_check_t                                            wr_check_r      [       WR_DEPTH];
  logic        [       WR_DEPTH-1:0]                      wr_poison_r;
  logic        [       WR_DEPTH-1:0]                      wr_raw_r;
  logic        [       WR_PTR_W-1:0]                      wr_wptr_r;
  logic        [       WR_PTR_W-1:0]                      wr_rptr_r;
  logic        [       WR_CNT_W-1:0]                      wr_count_r;
  logic                                                   wr_push;
  logic                                                   wr_pop;
  line_data_t                                             wr_push_data;
  line_check_t                                            wr_push_check;
  wr_data_t                                               wr_head;
  logic                                                   wr_head_raw;
  line_check_t                                            wr_head_check;
  logic        [ HALF_LINE_BITS-1:0]                      wr_half;
  logic        [BEATS_PER_CYCLE-1:0][BEAT_CHECK_BITS-1:0] wr_half_check;

  // Open rows, for the address of error records
  logic        [          ROW_W-1:0]                      open_row_r      [ROW_TABLE_DEPTH];
  logic        [    ROW_TABLE_W-1:0]                      act_slot;
  logic        [    ROW_TABLE_W-1:0]                      rd_slot;

  // Read FIFO
  logic                                                   rd_issue;
  rd_entry_t                                              rd_entry;
  rd_entry_t                                              rd_mem_r        [       RD_DEPTH];
  logic        [       RD_PTR_W-1:0]                      rd_wptr_r;
  logic        [       RD_PTR_W-1:0]                      rd_rptr_r;
  logic        [       RD_CNT_W-1:0]                      rd_count_r;
  rd_entry_t                                              rd_head;
  dev_mark_t   [      NUM_RANKS-1:0]                      mark_r;
  dev_mark_t                                              rd_mark;

  // Read data
  logic                                                   rdata_valid_r;
  logic        [     PHY_DATA_W-1:0]                      rdata_r;
  logic                                                   rdata_second_r;
  logic                                                   rdata_keep_r;
  logic                                                   rdata_first;
  logic                                                   rdata_accept;
  logic                                                   rdata_stray;
  logic                                                   dec_in_valid;
  rd_addr_t                                               line_addr_r;
  rd_addr_t                                               log_addr_r;
  logic                                                   line_raw_r;
  logic                                                   log_raw_r;
  logic                                                   line_rec_r;
  logic        [     PHY_DATA_W-1:0]                      raw_first_r;
  logic        [     PHY_DATA_W-1:0]                      raw_second_r;

  // Decoder output and error records
  logic                                                   dec_valid;
  dec_line_t                                              dec_line;
  logic                                                   dec_log;
  logic                                                   stray_pending_r;
  logic                                                   log_valid_r;
  log_rec_t                                               log_rec_r;

  // Register the column command port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_valid_r <= 1'b0;
      col_wr_r    <= 1'b0;
      col_ap_r    <= 1'b0;
      col_rank_r  <= '0;
      col_bg_r    <= '0;
      col_bank_r  <= '0;
      col_col_r   <= '0;
    end else begin
      col_valid_r <= i_col_issue.valid;
      col_wr_r    <= i_col_issue.cmd == COL_WR;
      col_ap_r    <= i_col_issue.ap;
      col_rank_r  <= i_col_issue.rank;
      col_bg_r    <= i_col_issue.bg;
      col_bank_r  <= i_col_issue.bank;
      col_col_r   <= i_col_issue.col;
    end
  end

  // Drive the row command port from the scheduler's row_issue_r
  // The row command is registered at the scheduler's output, a cycle after
  // its pick, so it reaches the PHY beside the column command of that pick.
  assign o_phy_row_valid = i_row_issue.cmd != ROW_NOP;
  assign o_phy_row_cmd = i_row_issue.cmd;
  assign o_phy_row_rank = i_row_issue.rank;
  assign o_phy_row_bg = i_row_issue.bg;
  assign o_phy_row_bank = i_row_issue.bank;
  assign o_phy_row_row = i_row_issue.row;
  assign o_phy_col_valid = col_valid_r;
  assign o_phy_col_wr = col_wr_r;
  assign o_phy_col_ap = col_ap_r;
  assign o_phy_col_rank = col_rank_r;
  assign o_phy_col_bg = col_bg_r;
  assign o_phy_col_bank = col_bank_r;
  assign o_phy_col_col = col_col_r;
  assign o_init_done = i_phy_init_done;

  // Report idle only once the last write data has left for the PHY
  assign o_idle = !col_valid_r && wr_due_r == '0 && !wr_second_r && wr_count_r == '0
      && !o_phy_wrdata_valid && rd_count_r == '0;

  // Follow the reads in flight and the write data due of each rank
  // A rank's write data has left once WL_MAX + 2 cycles have passed since its
  // last WR, the same margin that the subchannel's idle takes from wr_due_r.
  logic [NUM_RANKS-1:0][RD_CNT_W-1:0] rank_rd_count_r;
  logic [NUM_RANKS-1:0][  WL_MAX+1:0] rank_wr_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_rd_count_r <= '0;
      rank_wr_due_r   <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        rank_rd_count_r[r] <= rank_rd_count_r[r]
            + RD_CNT_W'(rd_issue && (i_col_issue.rank == RANK_W'(r)))
            - RD_CNT_W'(rdata_accept && (rd_head.addr.rank == RANK_W'(r)));
        rank_wr_due_r[r] <= {
          rank_wr_due_r[r][WL_MAX:0], wr_issue && (i_col_issue.rank == RANK_W'(r))
        };
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      o_rank_idle[r] = (rank_rd_count_r[r] == '0) && (rank_wr_due_r[r] == '0) &&
          !(col_valid_r && (col_rank_r == RANK_W'(r)));
    end
  end

  // Count each WR's age from the cycle it is on the port
  assign wr_issue = i_col_issue.valid && i_col_issue.cmd == COL_WR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_due_r <= '0;
    end else begin
      wr_due_r <= {wr_due_r[WL_MAX-2:0], wr_issue};
    end
  end

  // Start encoding one cycle ahead of the first data cycle
  always_comb begin
    wr_start = 1'b0;
    for (int k = 0; k < WL_MAX; k++) begin
      if (32'(i_timing.wl) == k + 1) begin
        wr_start = wr_due_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_second_r <= 1'b0;
    end else begin
      wr_second_r <= wr_start;
    end
  end

  // Split raw recovery beats into the data array and the check-byte array
  always_comb begin
    wr_push_data  = i_wr_data.data;
    wr_push_check = '0;
    if (i_rec_wr_data_valid) begin
      wr_push_data = i_rec_wr_data.beats[LINE_BITS-1:0];
      for (int k = 0; k < BEATS_PER_LINE; k++) begin
        wr_push_check[k] = i_rec_wr_data.beats[k*BEAT_BITS+BEAT_DATA_BITS+:BEAT_CHECK_BITS];
        if (i_rec_wr_data.raw) begin
          wr_push_data[k*BEAT_DATA_BITS+:BEAT_DATA_BITS] =
              i_rec_wr_data.beats[k*BEAT_BITS+:BEAT_DATA_BITS];
        end
      end
    end
  end

  // Hold write data until it is due. The flags and check bytes sit in their
  // own registers so that each array stays within the size kept in flops.
  assign wr_push = i_wr_data_valid || i_rec_wr_data_valid;
  assign wr_pop = wr_second_r;
  assign wr_head.data = wr_mem_r[wr_rptr_r];
  assign wr_head.poison = wr_poison_r[wr_rptr_r];
  assign wr_head_raw = wr_raw_r[wr_rptr_r];
  assign wr_head_check = wr_check_r[wr_rptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_wptr_r  <= '0;
      wr_rptr_r  <= '0;
      wr_count_r <= '0;
    end else begin
      if (wr_push) begin
        wr_wptr_r <= (32'(wr_wptr_r) == WR_DEPTH - 1) ? '0 : wr_wptr_r + 1'b1;
      end
      if (wr_pop) begin
        wr_rptr_r <= (32'(wr_rptr_r) == WR_DEPTH - 1) ? '0 : wr_rptr_r + 1'b1;
      end
      wr_count_r <= wr_count_r + WR_CNT_W'(wr_push) - WR_CNT_W'(wr_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_push) begin
      wr_mem_r[wr_wptr_r]    <= wr_push_data;
      wr_check_r[wr_wptr_r]  <= wr_push_check;
      wr_poison_r[wr_wptr_r] <= i_wr_data_valid && i_wr_data.poison;
      wr_raw_r[wr_wptr_r]    <= i_rec_wr_data_valid && i_rec_wr_data.raw;
    end
  end

  // Encode one half line per cycle
  assign wr_half = wr_second_r ? wr_head.data[LINE_BITS-1:HALF_LINE_BITS] :
      wr_head.data[HALF_LINE_BITS-1:0];
  assign wr_half_check = wr_second_r ? wr_head_check[BEATS_PER_LINE-1:BEATS_PER_CYCLE] :
      wr_head_check[BEATS_PER_CYCLE-1:0];

  qz_ecc_enc u_enc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (wr_start || wr_second_r),
      .i_second(wr_second_r),
      .i_poison(wr_head.poison),
      .i_raw   (wr_head_raw),
      .i_data  (wr_half),
      .i_check (wr_half_check),
      .o_valid (o_phy_wrdata_valid),
      .o_beats (o_phy_wrdata)
  );

  // Track open rows from row_issue_r
  // A column command reaches a bank two cycles after its ACT's pick at the
  // earliest, when the table already holds the row.
  assign act_slot = ROW_TABLE_W'({i_row_issue.rank, i_row_issue.bg, i_row_issue.bank});
  assign rd_slot  = ROW_TABLE_W'({i_col_issue.rank, i_col_issue.bg, i_col_issue.bank});

  always_ff @(posedge i_clk) begin
    if (i_row_issue.cmd == ROW_ACT) begin
      open_row_r[act_slot] <= i_row_issue.row;
    end
  end

  // Queue each RD in command order
  assign rd_issue = i_col_issue.valid && i_col_issue.cmd == COL_RD;

  always_comb begin
    rd_entry           = '0;
    rd_entry.src       = i_col_issue.src;
    rd_entry.idx       = i_col_issue.idx;
    rd_entry.raw       = i_col_issue.raw;
    rd_entry.addr.rank = i_col_issue.rank;
    rd_entry.addr.bg   = i_col_issue.bg;
    rd_entry.addr.bank = i_col_issue.bank;
    rd_entry.addr.col  = i_col_issue.col;
    rd_entry.addr.row  = open_row_r[rd_slot];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wptr_r  <= '0;
      rd_rptr_r  <= '0;
      rd_count_r <= '0;
    end else begin
      if (rd_issue) begin
        rd_wptr_r <= rd_wptr_r + 1'b1;
      end
      if (rdata_accept) begin
        rd_rptr_r <= rd_rptr_r + 1'b1;
      end
      rd_count_r <= rd_count_r + RD_CNT_W'(rd_issue) - RD_CNT_W'(rdata_accept);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_mem_r[rd_wptr_r] <= rd_entry;
    end
  end

  assign rd_head        = rd_mem_r[rd_rptr_r];
  assign o_rd_credit_ok = rd_count_r != RD_FULL;

  // Capture read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_valid_r <= 1'b0;
    end else begin
      rdata_valid_r <= i_phy_rddata_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phy_rddata_valid) begin
      rdata_r <= i_phy_rddata;
    end
  end

  // Pair the cycles of each burst, and drop a burst that no RD is waiting for
  assign rdata_first  = rdata_valid_r && !rdata_second_r;
  assign rdata_accept = rdata_first && rd_count_r != '0;
  assign rdata_stray  = rdata_first && rd_count_r == '0;
  assign dec_in_valid = rdata_accept || (rdata_valid_r && rdata_second_r && rdata_keep_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_second_r <= 1'b0;
      rdata_keep_r   <= 1'b0;
    end else begin
      rdata_second_r <= rdata_first;
      rdata_keep_r   <= rdata_accept;
    end
  end

  // Take the marks as they were in the first data cycle, which rdata_r now holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
    end else begin
      mark_r <= i_dev_mark;
    end
  end

  always_comb begin
    rd_mark = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (32'(rd_head.addr.rank) == r) begin
        rd_mark = mark_r[r];
      end
    end
  end

  qz_ecc_dec u_dec (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(dec_in_valid),
      .i_first(rdata_accept),
      .i_beats(rdata_r),
      .i_src  (rd_head.src),
      .i_idx  (rd_head.idx),
      .i_rank (rd_head.addr.rank),
      .i_mark (rd_mark),
      .o_valid(dec_valid),
      .o_line (dec_line)
  );

  assign o_dec_valid = dec_valid;
  assign o_dec_line  = dec_line;

  // Follow each line's address to the decoder output
  always_ff @(posedge i_clk) begin
    if (rdata_accept) begin
      line_addr_r <= rd_head.addr;
      line_raw_r  <= rd_head.raw;
      line_rec_r  <= rd_head.src == SRC_RECOVERY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_in_valid && !rdata_accept) begin
      log_addr_r <= line_addr_r;
      log_raw_r  <= line_raw_r;
    end
  end

  // Keep the received beats of a recovery read beside its decoded line. The
  // engine has one read outstanding, so they hold until it takes them.
  always_ff @(posedge i_clk) begin
    if (rdata_accept && rd_head.src == SRC_RECOVERY) begin
      raw_first_r <= rdata_r;
    end
    if (dec_in_valid && !rdata_accept && line_rec_r) begin
      raw_second_r <= rdata_r;
    end
  end

  assign o_raw_line = {raw_second_r, raw_first_r};

  // Report every line that was not clean, and every dropped burst. A raw
  // read carries a test pattern, so it gives no record.
  assign dec_log = dec_valid && dec_line.verdict != VERDICT_CLEAN && !log_raw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stray_pending_r <= 1'b0;
      log_valid_r     <= 1'b0;
    end else begin
      log_valid_r     <= dec_log || stray_pending_r;
      stray_pending_r <= rdata_stray || (stray_pending_r && dec_log);
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_log) begin
      log_rec_r.result   <= ISO_CLEAN;
      log_rec_r.rank     <= log_addr_r.rank;
      log_rec_r.device   <= dec_line.err_device;
      log_rec_r.beat     <= dec_line.err_beat;
      log_rec_r.syndrome <= dec_line.err_syndrome;
      log_rec_r.row      <= log_addr_r.row;
      log_rec_r.bg       <= log_addr_r.bg;
      log_rec_r.bank     <= log_addr_r.bank;
      log_rec_r.col      <= log_addr_r.col;
      case (dec_line.verdict)
        VERDICT_CORRECTED: log_rec_r.kind <= LOG_CORRECTED;
        VERDICT_UNCORR:    log_rec_r.kind <= LOG_UNCORR;
        default:           log_rec_r.kind <= LOG_POISON_READ;
      endcase
    end else if (stray_pending_r) begin
      log_rec_r      <= '0;
      log_rec_r.kind <= LOG_STRAY_DATA;
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log_rec   = log_rec_r;

`ifndef SYNTHESIS
  a_wl_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_issue |-> 32'(i_timing.wl) >= WL_MIN && 32'(i_timing.wl) <= WL_MAX)
  else $error("T_WL outside the supported range");

  a_wr_data_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_phy_col_valid && o_phy_col_wr |=> wr_push)
  else $error("write data missing the cycle after its WR");

  a_wr_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && wr_push |-> $past(
      o_phy_col_valid && o_phy_col_wr
  ))
  else $error("write data without a WR");

  a_wr_data_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_wr_data_valid && i_rec_wr_data_valid))
  else $error("write data from the write queue and the recovery engine in one cycle");

  a_raw_only_recovery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_col_issue.valid && i_col_issue.raw |-> i_col_issue.src == SRC_RECOVERY)
  else $error("raw column command of a source other than the recovery engine");

  a_wr_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_push |-> wr_count_r != WR_FULL || wr_pop)
  else $error("write data FIFO overflow");

  a_wr_data_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_start |-> wr_count_r != '0)
  else $error("write data not present when due");

  a_wr_bursts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_start && wr_second_r))
  else $error("two WR bursts overlap on the data bus");

  a_wr_burst_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_start |=> o_phy_wrdata_valid ##1 o_phy_wrdata_valid)
  else $error("write burst not two cycles long");

  a_wrdata_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_phy_wrdata_valid))
  else $error("write data valid unknown");

  // Every decoded line answers the oldest RD that has not been answered
  rd_entry_t rd_model_q[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_model_q.delete();
    end else begin
      if (dec_valid) begin
        a_line_of_oldest_rd :
        assert (rd_model_q.size() != 0 && dec_line.src == rd_model_q[0].src &&
                dec_line.idx == rd_model_q[0].idx && dec_line.rank == rd_model_q[0].addr.rank)
        else $error("decoded line without its RD, or out of RD order");
        if (rd_model_q.size() != 0) begin
          void'(rd_model_q.pop_front());
        end
      end
      if (rd_issue) begin
        rd_model_q.push_back(rd_entry);
      end
    end
  end

  a_rd_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> o_rd_credit_ok)
  else $error("RD issued without a read credit");

  a_rank_rd_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rdata_accept |-> rank_rd_count_r[rd_head.addr.rank] != '0)
  else $error("read data for rank %0d with no read of it in flight", rd_head.addr.rank);

  a_rank_idle_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &o_rank_idle |-> rd_count_r == '0)
  else $error("every rank idle with reads in flight");

  a_rd_burst_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rdata_accept |=> rdata_valid_r)
  else $error("read burst shorter than two cycles");

  a_row_col_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_row_issue.cmd == ROW_ACT && i_col_issue.valid |-> act_slot != rd_slot)
  else $error("column command to the bank of the ACT in row_issue_r");

  a_rank_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_col_issue.valid |-> 32'(i_col_issue.rank) < NUM_RANKS)
  else $error("column command to a rank that is not built");

  // Count recovery reads between their RD and their decoded line
  int rec_reads;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_reads <= 0;
    end else begin
      rec_reads <= rec_reads + int'(rd_issue && i_col_issue.src == SRC_RECOVERY) -
          int'(dec_valid && dec_line.src == SRC_RECOVERY);
    end
  end

  a_one_recovery_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rd_issue && i_col_issue.src == SRC_RECOVERY |-> rec_reads == 0)
  else $error("second recovery read while its raw line is still held");

  a_log_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rdata_stray && stray_pending_r))
  else $error("stray read data record lost");
`endif

endmodule
