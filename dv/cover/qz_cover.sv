// Cover checkers of the test plan

// Isolation steps and results
module qz_cover_recovery
  import qz_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic        [3:0] i_step,
    input logic              i_log_valid,
    input log_rec_t          i_log_rec,
    input logic        [2:0] i_req_valid,
    input iso_req_t    [2:0] i_req,
    input logic        [2:0] i_req_ready,
    input logic        [2:0] i_req_refused,
    input line_bcast_t       i_blk,
    input line_bcast_t       i_iso_done
);

  localparam int QUEUE_DEPTH = 4;

  // Name each point on a line of its own, because points that share a line are
  // merged into one count.
  c_step_idle :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd0);
  c_step_block :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd1);
  c_step_read :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd2);
  c_step_zero_wr :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd3);
  c_step_zero_rd :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd4);
  c_step_one_wr :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd5);
  c_step_one_rd :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd6);
  c_step_classify :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd7);
  c_step_restore :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd8);
  c_step_release :
  cover property (@(posedge i_clk) i_rst_n && i_step == 4'd9);

  logic result_valid;

  assign result_valid = i_rst_n && i_log_valid && i_log_rec.kind == LOG_ISO_RESULT;

  c_result_clean :
  cover property (@(posedge i_clk) result_valid && i_log_rec.result == iso_result_e'(0));
  c_result_transient :
  cover property (@(posedge i_clk) result_valid && i_log_rec.result == iso_result_e'(1));
  c_result_hard_bit :
  cover property (@(posedge i_clk) result_valid && i_log_rec.result == iso_result_e'(2));
  c_result_marked :
  cover property (@(posedge i_clk) result_valid && i_log_rec.result == iso_result_e'(3));
  c_result_multi :
  cover property (@(posedge i_clk) result_valid && i_log_rec.result == iso_result_e'(4));
  c_result_skipped :
  cover property (@(posedge i_clk) result_valid && i_log_rec.result == iso_result_e'(5));

  c_reset_isolating :
  cover property (@(posedge i_clk) $fell(i_rst_n) && i_step != '0);

  // Queued and running lines as the ports show them, to tell how many
  // entries a new line finds free
  dram_addr_t [QUEUE_DEPTH-1:0] queue_r;
  logic [2:0] count_r;
  logic run_valid_r;
  dram_addr_t run_addr_r;
  logic blk_prev_r;

  logic start;
  logic [2:0] count_start;
  logic run_valid;
  dram_addr_t run_addr;
  logic [2:0] match;
  logic [2:0] take_new;
  logic corrected_refused_last;
  logic uncorr_taken_last;

  always_comb begin
    start = i_blk.valid && !blk_prev_r && count_r != '0;
    count_start = count_r - 3'(start);
    run_valid = (run_valid_r && !i_iso_done.valid) || start;
    run_addr = start ? queue_r[0] : run_addr_r;
    corrected_refused_last = 1'b0;
    uncorr_taken_last = 1'b0;
    for (int p = 0; p < 3; p++) begin
      match[p] = run_valid && i_req[p].addr == run_addr;
      for (int k = 0; k < QUEUE_DEPTH; k++) begin
        if (k < int'(count_r) && queue_r[k] == i_req[p].addr) match[p] = 1'b1;
      end
      take_new[p] = i_req_valid[p] && i_req_ready[p] && !match[p];
      if (take_new[p] && int'(count_start) == QUEUE_DEPTH - 1) begin
        corrected_refused_last |= i_req_refused[p] && !i_req[p].uncorr;
        uncorr_taken_last |= !i_req_refused[p] && i_req[p].uncorr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
      count_r <= '0;
      run_valid_r <= 1'b0;
      run_addr_r <= '0;
      blk_prev_r <= 1'b0;
    end else begin
      logic [2:0] count;
      dram_addr_t [QUEUE_DEPTH-1:0] queue;
      queue = queue_r;
      if (start) begin
        for (int k = 0; k < QUEUE_DEPTH - 1; k++) queue[k] = queue_r[k+1];
      end
      count = count_start;
      for (int p = 0; p < 3; p++) begin
        if (take_new[p] && !i_req_refused[p] && int'(count) < QUEUE_DEPTH) begin
          queue[count] = i_req[p].addr;
          count = count + 1'b1;
        end
      end
      queue_r <= queue;
      count_r <= count;
      run_valid_r <= run_valid;
      run_addr_r <= run_addr;
      blk_prev_r <= i_blk.valid;
    end
  end

  c_iso_refused_one_free :
  cover property (@(posedge i_clk) i_rst_n && corrected_refused_last);
  c_iso_uncorr_last_entry :
  cover property (@(posedge i_clk) i_rst_n && uncorr_taken_last);

endmodule

// Verified reads of a queue that correct a bit other than the hard bit of
// their isolation and wait again, seen at the queue's ports. An entry counts
// as waiting from a provisional correction until its next column command, and
// as verified when an isolation of its line ends while it waits. A block of
// its line, or for the read queue a WR of it, clears the hard bit. An
// uncorrectable line marks the entry until its read ends, because its waits
// after pairs are not followed here, so a point is never hit by a read that
// the queue did not verify or did not let wait again.
module qz_cover_rewait
  import qz_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter bit HOST    = 1'b1
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input col_cand_t   i_col_cand,
    input logic        i_col_take,
    input logic        i_dec_valid,
    input dec_line_t   i_dec_line,
    input line_bcast_t i_iso_done,
    input hard_bit_t   i_iso_bit,
    input line_bcast_t i_blk,
    input line_bcast_t i_wr_issue
);

  dram_addr_t [ENTRIES-1:0] addr_r;
  logic [ENTRIES-1:0] waiting_r;
  logic [ENTRIES-1:0] verified_r;
  logic [ENTRIES-1:0] marked_r;
  logic [ENTRIES-1:0][1:0] rewaits_r;
  hard_bit_t [ENTRIES-1:0] hard_r;

  logic returned;
  logic provisional;
  logic uncorr;
  logic released;
  logic unreleased;
  logic rewait;
  int unsigned entry;

  always_comb begin
    entry = int'(i_dec_line.idx);
    returned = i_dec_valid && i_dec_line.src == (HOST ? SRC_HOST : SRC_RMW) && entry < ENTRIES;
    provisional = i_dec_line.verdict == VERDICT_CORRECTED && !i_dec_line.erasure;
    uncorr = i_dec_line.verdict == VERDICT_UNCORR;
    released = returned && verified_r[entry] && hard_r[entry].column != '0 &&
        hard_r[entry] == hard_bit_t'({i_dec_line.err_beat, i_dec_line.err_syndrome});
    unreleased = returned && provisional && verified_r[entry] && !released;
    rewait = unreleased && !marked_r[entry] && rewaits_r[entry] < 2'd2;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      waiting_r <= '0;
      verified_r <= '0;
      marked_r <= '0;
      rewaits_r <= '0;
      hard_r <= '0;
    end else begin
      logic [ENTRIES-1:0] waiting;
      logic [ENTRIES-1:0] verified;
      waiting = waiting_r;
      verified = verified_r;
      if (i_col_take && i_col_cand.valid && int'(i_col_cand.idx) < ENTRIES) begin
        addr_r[i_col_cand.idx] <= i_col_cand.addr;
        waiting[i_col_cand.idx] = 1'b0;
      end

      // A read that ends clears its entry, a provisional correction waits
      if (returned) begin
        waiting[entry] = provisional && !released && !(unreleased && rewaits_r[entry] == 2'd2);
        verified[entry] = 1'b0;
        if (uncorr) begin
          marked_r[entry] <= 1'b1;
        end else if (!waiting[entry]) begin
          marked_r[entry]  <= 1'b0;
          rewaits_r[entry] <= '0;
        end else if (unreleased) begin
          rewaits_r[entry] <= rewaits_r[entry] + 2'd1;
        end
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if ((i_blk.valid && i_blk.addr == addr_r[i]) || (HOST && i_wr_issue.valid && i_wr_issue.addr == addr_r[i])) begin
          hard_r[i] <= '0;
        end
        if (i_iso_done.valid && waiting[i] && i_iso_done.addr == addr_r[i]) begin
          verified[i] = 1'b1;
          hard_r[i] <= i_iso_bit;
        end
      end
      waiting_r <= waiting;
      verified_r <= verified;
    end
  end

  if (HOST) begin : g_host
    c_host_verified_rewait :
    cover property (@(posedge i_clk) i_rst_n && rewait);
  end else begin : g_rmw
    c_rmw_verified_rewait :
    cover property (@(posedge i_clk) i_rst_n && rewait);
  end

endmodule

// Log record types
module qz_cover_log
  import qz_pkg::*;
#(
    parameter int LOG_INPUTS = 4
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic     [LOG_INPUTS-1:0] i_log_valid,
    input log_rec_t [LOG_INPUTS-1:0] i_log_rec
);

  localparam int TYPES = 12;

  logic [TYPES:1] seen;

  always_comb begin
    seen = '0;
    for (int input_index = 0; input_index < LOG_INPUTS; input_index++) begin
      for (int kind = 1; kind <= TYPES; kind++) begin
        if (i_log_valid[input_index] && i_log_rec[input_index].kind == log_type_e'(kind)) begin
          seen[kind] = 1'b1;
        end
      end
    end
  end

  c_record_corrected :
  cover property (@(posedge i_clk) i_rst_n && seen[1]);
  c_record_uncorr :
  cover property (@(posedge i_clk) i_rst_n && seen[2]);
  c_record_poison_read :
  cover property (@(posedge i_clk) i_rst_n && seen[3]);
  c_record_poison_set :
  cover property (@(posedge i_clk) i_rst_n && seen[4]);
  c_record_stray_data :
  cover property (@(posedge i_clk) i_rst_n && seen[5]);
  c_record_iso_start :
  cover property (@(posedge i_clk) i_rst_n && seen[6]);
  c_record_iso_result :
  cover property (@(posedge i_clk) i_rst_n && seen[7]);
  c_record_dev_marked :
  cover property (@(posedge i_clk) i_rst_n && seen[8]);
  c_record_hard_bit :
  cover property (@(posedge i_clk) i_rst_n && seen[9]);
  c_record_scrub_fix :
  cover property (@(posedge i_clk) i_rst_n && seen[10]);
  c_record_scrub_poison :
  cover property (@(posedge i_clk) i_rst_n && seen[11]);
  c_record_rh_sweep :
  cover property (@(posedge i_clk) i_rst_n && seen[12]);

endmodule

// ADR special cases and reset around an ADR
module qz_cover_adr (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adr_req,
    input logic i_enable,
    input logic o_enable,
    input logic i_wq_busy,
    input logic i_unstarted,
    input logic i_adr,
    input logic o_drain,
    input logic o_adr_done
);

  c_done_unstarted :
  cover property (@(posedge i_clk) i_rst_n && o_adr_done && i_unstarted);
  c_enable_held :
  cover property (@(posedge i_clk) i_rst_n && i_adr_req && i_enable && !o_enable);
  c_drain_disabled :
  cover property (@(posedge i_clk) i_rst_n && o_drain && !i_enable && i_wq_busy);
  c_reset_in_adr :
  cover property (@(posedge i_clk) $fell(i_rst_n) && i_adr);
  c_reset_in_drain :
  cover property (@(posedge i_clk) $fell(i_rst_n) && o_drain);
  c_reset_disabled :
  cover property (@(posedge i_clk) $fell(i_rst_n) && !i_enable);
  c_reset_enabled :
  cover property (@(posedge i_clk) $fell(i_rst_n) && i_enable && !i_adr);

endmodule

// Power state of each rank
module qz_cover_power #(
    parameter int NUM_RANKS = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [NUM_RANKS-1:0][1:0] i_state
);

  localparam logic [1:0] AWAKE = 2'd0;
  localparam logic [1:0] DOWN = 2'd1;
  localparam logic [1:0] SR_ENTRY = 2'd2;
  localparam logic [1:0] SR = 2'd3;

  // Name each rank's points on lines of their own, because points that share a
  // line are merged into one count

  c_rank0_awake :
  cover property (@(posedge i_clk) i_rst_n && i_state[0] == AWAKE);
  c_rank0_down :
  cover property (@(posedge i_clk) i_rst_n && i_state[0] == DOWN);
  c_rank0_sr_entry :
  cover property (@(posedge i_clk) i_rst_n && i_state[0] == SR_ENTRY);
  c_rank0_sr :
  cover property (@(posedge i_clk) i_rst_n && i_state[0] == SR);
  c_rank0_reset_down :
  cover property (@(posedge i_clk) $fell(i_rst_n) && i_state[0] == DOWN);
  c_rank0_reset_sr :
  cover property (@(posedge i_clk) $fell(i_rst_n) && i_state[0] == SR);

  if (NUM_RANKS > 1) begin : g_rank1
    c_rank1_awake :
    cover property (@(posedge i_clk) i_rst_n && i_state[1] == AWAKE);
    c_rank1_down :
    cover property (@(posedge i_clk) i_rst_n && i_state[1] == DOWN);
    c_rank1_sr_entry :
    cover property (@(posedge i_clk) i_rst_n && i_state[1] == SR_ENTRY);
    c_rank1_sr :
    cover property (@(posedge i_clk) i_rst_n && i_state[1] == SR);
    c_rank1_reset_down :
    cover property (@(posedge i_clk) $fell(i_rst_n) && i_state[1] == DOWN);
    c_rank1_reset_sr :
    cover property (@(posedge i_clk) $fell(i_rst_n) && i_state[1] == SR);
  end

endmodule

// Arbitration winners of the row and column slots
module qz_cover_arb #(
    parameter int NUM_RANKS = 2
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 o_rd_col_take,
    input logic                 o_rmw_col_take,
    input logic                 o_wr_col_take,
    input logic                 o_rec_col_take,
    input logic                 o_scrub_col_take,
    input logic                 o_rd_row_take,
    input logic                 o_wq_row_take,
    input logic                 o_rh_row_take,
    input logic                 o_rec_row_take,
    input logic                 o_scrub_row_take,
    input logic [NUM_RANKS-1:0] o_ref_take,
    input logic                 o_pwr_take
);

  c_col_read :
  cover property (@(posedge i_clk) i_rst_n && o_rd_col_take);
  c_col_rmw :
  cover property (@(posedge i_clk) i_rst_n && o_rmw_col_take);
  c_col_write :
  cover property (@(posedge i_clk) i_rst_n && o_wr_col_take);
  c_col_recovery :
  cover property (@(posedge i_clk) i_rst_n && o_rec_col_take);
  c_col_scrub :
  cover property (@(posedge i_clk) i_rst_n && o_scrub_col_take);
  c_row_read :
  cover property (@(posedge i_clk) i_rst_n && o_rd_row_take);
  c_row_write_queue :
  cover property (@(posedge i_clk) i_rst_n && o_wq_row_take);
  c_row_tracker :
  cover property (@(posedge i_clk) i_rst_n && o_rh_row_take);
  c_row_recovery :
  cover property (@(posedge i_clk) i_rst_n && o_rec_row_take);
  c_row_scrub :
  cover property (@(posedge i_clk) i_rst_n && o_scrub_row_take);
  c_row_refresh :
  cover property (@(posedge i_clk) i_rst_n && (|o_ref_take));
  c_row_power :
  cover property (@(posedge i_clk) i_rst_n && o_pwr_take);

endmodule

// Refresh postponed to the limit and pulled in
module qz_cover_refresh
  import qz_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_take,
    input row_cmd_e o_req_cmd,
    input logic     o_forced,
    input logic     o_owed
);

  logic ref_taken;

  assign ref_taken = i_take && (o_req_cmd == ROW_REFAB || o_req_cmd == ROW_REFSB);

  c_postponed_to_limit :
  cover property (@(posedge i_clk) i_rst_n && o_forced);
  c_pulled_in :
  cover property (@(posedge i_clk) i_rst_n && ref_taken && !o_owed);

endmodule

// Neighbor refresh and bank sweep
module qz_cover_mitig (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] i_mitig_state,
    input logic [2:0] i_sweep_state
);

  localparam logic [2:0] MITIG_RUN = 3'd4;
  localparam logic [2:0] SWEEP_RUN = 3'd1;

  c_neighbor_refresh :
  cover property (@(posedge i_clk) i_rst_n && i_mitig_state == MITIG_RUN);
  c_sweep :
  cover property (@(posedge i_clk) i_rst_n && i_sweep_state == SWEEP_RUN);
  c_reset_neighbor_refresh :
  cover property (@(posedge i_clk) $fell(i_rst_n) && i_mitig_state != '0);
  c_reset_sweep :
  cover property (@(posedge i_clk) $fell(i_rst_n) && i_sweep_state != '0);

endmodule

// AXI burst shapes and backpressure
module qz_cover_axi #(
    parameter int AXI_DATA_W = 512
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_axi_awvalid,
    input logic       o_axi_awready,
    input logic [2:0] i_axi_awsize,
    input logic [1:0] i_axi_awburst,
    input logic       i_axi_wvalid,
    input logic       o_axi_wready,
    input logic       o_axi_bvalid,
    input logic       i_axi_bready,
    input logic       i_axi_arvalid,
    input logic       o_axi_arready,
    input logic [2:0] i_axi_arsize,
    input logic [1:0] i_axi_arburst,
    input logic       o_axi_rvalid,
    input logic       i_axi_rready
);

  logic aw_taken;
  logic ar_taken;

  assign aw_taken = i_rst_n && i_axi_awvalid && o_axi_awready;
  assign ar_taken = i_rst_n && i_axi_arvalid && o_axi_arready;

  // Name each point on a line of its own, because points that share a line are
  // merged into one count
  c_write_fixed :
  cover property (@(posedge i_clk) aw_taken && i_axi_awburst == 2'd0);
  c_read_fixed :
  cover property (@(posedge i_clk) ar_taken && i_axi_arburst == 2'd0);
  c_write_incr :
  cover property (@(posedge i_clk) aw_taken && i_axi_awburst == 2'd1);
  c_read_incr :
  cover property (@(posedge i_clk) ar_taken && i_axi_arburst == 2'd1);
  c_write_wrap :
  cover property (@(posedge i_clk) aw_taken && i_axi_awburst == 2'd2);
  c_read_wrap :
  cover property (@(posedge i_clk) ar_taken && i_axi_arburst == 2'd2);
  c_write_size0 :
  cover property (@(posedge i_clk) aw_taken && i_axi_awsize == 3'd0);
  c_read_size0 :
  cover property (@(posedge i_clk) ar_taken && i_axi_arsize == 3'd0);
  c_write_size1 :
  cover property (@(posedge i_clk) aw_taken && i_axi_awsize == 3'd1);
  c_read_size1 :
  cover property (@(posedge i_clk) ar_taken && i_axi_arsize == 3'd1);
  c_write_size2 :
  cover property (@(posedge i_clk) aw_taken && i_axi_awsize == 3'd2);
  c_read_size2 :
  cover property (@(posedge i_clk) ar_taken && i_axi_arsize == 3'd2);
  c_write_size3 :
  cover property (@(posedge i_clk) aw_taken && i_axi_awsize == 3'd3);
  c_read_size3 :
  cover property (@(posedge i_clk) ar_taken && i_axi_arsize == 3'd3);
  c_write_size4 :
  cover property (@(posedge i_clk) aw_taken && i_axi_awsize == 3'd4);
  c_read_size4 :
  cover property (@(posedge i_clk) ar_taken && i_axi_arsize == 3'd4);
  c_write_size5 :
  cover property (@(posedge i_clk) aw_taken && i_axi_awsize == 3'd5);
  c_read_size5 :
  cover property (@(posedge i_clk) ar_taken && i_axi_arsize == 3'd5);

  if (AXI_DATA_W == 512) begin : g_size6
    c_write_size6 :
    cover property (@(posedge i_clk) aw_taken && i_axi_awsize == 3'd6);
    c_read_size6 :
    cover property (@(posedge i_clk) ar_taken && i_axi_arsize == 3'd6);
  end

  c_stall_aw :
  cover property (@(posedge i_clk) i_rst_n && i_axi_awvalid && !o_axi_awready);
  c_stall_w :
  cover property (@(posedge i_clk) i_rst_n && i_axi_wvalid && !o_axi_wready);
  c_stall_b :
  cover property (@(posedge i_clk) i_rst_n && o_axi_bvalid && !i_axi_bready);
  c_stall_ar :
  cover property (@(posedge i_clk) i_rst_n && i_axi_arvalid && !o_axi_arready);
  c_stall_r :
  cover property (@(posedge i_clk) i_rst_n && o_axi_rvalid && !i_axi_rready);

endmodule

// ADR request held across a reset, seen at the pin because the synchronizer
// clears its copy during reset
module qz_cover_top (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adr_req
);

  c_adr_across_reset :
  cover property (@(posedge i_clk) $rose(i_rst_n) && i_adr_req);

endmodule
