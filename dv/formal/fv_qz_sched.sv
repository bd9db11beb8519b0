// Scheduler proof harness

module fv_qz_sched
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 1,
    parameter timing_t TIMING = '{
        rcd: 2, rp: 2, ras: 3, rc: 5, rtp: 1, wr: 3, rrd_s: 2, rrd_l: 2, faw: 5,
        ccd_s: 1, ccd_l: 2, ccd_l_wr: 3, wtr_s: 2, wtr_l: 3, rtw: 2, rtrs: 2,
        rfc: 5, rfcsb: 3, refsbrd: 2, xp: 2, xs: 4, cksre: 2, cpded: 1, wl: 2,
        refi: 12, pd: 2}
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input timing_t                        i_timing,
    input sched_cfg_t                     i_cfg,
    input logic                           i_enable,
    input start_mode_e                    i_start_mode,
    input logic        [   NUM_RANKS-1:0] i_awake_ranks,
    input logic                           i_phy_init_done,
    input col_cand_t                      i_rd_col_cand,
    input row_cand_t                      i_rd_row_cand,
    input col_cand_t                      i_wr_col_cand,
    input col_cand_t                      i_rmw_col_cand,
    input row_cand_t                      i_wq_row_cand,
    input logic        [NUM_BANK_IDX-1:0] i_rq_hit_any,
    input logic        [NUM_BANK_IDX-1:0] i_rq_hit_multi,
    input logic        [NUM_BANK_IDX-1:0] i_wq_hit_any,
    input logic        [NUM_BANK_IDX-1:0] i_wq_hit_multi,
    input logic        [ QUEUE_CNT_W-1:0] i_rq_dram_reads,
    input logic                           i_rq_starved,
    input logic        [ QUEUE_CNT_W-1:0] i_wq_occupancy,
    input logic                           i_wq_aged,
    input aux_row_t                       i_rh_row,
    input logic        [NUM_BANK_IDX-1:0] i_rh_act_block,
    input logic                           i_rh_mitig_only,
    input logic                           i_rh_ready,
    input aux_row_t                       i_rec_row,
    input aux_col_t                       i_rec_col,
    input line_bcast_t                    i_rec_hold,
    input line_bcast_t                    i_blk,
    input aux_row_t                       i_scrub_row,
    input aux_col_t                       i_scrub_col,
    input logic                           i_drain,
    input logic                           i_drain_idle,
    input logic        [   PD_IDLE_W-1:0] i_pd_idle,
    input logic        [   NUM_RANKS-1:0] i_phy_rank_idle,
    input logic        [   NUM_RANKS-1:0] i_rq_rank_pending,
    input logic        [   NUM_RANKS-1:0] i_wq_rank_pending,
    input logic                           i_rd_credit_ok
);

  logic o_running;
  logic o_rd_col_take;
  logic o_rd_row_take;
  logic o_wr_col_take;
  logic o_rmw_col_take;
  logic o_wq_row_take;
  logic [NUM_BANK_IDX-1:0] o_bank_has_hit;
  logic o_write_mode;
  bank_state_t [NUM_BANK_IDX-1:0] o_bank_state;
  logic [NUM_BANK_IDX-1:0] o_can_act;
  logic [NUM_BANK_IDX-1:0] o_can_pre;
  logic [NUM_BANK_IDX-1:0] o_can_rd;
  logic [NUM_BANK_IDX-1:0] o_can_wr;
  logic o_row_bcast_valid;
  row_issue_t o_row_bcast;
  logic o_rh_row_take;
  logic o_rec_row_take;
  logic o_rec_col_take;
  logic o_scrub_row_take;
  logic o_scrub_col_take;
  power_state_t o_power_state;
  logic o_sr_done;
  row_issue_t o_row_issue;
  col_issue_t o_col_issue;

  logic init_r = 1'b1;
  sched_cfg_t cfg_r;
  start_mode_e start_mode_r;
  logic [NUM_RANKS-1:0] awake_ranks_r;
  logic phy_init_done_r;

  function automatic logic in_reach(input dram_addr_t addr);
    return addr.rank == '0 && addr.row[ROW_W-1:1] == '0 && addr.bg[BG_W-1:1] == '0 &&
        addr.bank[BANK_W-1:1] == '0;
  endfunction

  qz_sched #(.NUM_RANKS(NUM_RANKS)) u_dut (.*);

  qz_sched_check #(
      .NUM_RANKS(NUM_RANKS)
  ) u_check (
      .i_clk,
      .i_rst_n,
      .i_timing,
      .i_start_mode,
      .i_awake_ranks,
      .i_row_issue (o_row_issue),
      .i_col_issue (o_col_issue)
  );

  // Hold the settings of the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    cfg_r <= i_cfg;
    start_mode_r <= i_start_mode;
    awake_ranks_r <= i_awake_ranks;
    phy_init_done_r <= i_phy_init_done;
  end

  // Start in reset with the controller enabled, a scaled timing set and
  // requests to four banks of rank 0 on two rows, so that a short trace
  // reaches every command
  always_comb begin
    if (init_r) assume (!i_rst_n);
    else begin
      assume (i_rst_n);
      assume (i_cfg == cfg_r);
      assume (i_start_mode == start_mode_r);
      assume (i_awake_ranks == awake_ranks_r);
      assume (!phy_init_done_r || i_phy_init_done);
    end
    assume (i_enable);
    assume (i_timing == TIMING);
    assume (i_cfg.ref_postpone == 4'd1 && i_cfg.ref_pullin == 4'd1);
    assume (i_pd_idle == PD_IDLE_W'(6));
    assume (in_reach(i_rd_col_cand.addr) && in_reach(i_wr_col_cand.addr) && in_reach(i_rmw_col_cand.addr));
    assume (in_reach(i_rd_row_cand.addr) && in_reach(i_wq_row_cand.addr));
    assume (in_reach(i_rh_row.addr) && in_reach(i_rec_row.addr) && in_reach(i_rec_col.addr));
    assume (in_reach(i_scrub_row.addr) && in_reach(i_scrub_col.addr));
    assume (!i_drain_idle || i_drain);
  end

endmodule
