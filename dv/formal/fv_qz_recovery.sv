// Recovery engine proof harness

module fv_qz_recovery
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 1
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_drain,
    input logic                           i_rmw_req_valid,
    input iso_req_t                       i_rmw_req,
    input logic                           i_host_req_valid,
    input iso_req_t                       i_host_req,
    input logic                           i_scrub_req_valid,
    input iso_req_t                       i_scrub_req,
    input logic                           i_rec_row_take,
    input logic                           i_rec_col_take,
    input logic                           i_dec_valid,
    input dec_line_t                      i_dec_line,
    input line_raw_t                      i_raw_line
);

  logic o_rmw_req_ready;
  logic o_host_req_ready;
  logic o_scrub_req_ready;
  logic o_rmw_req_refused;
  logic o_host_req_refused;
  logic o_scrub_req_refused;
  aux_row_t o_rec_row;
  aux_col_t o_rec_col;
  line_bcast_t o_rec_hold;
  logic o_wr_data_valid;
  rec_wr_data_t o_wr_data;
  line_bcast_t o_blk;
  line_bcast_t o_iso_done;
  hard_bit_t o_iso_bit;
  logic o_iso_busy;
  logic o_idle;
  mark_set_t o_mark_set;
  logic o_log_valid;
  log_rec_t o_log_rec;
  subch_events_t o_events;

  logic init_r = 1'b1;
  timing_t i_timing;
  dev_mark_t [NUM_RANKS-1:0] i_dev_mark;
  bank_state_t [NUM_BANK_IDX-1:0] i_bank_state;
  logic read_out_r;
  logic first_r;

  qz_recovery #(
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .*
  );

  qz_recovery_check u_check (
      .i_clk,
      .i_rst_n,
      .i_drain,
      .i_rmw_req_valid,
      .i_rmw_req,
      .i_rmw_req_ready  (o_rmw_req_ready),
      .i_host_req_valid,
      .i_host_req,
      .i_host_req_ready (o_host_req_ready),
      .i_scrub_req_valid,
      .i_scrub_req,
      .i_scrub_req_ready(o_scrub_req_ready),
      .i_rmw_req_refused  (o_rmw_req_refused),
      .i_host_req_refused (o_host_req_refused),
      .i_scrub_req_refused(o_scrub_req_refused),
      .i_rec_col        (o_rec_col),
      .i_rec_col_take,
      .i_blk            (o_blk),
      .i_iso_done       (o_iso_done),
      .i_iso_bit        (o_iso_bit),
      .i_mark_set       (o_mark_set),
      .i_events         (o_events)
  );

  // Every bank open on row 0, no device marked, T_WL of 1
  always_comb begin
    i_timing = '0;
    i_timing.wl = 8'd1;
    i_dev_mark = '0;
    for (int b = 0; b < NUM_BANK_IDX; b++) i_bank_state[b] = '{open: 1'b1, row: '0};
  end

  // Track the engine's one outstanding read
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    first_r <= !i_rst_n;
    if (!i_rst_n) read_out_r <= 1'b0;
    else if (i_rec_col_take && o_rec_col.cmd == COL_RD) read_out_r <= 1'b1;
    else if (i_dec_valid && i_dec_line.src == SRC_RECOVERY) read_out_r <= 1'b0;
  end

  // Zero read data, so that the data path folds away; requests to eight
  // lines of one bank, enough to fill the queue behind a running line, each
  // port with its own source, and none in the first cycle after reset; no
  // drain, or in the drain task no scrub request in drain; takes only of
  // presented commands, and read data only for the engine's outstanding read
  always_comb begin
    if (init_r) assume (!i_rst_n);
    else assume (i_rst_n);
    assume (i_raw_line == '0 && i_dec_line.data == '0);
    assume ((i_rmw_req.addr >> 3) == '0 && (i_host_req.addr >> 3) == '0 && (i_scrub_req.addr >> 3) == '0);
    assume (!first_r || !(i_rmw_req_valid || i_host_req_valid || i_scrub_req_valid));
    assume (i_rmw_req.src == ISO_SRC_RMW && i_host_req.src == ISO_SRC_HOST && i_scrub_req.src == ISO_SRC_SCRUB);
`ifdef FV_DRAIN
    assume (!i_drain || !i_scrub_req_valid);
`else
    assume (!i_drain);
`endif
    assume (!i_rec_row_take || o_rec_row.valid);
    assume (!i_rec_col_take || o_rec_col.valid);
    assume (!(i_dec_valid && i_dec_line.src == SRC_RECOVERY) || (read_out_r && !i_rec_col_take));
  end

endmodule
