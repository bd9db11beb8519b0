// Row-hammer tracker

module qz_rh
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  rh_cfg_t                        i_rh_cfg,
    // Issued row commands
    input  logic                           i_row_bcast_valid,
    input  row_issue_t                     i_row_bcast,
    input  bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    // Row request of the tracker
    output aux_row_t                       o_rh_row,
    input  logic                           i_rh_row_take,
    output logic        [NUM_BANK_IDX-1:0] o_act_block,
    output logic                           o_mitig_only,
    // Status, records and events
    output logic                           o_ready,
    output logic                           o_idle,
    output logic                           o_sweep_active,
    output logic                           o_log_valid,
    output log_rec_t                       o_log_rec,
    output logic                           o_mitigation,
    output logic                           o_sweep
);

  localparam int RANK_SEL_W = RANK_W;
  localparam int BANK_SEL_W = BG_W + BANK_W;
  localparam int EST_W = RH_THRESHOLD_W + 1;
  localparam logic [RH_THRESHOLD_W-1:0] THRESHOLD_MIN = RH_THRESHOLD_W'(24);
  localparam logic [RH_THRESHOLD_W-1:0] TRIGGER_MARGIN = RH_THRESHOLD_W'(8);

  // Thresholds from 1 to 23 act as 24, so a cascade of triggers dies out
  logic [RH_THRESHOLD_W-1:0] threshold;

  assign threshold = (i_rh_cfg.threshold != '0 && i_rh_cfg.threshold < THRESHOLD_MIN) ?
      THRESHOLD_MIN : i_rh_cfg.threshold;

  // Trigger a margin below the threshold. Up to four queued refreshes of its
  // neighbors and one sweep can activate a row between its trigger and the
  // refresh of its victims.
  logic [RH_THRESHOLD_W-1:0] trigger_point;

  assign trigger_point = (threshold == '0) ? '0 : threshold - TRIGGER_MARGIN;

  // Register the trigger point, to keep the subtraction off the verdict's
  // path. The threshold is locked while the controller runs.
  logic [RH_THRESHOLD_W-1:0] trigger_point_r;

  always_ff @(posedge i_clk) begin
    trigger_point_r <= trigger_point;
  end

  // Count every ACT but the sweep's own
  logic sweep_act;
  logic act_valid;

  assign act_valid = i_row_bcast_valid && (i_row_bcast.cmd == ROW_ACT) && !sweep_act;

  logic lookup_valid;
  logic [RANK_SEL_W-1:0] lookup_rank;
  logic [BANK_SEL_W-1:0] lookup_bank;
  logic [ROW_W-1:0] lookup_row;
  logic est_valid;
  logic [EST_W-1:0] est;
  logic [NUM_BANK_IDX-1:0] pending;
  logic [2:0] pending_count;
  logic count_clear_valid;
  logic [RANK_SEL_W-1:0] count_clear_rank;
  logic [BANK_SEL_W-1:0] count_clear_bank;
  logic count_clear_done;

  qz_rh_count #(
      .NUM_RANKS(NUM_RANKS)
  ) u_count (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_window       (i_rh_cfg.window),
      .i_act_valid    (act_valid),
      .i_act_rank     (i_row_bcast.rank),
      .i_act_bank     ({i_row_bcast.bg, i_row_bcast.bank}),
      .i_act_row      (i_row_bcast.row),
      .o_lookup_valid (lookup_valid),
      .o_lookup_rank  (lookup_rank),
      .o_lookup_bank  (lookup_bank),
      .o_lookup_row   (lookup_row),
      .o_est_valid    (est_valid),
      .o_est          (est),
      .o_pending      (pending),
      .o_pending_count(pending_count),
      .i_clear_valid  (count_clear_valid),
      .i_clear_rank   (count_clear_rank),
      .i_clear_bank   (count_clear_bank),
      .o_clear_done   (count_clear_done),
      .o_ready        (o_ready)
  );

  logic trigger_valid;
  logic [RANK_SEL_W-1:0] trigger_rank;
  logic [BANK_SEL_W-1:0] trigger_bank;
  logic [ROW_W-1:0] trigger_row;
  logic evict_valid;
  logic [BANK_SEL_W-1:0] evict_bank;
  logic [ROW_W-1:0] evict_row;
  logic [NUM_BANK_IDX-1:0] sweep_banks;
  logic table_clear_valid;
  logic [RANK_SEL_W-1:0] table_clear_rank;
  logic [BANK_SEL_W-1:0] table_clear_bank;

  qz_rh_table #(
      .NUM_RANKS(NUM_RANKS)
  ) u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_threshold    (trigger_point_r),
      .i_sweep_banks  (sweep_banks),
      .i_lookup_valid (lookup_valid),
      .i_lookup_rank  (lookup_rank),
      .i_lookup_bank  (lookup_bank),
      .i_lookup_row   (lookup_row),
      .i_est_valid    (est_valid),
      .i_est          (est),
      .o_trigger_valid(trigger_valid),
      .o_trigger_rank (trigger_rank),
      .o_trigger_bank (trigger_bank),
      .o_trigger_row  (trigger_row),
      .o_evict_valid  (evict_valid),
      .o_evict_bank   (evict_bank),
      .o_evict_row    (evict_row),
      .i_clear_valid  (table_clear_valid),
      .i_clear_rank   (table_clear_rank),
      .i_clear_bank   (table_clear_bank)
  );

  qz_rh_mitig #(
      .NUM_RANKS(NUM_RANKS)
  ) u_mitig (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_remap            (i_rh_cfg.remap),
      .i_trigger_valid    (trigger_valid),
      .i_trigger_rank     (trigger_rank),
      .i_trigger_bank     (trigger_bank),
      .i_trigger_row      (trigger_row),
      .i_evict_valid      (evict_valid),
      .i_evict_bank       (evict_bank),
      .i_evict_row        (evict_row),
      .i_pending          (pending),
      .i_pending_count    (pending_count),
      .i_bcast_act        (act_valid),
      .i_bank_state       (i_bank_state),
      .o_rh_row           (o_rh_row),
      .i_rh_row_take      (i_rh_row_take),
      .o_sweep_act        (sweep_act),
      .o_count_clear_valid(count_clear_valid),
      .o_count_clear_rank (count_clear_rank),
      .o_count_clear_bank (count_clear_bank),
      .i_count_clear_done (count_clear_done),
      .i_lookup_valid     (lookup_valid),
      .i_lookup_rank      (lookup_rank),
      .o_table_clear_valid(table_clear_valid),
      .o_table_clear_rank (table_clear_rank),
      .o_table_clear_bank (table_clear_bank),
      .o_sweep_banks      (sweep_banks),
      .o_act_block        (o_act_block),
      .o_mitig_only       (o_mitig_only),
      .o_idle             (o_idle),
      .o_sweep_active     (o_sweep_active),
      .o_log_valid        (o_log_valid),
      .o_log_rec          (o_log_rec),
      .o_mitigation       (o_mitigation),
      .o_sweep            (o_sweep)
  );

`ifndef SYNTHESIS
  logic [NUM_BANK_IDX-1:0] bcast_bank;

  assign bcast_bank = NUM_BANK_IDX'(1) << {i_row_bcast.rank, i_row_bcast.bg, i_row_bcast.bank};

  // Only the command and the address fields of a request are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic matches_request(input row_issue_t bcast, input aux_row_t request);
    return request.valid && bcast.cmd == request.cmd && bcast.rank == request.addr.rank &&
        bcast.bg == request.addr.bg && bcast.bank == request.addr.bank &&
        (request.cmd != ROW_ACT || bcast.row == request.addr.row);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Check each broadcast against the outputs of its pick, a cycle earlier
  a_take_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_rh_row_take |-> i_row_bcast_valid && matches_request(
      i_row_bcast, $past(o_rh_row)
  ))
  else $error("issued command differs from the tracker request it takes");

  a_held_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_row_bcast_valid && !i_rh_row_take &&
      (i_row_bcast.cmd == ROW_ACT || i_row_bcast.cmd == ROW_PRE) |-> (bcast_bank & $past(
      o_act_block
  )) == '0)
  else $error("ACT or PRE of another requester to a held bank");

  a_mitig_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      o_mitig_only
  ) && i_row_bcast_valid && i_row_bcast.cmd == ROW_ACT |-> i_rh_row_take)
  else $error("ACT of another requester while only mitigation ACTs may issue");
`endif

endmodule
