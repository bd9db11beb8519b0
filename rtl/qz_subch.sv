// Quezon-DMC subchannel

module qz_subch
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input timing_t                            i_timing,
    input sched_cfg_t                         i_sched_cfg,
    input logic                               i_enable,
    input start_mode_e                        i_start_mode,
    input logic        [       NUM_RANKS-1:0] i_awake_ranks,
    input logic                               i_phy_init_done,
    input dev_mark_t   [       NUM_RANKS-1:0] i_dev_mark,
    input rh_cfg_t                            i_rh_cfg,
    input logic        [       PD_IDLE_W-1:0] i_pd_idle,
    input logic        [SCRUB_INTERVAL_W-1:0] i_scrub_interval,
    input logic        [ CAPACITY_UNIT_W-1:0] i_capacity_mib,

    // ADR drain
    input  logic i_drain,
    input  logic i_drain_idle,
    input  logic i_adr_hold,
    output logic o_sr_done,
    output logic o_awake,
    output logic o_wq_empty,
    output logic o_phy_idle,
    output logic o_rec_idle,
    output logic o_rh_idle,

    // Status and events; record 0 is the PHY interface's, record 1 the merge buffer's
    output logic                o_running,
    output logic                o_idle,
    output logic                o_isolating,
    output logic                o_rh_sweep,
    output power_state_t        o_power_state,
    output mark_set_t           o_mark_set,
    output subch_events_t       o_events,
    output logic          [1:0] o_log_valid,
    output log_rec_t      [1:0] o_log_rec,
    output logic          [1:0] o_log_lost,

    // Front end
    input  logic     i_wr_valid,
    output logic     o_wr_ready,
    input  wr_line_t i_wr_line,
    input  logic     i_rd_valid,
    output logic     o_rd_ready,
    input  rd_line_t i_rd_line,
    output logic     o_ret_valid,
    output rd_ret_t  o_ret,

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

  // Locked configuration, registered on entry
  timing_t timing_r;
  sched_cfg_t sched_cfg_r;
  rh_cfg_t rh_cfg_r;
  logic [PD_IDLE_W-1:0] pd_idle_r;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_r;
  logic [CAPACITY_UNIT_W-1:0] capacity_mib_r;

  // Bank state and eligibility
  bank_state_t [NUM_BANK_IDX-1:0] bank_state;
  logic [NUM_BANK_IDX-1:0] can_act;
  logic [NUM_BANK_IDX-1:0] can_pre;
  logic [NUM_BANK_IDX-1:0] can_rd;
  logic [NUM_BANK_IDX-1:0] can_wr;
  logic [NUM_BANK_IDX-1:0] bank_has_hit;
  logic row_bcast_valid;
  row_issue_t row_bcast;
  logic write_mode;

  // Candidates and takes
  col_cand_t rd_col_cand;
  row_cand_t rd_row_cand;
  col_cand_t wr_col_cand;
  col_cand_t rmw_col_cand;
  row_cand_t wq_row_cand;
  logic rd_col_take;
  logic rd_row_take;
  logic wr_col_take;
  logic rmw_col_take;
  logic wq_row_take;

  // Queue status
  logic [NUM_BANK_IDX-1:0] rq_hit_any;
  logic [NUM_BANK_IDX-1:0] rq_hit_multi;
  logic [NUM_BANK_IDX-1:0] wq_hit_any;
  logic [NUM_BANK_IDX-1:0] wq_hit_multi;
  logic [QUEUE_CNT_W-1:0] rq_dram_reads;
  logic rq_starved;
  logic rq_empty;
  logic [QUEUE_CNT_W-1:0] wq_count;
  logic wq_aged;
  logic wq_empty;
  logic [NUM_RANKS-1:0] rq_rank_pending;
  logic [NUM_RANKS-1:0] wq_rank_pending;

  // Lookup and forward
  logic lookup_valid;
  dram_addr_t lookup_addr;
  logic lookup_hit;
  logic [WQ_IDX_W-1:0] lookup_slot;
  logic [WQ_DEPTH-1:0] fwd_ok;
  logic fwd_req_valid;
  logic fwd_req_ready;
  logic [WQ_IDX_W-1:0] fwd_req_slot;
  logic [TAG_W-1:0] fwd_req_tag;
  logic fwd_ret_valid;
  logic [TAG_W-1:0] fwd_ret_tag;
  logic fwd_ret_poison;
  line_data_t fwd_ret_data;

  // Issue, write data and decoded lines
  row_issue_t row_issue;
  col_issue_t col_issue;
  logic rd_credit_ok;
  logic init_done;
  logic phy_idle;
  logic [NUM_RANKS-1:0] phy_rank_idle;
  logic wr_data_valid;
  wr_data_t wr_data;
  logic dec_valid;
  dec_line_t dec_line;

  // Records for the merge buffer
  logic rec_log_valid;
  log_rec_t rec_log;
  logic wq_log_valid;
  log_rec_t wq_log;
  logic rh_log_valid;
  log_rec_t rh_log;

  // Tracker, recovery and scrub requests
  aux_row_t rh_row;
  logic rh_row_take;
  logic [NUM_BANK_IDX-1:0] rh_act_block;
  logic rh_mitig_only;
  logic rh_ready;
  logic rh_mitigation;
  logic rh_sweep;
  aux_row_t scrub_row;
  logic scrub_row_take;
  aux_col_t scrub_col;
  logic scrub_col_take;
  logic scrub_pass;
  aux_row_t rec_row;
  logic rec_row_take;
  aux_col_t rec_col;
  logic rec_col_take;
  line_bcast_t rec_hold;

  // Isolation requests and broadcasts
  logic host_iso_valid;
  logic host_iso_ready;
  iso_req_t host_iso;
  logic rmw_iso_valid;
  logic rmw_iso_ready;
  iso_req_t rmw_iso;
  logic scrub_iso_valid;
  logic scrub_iso_ready;
  iso_req_t scrub_iso;
  logic host_iso_refused;
  logic rmw_iso_refused;
  logic scrub_iso_refused;
  line_bcast_t blk;
  line_bcast_t iso_done;
  hard_bit_t iso_bit;
  line_bcast_t wr_issue;
  logic iso_busy;
  subch_events_t rec_events;

  // Recovery data path
  logic rec_wr_data_valid;
  rec_wr_data_t rec_wr_data;
  line_raw_t raw_line;

  // Register the locked configuration once on entry. These registers change
  // only while CTRL.ENABLE is 0 and an APB access takes two cycles, so the copy
  // has settled before the access that sets CTRL.ENABLE ends.
  always_ff @(posedge i_clk) begin
    timing_r         <= i_timing;
    sched_cfg_r      <= i_sched_cfg;
    rh_cfg_r         <= i_rh_cfg;
    pd_idle_r        <= i_pd_idle;
    scrub_interval_r <= i_scrub_interval;
    capacity_mib_r   <= i_capacity_mib;
  end

  // Read queue
  qz_rq #(
      .NUM_RANKS(NUM_RANKS)
  ) u_rq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sched_cfg      (sched_cfg_r),
      .i_rd_valid       (i_rd_valid),
      .o_rd_ready       (o_rd_ready),
      .i_rd_line        (i_rd_line),
      .o_lookup_valid   (lookup_valid),
      .o_lookup_addr    (lookup_addr),
      .i_lookup_hit     (lookup_hit),
      .i_lookup_slot    (lookup_slot),
      .i_fwd_ok         (fwd_ok),
      .o_fwd_req_valid  (fwd_req_valid),
      .i_fwd_req_ready  (fwd_req_ready),
      .o_fwd_req_slot   (fwd_req_slot),
      .o_fwd_req_tag    (fwd_req_tag),
      .i_fwd_ret_valid  (fwd_ret_valid),
      .i_fwd_ret_tag    (fwd_ret_tag),
      .i_fwd_ret_poison (fwd_ret_poison),
      .i_fwd_ret_data   (fwd_ret_data),
      .i_bank_state     (bank_state),
      .i_can_act        (can_act),
      .i_can_pre        (can_pre),
      .i_can_rd         (can_rd),
      .i_bank_has_hit   (bank_has_hit),
      .i_row_bcast_valid(row_bcast_valid),
      .i_row_bcast      (row_bcast),
      .o_rd_col_cand    (rd_col_cand),
      .i_rd_col_take    (rd_col_take),
      .o_rd_row_cand    (rd_row_cand),
      .i_rd_row_take    (rd_row_take),
      .o_hit_any        (rq_hit_any),
      .o_hit_multi      (rq_hit_multi),
      .o_dram_pending   (rq_dram_reads),
      .o_starved        (rq_starved),
      .o_empty          (rq_empty),
      .o_rank_pending   (rq_rank_pending),
      .i_dec_valid      (dec_valid),
      .i_dec_line       (dec_line),
      .o_ret_valid      (o_ret_valid),
      .o_ret            (o_ret),
      .i_iso_busy       (iso_busy),
      .o_iso_req_valid  (host_iso_valid),
      .i_iso_req_ready  (host_iso_ready),
      .i_iso_req_refused(host_iso_refused),
      .o_iso_req        (host_iso),
      .i_iso_done       (iso_done),
      .i_iso_bit        (iso_bit),
      .i_wr_issue       (wr_issue),
      .i_mark_set       (o_mark_set),
      .i_blk            (blk),
      .i_drain          (i_drain)
  );

  // Write queue
  qz_wq #(
      .NUM_RANKS(NUM_RANKS)
  ) u_wq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sched_cfg      (sched_cfg_r),
      .i_wr_valid       (i_wr_valid),
      .o_wr_ready       (o_wr_ready),
      .i_wr_line        (i_wr_line),
      .i_lookup_valid   (lookup_valid),
      .i_lookup_addr    (lookup_addr),
      .o_lookup_hit     (lookup_hit),
      .o_lookup_slot    (lookup_slot),
      .o_fwd_ok         (fwd_ok),
      .i_fwd_req_valid  (fwd_req_valid),
      .o_fwd_req_ready  (fwd_req_ready),
      .i_fwd_req_slot   (fwd_req_slot),
      .i_fwd_req_tag    (fwd_req_tag),
      .o_fwd_ret_valid  (fwd_ret_valid),
      .o_fwd_ret_tag    (fwd_ret_tag),
      .o_fwd_ret_poison (fwd_ret_poison),
      .o_fwd_ret_data   (fwd_ret_data),
      .i_bank_state     (bank_state),
      .i_can_act        (can_act),
      .i_can_pre        (can_pre),
      .i_can_rd         (can_rd),
      .i_can_wr         (can_wr),
      .i_bank_has_hit   (bank_has_hit),
      .i_row_bcast_valid(row_bcast_valid),
      .i_row_bcast      (row_bcast),
      .i_write_mode     (write_mode),
      .o_wr_col_cand    (wr_col_cand),
      .i_wr_col_take    (wr_col_take),
      .o_rmw_col_cand   (rmw_col_cand),
      .i_rmw_col_take   (rmw_col_take),
      .o_wq_row_cand    (wq_row_cand),
      .i_wq_row_take    (wq_row_take),
      .o_wr_data_valid  (wr_data_valid),
      .o_wr_data        (wr_data),
      .o_log_valid      (wq_log_valid),
      .o_log_rec        (wq_log),
      .i_dec_valid      (dec_valid),
      .i_dec_line       (dec_line),
      .o_count          (wq_count),
      .o_aged           (wq_aged),
      .o_hit_any        (wq_hit_any),
      .o_hit_multi      (wq_hit_multi),
      .o_empty          (wq_empty),
      .o_rank_pending   (wq_rank_pending),
      .i_iso_busy       (iso_busy),
      .o_iso_req_valid  (rmw_iso_valid),
      .i_iso_req_ready  (rmw_iso_ready),
      .i_iso_req_refused(rmw_iso_refused),
      .o_iso_req        (rmw_iso),
      .i_iso_done       (iso_done),
      .i_iso_bit        (iso_bit),
      .o_wr_issue       (wr_issue),
      .i_mark_set       (o_mark_set),
      .i_blk            (blk)
  );

  // Scheduler with bank timing, refresh and power control
  /* verilator lint_off PINCONNECTEMPTY */
  qz_sched #(
      .NUM_RANKS(NUM_RANKS)
  ) u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_timing         (timing_r),
      .i_cfg            (sched_cfg_r),
      .i_enable         (i_enable),
      .i_start_mode     (i_start_mode),
      .i_awake_ranks    (i_awake_ranks),
      .i_phy_init_done  (init_done),
      .o_running        (o_running),
      .i_rd_col_cand    (rd_col_cand),
      .i_rd_row_cand    (rd_row_cand),
      .i_wr_col_cand    (wr_col_cand),
      .i_rmw_col_cand   (rmw_col_cand),
      .i_wq_row_cand    (wq_row_cand),
      .o_rd_col_take    (rd_col_take),
      .o_rd_row_take    (rd_row_take),
      .o_wr_col_take    (wr_col_take),
      .o_rmw_col_take   (rmw_col_take),
      .o_wq_row_take    (wq_row_take),
      .i_rq_hit_any     (rq_hit_any),
      .i_rq_hit_multi   (rq_hit_multi),
      .i_wq_hit_any     (wq_hit_any),
      .i_wq_hit_multi   (wq_hit_multi),
      .o_bank_has_hit   (bank_has_hit),
      .i_rq_dram_reads  (rq_dram_reads),
      .i_rq_starved     (rq_starved),
      .i_wq_occupancy   (wq_count),
      .i_wq_aged        (wq_aged),
      .i_rq_rank_pending(rq_rank_pending),
      .i_wq_rank_pending(wq_rank_pending),
      .o_write_mode     (write_mode),
      .o_bank_state     (bank_state),
      .o_can_act        (can_act),
      .o_can_pre        (can_pre),
      .o_can_rd         (can_rd),
      .o_can_wr         (can_wr),
      .o_row_bcast_valid(row_bcast_valid),
      .o_row_bcast      (row_bcast),
      .i_rh_row         (rh_row),
      .o_rh_row_take    (rh_row_take),
      .i_rh_act_block   (rh_act_block),
      .i_rh_mitig_only  (rh_mitig_only),
      .i_rh_ready       (rh_ready),
      .i_rec_row        (rec_row),
      .o_rec_row_take   (rec_row_take),
      .i_rec_col        (rec_col),
      .o_rec_col_take   (rec_col_take),
      .i_rec_hold       (rec_hold),
      .i_blk            (blk),
      .i_scrub_row      (scrub_row),
      .o_scrub_row_take (scrub_row_take),
      .i_scrub_col      (scrub_col),
      .o_scrub_col_take (scrub_col_take),
      .i_drain          (i_drain),
      .i_drain_idle     (i_drain_idle),
      .i_adr_hold       (i_adr_hold),
      .i_pd_idle        (pd_idle_r),
      .i_phy_rank_idle  (phy_rank_idle),
      .o_power_state    (o_power_state),
      .o_sr_done        (o_sr_done),
      .o_awake          (o_awake),
      .i_rd_credit_ok   (rd_credit_ok),
      .o_row_issue      (row_issue),
      .o_col_issue      (col_issue)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PHY interface with ECC
  qz_phy_if #(
      .NUM_RANKS(NUM_RANKS)
  ) u_phy_if (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_timing           (timing_r),
      .i_dev_mark         (i_dev_mark),
      .i_phy_init_done    (i_phy_init_done),
      .o_init_done        (init_done),
      .o_idle             (phy_idle),
      .o_rank_idle        (phy_rank_idle),
      .i_row_issue        (row_issue),
      .i_col_issue        (col_issue),
      .i_wr_data_valid    (wr_data_valid),
      .i_wr_data          (wr_data),
      .i_rec_wr_data_valid(rec_wr_data_valid),
      .i_rec_wr_data      (rec_wr_data),
      .o_rd_credit_ok     (rd_credit_ok),
      .o_dec_valid        (dec_valid),
      .o_dec_line         (dec_line),
      .o_raw_line         (raw_line),
      .o_log_valid        (o_log_valid[0]),
      .o_log_rec          (o_log_rec[0]),
      .o_phy_row_valid    (o_phy_row_valid),
      .o_phy_row_cmd      (o_phy_row_cmd),
      .o_phy_row_rank     (o_phy_row_rank),
      .o_phy_row_bg       (o_phy_row_bg),
      .o_phy_row_bank     (o_phy_row_bank),
      .o_phy_row_row      (o_phy_row_row),
      .o_phy_col_valid    (o_phy_col_valid),
      .o_phy_col_wr       (o_phy_col_wr),
      .o_phy_col_ap       (o_phy_col_ap),
      .o_phy_col_rank     (o_phy_col_rank),
      .o_phy_col_bg       (o_phy_col_bg),
      .o_phy_col_bank     (o_phy_col_bank),
      .o_phy_col_col      (o_phy_col_col),
      .o_phy_wrdata_valid (o_phy_wrdata_valid),
      .o_phy_wrdata       (o_phy_wrdata),
      .i_phy_rddata_valid (i_phy_rddata_valid),
      .i_phy_rddata       (i_phy_rddata)
  );

  // Patrol scrub
  qz_scrub #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_scrub (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_drain          (i_drain),
      .i_scrub_interval (scrub_interval_r),
      .i_capacity_mib   (capacity_mib_r),
      .i_starve_cap     (sched_cfg_r.starve_cap),
      .i_bank_state     (bank_state),
      .i_bank_has_hit   (bank_has_hit),
      .o_scrub_row      (scrub_row),
      .i_scrub_row_take (scrub_row_take),
      .o_scrub_col      (scrub_col),
      .i_scrub_col_take (scrub_col_take),
      .i_dec_valid      (dec_valid),
      .i_dec_line       (dec_line),
      .i_iso_busy       (iso_busy),
      .o_iso_req_valid  (scrub_iso_valid),
      .i_iso_req_ready  (scrub_iso_ready),
      .i_iso_req_refused(scrub_iso_refused),
      .o_iso_req        (scrub_iso),
      .i_iso_done       (iso_done),
      .i_mark_set       (o_mark_set),
      .i_blk            (blk),
      .o_pass           (scrub_pass)
  );

  // Recovery engine
  qz_recovery #(
      .NUM_RANKS(NUM_RANKS)
  ) u_recovery (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_timing           (timing_r),
      .i_dev_mark         (i_dev_mark),
      .i_drain            (i_drain),
      .i_bank_state       (bank_state),
      .i_rmw_req_valid    (rmw_iso_valid),
      .i_rmw_req          (rmw_iso),
      .o_rmw_req_ready    (rmw_iso_ready),
      .i_host_req_valid   (host_iso_valid),
      .i_host_req         (host_iso),
      .o_host_req_ready   (host_iso_ready),
      .i_scrub_req_valid  (scrub_iso_valid),
      .i_scrub_req        (scrub_iso),
      .o_scrub_req_ready  (scrub_iso_ready),
      .o_rmw_req_refused  (rmw_iso_refused),
      .o_host_req_refused (host_iso_refused),
      .o_scrub_req_refused(scrub_iso_refused),
      .o_rec_row          (rec_row),
      .i_rec_row_take     (rec_row_take),
      .o_rec_col          (rec_col),
      .i_rec_col_take     (rec_col_take),
      .o_rec_hold         (rec_hold),
      .o_wr_data_valid    (rec_wr_data_valid),
      .o_wr_data          (rec_wr_data),
      .i_dec_valid        (dec_valid),
      .i_dec_line         (dec_line),
      .i_raw_line         (raw_line),
      .o_blk              (blk),
      .o_iso_done         (iso_done),
      .o_iso_bit          (iso_bit),
      .o_iso_busy         (iso_busy),
      .o_idle             (o_rec_idle),
      .o_mark_set         (o_mark_set),
      .o_log_valid        (rec_log_valid),
      .o_log_rec          (rec_log),
      .o_events           (rec_events)
  );

  // Row-hammer tracker
  qz_rh #(
      .NUM_RANKS(NUM_RANKS)
  ) u_rh (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rh_cfg         (rh_cfg_r),
      .i_row_bcast_valid(row_bcast_valid),
      .i_row_bcast      (row_bcast),
      .i_bank_state     (bank_state),
      .o_rh_row         (rh_row),
      .i_rh_row_take    (rh_row_take),
      .o_act_block      (rh_act_block),
      .o_mitig_only     (rh_mitig_only),
      .o_ready          (rh_ready),
      .o_idle           (o_rh_idle),
      .o_sweep_active   (o_rh_sweep),
      .o_log_valid      (rh_log_valid),
      .o_log_rec        (rh_log),
      .o_mitigation     (rh_mitigation),
      .o_sweep          (rh_sweep)
  );

  // Records of the recovery engine, the write queue and the tracker
  qz_log_merge u_log_merge (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rec_valid(rec_log_valid),
      .i_rec      (rec_log),
      .i_wq_valid (wq_log_valid),
      .i_wq       (wq_log),
      .i_rh_valid (rh_log_valid),
      .i_rh       (rh_log),
      .o_valid    (o_log_valid[1]),
      .o_rec      (o_log_rec[1]),
      .o_lost     (o_log_lost)
  );

  assign o_isolating = iso_busy;

  // Events for the counter registers
  always_comb begin
    o_events = rec_events;
    o_events.scrub_pass = scrub_pass;
    o_events.rh_mitigation = rh_mitigation;
    o_events.rh_sweep = rh_sweep;
  end

  assign o_wq_empty = wq_empty;
  assign o_phy_idle = phy_idle;
  assign o_idle = rq_empty && wq_empty && phy_idle;

`ifndef SYNTHESIS
  // Nothing moves on the PHY ports of an idle subchannel
  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> !o_phy_col_valid && !o_phy_wrdata_valid)
  else $error("subchannel idle with a column command or write data on the port");

  // No column command reaches a sleeping rank
  a_col_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_issue.valid |-> !o_power_state.power_down[col_issue.rank] &&
      !o_power_state.self_refresh[col_issue.rank])
  else $error("column command to a rank in power-down or self-refresh");

  // Host reads leave for DRAM only outside a drain
  a_drain_holds_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_drain && $past(
      i_drain
  ) && col_issue.valid && col_issue.cmd == COL_RD |-> col_issue.src != SRC_HOST)
  else $error("host read sent to DRAM during an ADR drain");

  // The recovery engine marks only built ranks
  a_mark_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_set.valid |-> 32'(o_mark_set.rank) < NUM_RANKS)
  else $error("device mark for a rank that is not built");
`endif

endmodule
