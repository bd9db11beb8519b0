// Error log and error counters

module qz_regs_log
  import qz_pkg::*;
#(
    parameter  int NUM_SUBCH  = 2,
    parameter  int NUM_RANKS  = 2,
    parameter  int LOST_IN_W  = 2,
    localparam int LOG_INPUTS = 2 * NUM_SUBCH
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // Record 2s + 1 of subchannel s follows record 2s
    input  logic     [LOG_INPUTS-1:0]                      i_log_valid,
    input  log_rec_t [LOG_INPUTS-1:0]                      i_log_rec,
    input  logic     [ NUM_SUBCH-1:0][LOST_IN_W-1:0]       i_merge_lost,
    input  logic                                           i_pop,
    output logic     [           4:0]                      o_count,
    output logic     [           7:0]                      o_lost,
    output logic     [          31:0]                      o_head_data0,
    output logic     [          31:0]                      o_head_data1,
    output logic     [ NUM_SUBCH-1:0][NUM_RANKS-1:0][31:0] o_ce_count,
    output logic     [ NUM_SUBCH-1:0][NUM_RANKS-1:0][31:0] o_ue_count,
    output logic                                           o_ce_event,
    output logic                                           o_ue_event,
    output logic                                           o_overflow_event,
    output logic                                           o_isolation_event,
    output logic                                           o_sweep_event
);

  localparam int LOG_DEPTH = 16;
  localparam int CNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int DROP_W = $clog2(LOG_INPUTS + 1);
  localparam int SUBCH_W = 1;
  localparam int LOST_W = 8;
  localparam int LOST_SUM_W = LOST_IN_W + 2;
  localparam int ERR_COUNT_W = 32;
  localparam logic [LOST_W-1:0] LOST_MAX = '1;

  typedef struct packed {
    logic [SUBCH_W-1:0] subch;
    log_rec_t           rec;
  } log_entry_t;

  log_entry_t [LOG_INPUTS-1:0]                                 entries;
  log_entry_t                                                  head_entry;
  logic                                                        head_valid;
  logic       [     CNT_W-1:0]                                 count;
  logic       [    DROP_W-1:0]                                 dropped;
  logic       [    LOST_W-1:0]                                 lost_r;
  logic       [    LOST_W-1:0]                                 lost_nxt;
  logic       [LOST_SUM_W-1:0]                                 merge_lost;
  logic       [LOG_INPUTS-1:0][NUM_RANKS-1:0]                  ce_hit;
  logic       [LOG_INPUTS-1:0][NUM_RANKS-1:0]                  ue_hit;
  logic       [ NUM_SUBCH-1:0][NUM_RANKS-1:0][            1:0] ce_inc;
  logic       [ NUM_SUBCH-1:0][NUM_RANKS-1:0][            1:0] ue_inc;
  logic       [ NUM_SUBCH-1:0][NUM_RANKS-1:0][ERR_COUNT_W-1:0] ce_count_r;
  logic       [ NUM_SUBCH-1:0][NUM_RANKS-1:0][ERR_COUNT_W-1:0] ue_count_r;
  log_entry_t                                                  head;

  // Store records in subchannel order while there is room
  always_comb begin
    for (int s = 0; s < LOG_INPUTS; s++) begin
      entries[s] = '{subch: SUBCH_W'(s / 2), rec: i_log_rec[s]};
    end
  end

  qz_rec_buf #(
      .WIDTH ($bits(log_entry_t)),
      .DEPTH (LOG_DEPTH),
      .INPUTS(LOG_INPUTS)
  ) u_buf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_log_valid),
      .i_entry  (entries),
      .o_dropped(dropped),
      .i_pop    (i_pop),
      .o_valid  (head_valid),
      .o_head   (head_entry),
      .o_count  (count)
  );

  // Add the records that the merge buffers lost
  always_comb begin
    merge_lost = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      merge_lost = merge_lost + LOST_SUM_W'(i_merge_lost[s]);
    end
  end

  // Count lost records, saturating
  always_comb begin
    if (32'(lost_r) + 32'(dropped) + 32'(merge_lost) > 32'(LOST_MAX)) begin
      lost_nxt = LOST_MAX;
    end else begin
      lost_nxt = lost_r + LOST_W'(dropped) + LOST_W'(merge_lost);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= '0;
    end else begin
      lost_r <= lost_nxt;
    end
  end

  // Classify records per input and rank
  always_comb begin
    for (int s = 0; s < LOG_INPUTS; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        ce_hit[s][r] = i_log_valid[s] && (32'(i_log_rec[s].rank) == r) &&
            (i_log_rec[s].kind == LOG_CORRECTED);
        ue_hit[s][r] = i_log_valid[s] && (32'(i_log_rec[s].rank) == r) &&
            (i_log_rec[s].kind == LOG_UNCORR || i_log_rec[s].kind == LOG_POISON_READ);
      end
    end
  end

  // Add up both records of a subchannel
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        ce_inc[s][r] = 2'(ce_hit[2*s][r]) + 2'(ce_hit[2*s+1][r]);
        ue_inc[s][r] = 2'(ue_hit[2*s][r]) + 2'(ue_hit[2*s+1][r]);
      end
    end
  end

  // Count corrected and uncorrectable lines, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_count_r <= '0;
      ue_count_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (ce_count_r[s][r] > '1 - ERR_COUNT_W'(ce_inc[s][r])) begin
            ce_count_r[s][r] <= '1;
          end else begin
            ce_count_r[s][r] <= ce_count_r[s][r] + ERR_COUNT_W'(ce_inc[s][r]);
          end
          if (ue_count_r[s][r] > '1 - ERR_COUNT_W'(ue_inc[s][r])) begin
            ue_count_r[s][r] <= '1;
          end else begin
            ue_count_r[s][r] <= ue_count_r[s][r] + ERR_COUNT_W'(ue_inc[s][r]);
          end
        end
      end
    end
  end

  // Report events for the interrupt status
  always_comb begin
    o_ce_event        = 1'b0;
    o_ue_event        = 1'b0;
    o_isolation_event = 1'b0;
    o_sweep_event     = 1'b0;
    for (int s = 0; s < LOG_INPUTS; s++) begin
      if (i_log_valid[s]) begin
        if (i_log_rec[s].kind == LOG_CORRECTED) begin
          o_ce_event = 1'b1;
        end
        if (i_log_rec[s].kind == LOG_UNCORR || i_log_rec[s].kind == LOG_POISON_READ ||
            i_log_rec[s].kind == LOG_POISON_SET || i_log_rec[s].kind == LOG_SCRUB_POISON) begin
          o_ue_event = 1'b1;
        end
        if (i_log_rec[s].kind == LOG_ISO_RESULT) begin
          o_isolation_event = 1'b1;
        end
        if (i_log_rec[s].kind == LOG_RH_SWEEP) begin
          o_sweep_event = 1'b1;
        end
      end
    end
  end

  assign o_overflow_event = (dropped != '0) || (merge_lost != '0);

  // Format the oldest record
  assign head = head_valid ? head_entry : '0;

  always_comb begin
    o_head_data0        = '0;
    o_head_data0[3:0]   = head.rec.kind;
    o_head_data0[4]     = head.subch;
    o_head_data0[5]     = head.rec.rank;
    o_head_data0[8:6]   = head.rec.device;
    o_head_data0[12:9]  = head.rec.beat;
    o_head_data0[20:13] = head.rec.syndrome;
    o_head_data0[23:21] = head.rec.result;
    o_head_data1        = '0;
    o_head_data1[15:0]  = head.rec.row;
    o_head_data1[18:16] = head.rec.bg;
    o_head_data1[20:19] = head.rec.bank;
    o_head_data1[26:21] = head.rec.col;
  end

  assign o_count    = count;
  assign o_lost     = lost_r;
  assign o_ce_count = ce_count_r;
  assign o_ue_count = ue_count_r;

`ifndef SYNTHESIS
  // Count every lost record, at the log and in the merge buffers
  longint lost_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_total <= 0;
    end else begin
      lost_total <= lost_total + longint'(dropped) + longint'(merge_lost);
    end
  end

  a_lost_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(lost_r) == ((lost_total > longint'(LOST_MAX)) ? 32'(LOST_MAX) : 32'(lost_total)))
  else $error("lost-record count %0d, records lost %0d", lost_r, lost_total);

  for (genvar s = 0; s < LOG_INPUTS; s++) begin : g_kind_check
    a_record_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_valid[s] |-> i_log_rec[s].kind != LOG_NONE)
    else $error("error record without a type");
  end
`endif

endmodule
