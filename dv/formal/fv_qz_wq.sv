// Write queue proof harness

module fv_qz_wq
  import qz_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input sched_cfg_t i_sched_cfg,
    input logic       i_wr_valid,
    input wr_line_t   i_wr_line,
    input logic       i_lookup_valid,
    input dram_addr_t i_lookup_addr,
    input logic [NUM_BANK_IDX-1:0] i_can_act,
    input logic [NUM_BANK_IDX-1:0] i_can_pre,
    input logic [NUM_BANK_IDX-1:0] i_can_rd,
    input logic [NUM_BANK_IDX-1:0] i_can_wr,
    input logic [NUM_BANK_IDX-1:0] i_bank_has_hit,
    input logic       i_write_mode,
    input logic       i_wr_col_take,
    input logic       i_rmw_col_take,
    input logic       i_wq_row_take,
    input logic       i_dec_valid,
    input dec_line_t  i_dec_line,
    input logic       i_iso_req_ready
);

  logic o_wr_ready;
  logic o_lookup_hit;
  logic [WQ_IDX_W-1:0] o_lookup_slot;
  logic [WQ_DEPTH-1:0] o_fwd_ok;
  logic o_fwd_req_ready;
  logic o_fwd_ret_valid;
  logic [TAG_W-1:0] o_fwd_ret_tag;
  logic o_fwd_ret_poison;
  line_data_t o_fwd_ret_data;
  col_cand_t o_wr_col_cand;
  col_cand_t o_rmw_col_cand;
  row_cand_t o_wq_row_cand;
  logic o_wr_data_valid;
  wr_data_t o_wr_data;
  logic o_log_valid;
  log_rec_t o_log_rec;
  logic [QUEUE_CNT_W-1:0] o_count;
  logic o_aged;
  logic [NUM_BANK_IDX-1:0] o_hit_any;
  logic [NUM_BANK_IDX-1:0] o_hit_multi;
  logic o_empty;
  logic o_iso_req_valid;
  iso_req_t o_iso_req;
  logic [1:0] o_rank_pending;
  line_bcast_t o_wr_issue;

  // Bank table of the row commands taken from this queue
  bank_state_t [NUM_BANK_IDX-1:0] i_bank_state;
  logic i_row_bcast_valid;
  row_issue_t i_row_bcast;
  logic i_fwd_req_valid;
  logic [WQ_IDX_W-1:0] i_fwd_req_slot;
  logic [TAG_W-1:0] i_fwd_req_tag;
  line_bcast_t i_iso_done;
  hard_bit_t i_iso_bit;
  line_bcast_t i_blk;
  logic i_iso_busy;
  logic i_iso_req_refused;
  mark_set_t i_mark_set;

  logic init_r = 1'b1;
  sched_cfg_t cfg_r;
  logic [WQ_DEPTH-1:0] rmw_out_r;
  bank_idx_t row_bank;
  bank_idx_t wr_bank;
  bank_idx_t rmw_bank;

  qz_wq u_dut (.*);

  qz_wq_check u_check (
      .i_clk,
      .i_rst_n,
      .i_wr_valid,
      .i_wr_ready     (o_wr_ready),
      .i_wr_line,
      .i_lookup_valid,
      .i_lookup_addr,
      .i_lookup_hit   (o_lookup_hit),
      .i_bank_state,
      .i_wr_col_cand  (o_wr_col_cand),
      .i_wr_col_take,
      .i_rmw_col_cand (o_rmw_col_cand),
      .i_rmw_col_take,
      .i_wq_row_cand  (o_wq_row_cand),
      .i_wr_data_valid(o_wr_data_valid),
      .i_wr_data      (o_wr_data),
      .i_dec_valid,
      .i_dec_line,
      .i_empty        (o_empty)
  );

  function automatic bank_idx_t bank_of(input dram_addr_t addr);
    return {addr.rank, addr.bg, addr.bank};
  endfunction

  function automatic logic in_reach(input dram_addr_t addr);
    return addr.rank == '0 && addr.row[ROW_W-1:1] == '0 && addr.bg[BG_W-1:1] == '0 &&
        addr.bank[BANK_W-1:1] == '0 && addr.col[COL_W-1:1] == '0;
  endfunction

  always_comb begin
    row_bank = bank_of(o_wq_row_cand.addr);
    wr_bank = bank_of(o_wr_col_cand.addr);
    rmw_bank = bank_of(o_rmw_col_cand.addr);
    i_row_bcast_valid = i_wq_row_take && o_wq_row_cand.valid;
    i_row_bcast = '{cmd: o_wq_row_cand.cmd, rank: o_wq_row_cand.addr.rank, bg: o_wq_row_cand.addr.bg,
                    bank: o_wq_row_cand.addr.bank, row: o_wq_row_cand.addr.row};
    i_fwd_req_valid = 1'b0;
    i_fwd_req_slot = '0;
    i_fwd_req_tag = '0;
    i_iso_done = '0;
    i_iso_bit = '0;
    i_blk = '0;
    i_iso_busy = 1'b0;
    i_iso_req_refused = 1'b0;
    i_mark_set = '0;
  end

  // Open and close banks on the taken row commands, and track RMW reads
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    cfg_r <= i_sched_cfg;
    if (!i_rst_n) begin
      i_bank_state <= '0;
      rmw_out_r <= '0;
    end else begin
      if (i_row_bcast_valid && o_wq_row_cand.cmd == ROW_ACT) begin
        i_bank_state[row_bank] <= '{open: 1'b1, row: o_wq_row_cand.addr.row};
      end
      if (i_row_bcast_valid && o_wq_row_cand.cmd == ROW_PRE) i_bank_state[row_bank].open <= 1'b0;
      if (i_rmw_col_take && o_rmw_col_cand.valid) rmw_out_r[o_rmw_col_cand.idx] <= 1'b1;
      if (i_dec_valid) rmw_out_r[i_dec_line.idx] <= 1'b0;
    end
  end

  // Start in reset; lines to two columns of four banks on two rows; takes
  // only of presented commands that the bank table allows; clean RMW data
  // only for reads out, a cycle or more after their take; no forwards and no
  // isolations
  always_comb begin
    if (init_r) assume (!i_rst_n);
    else begin
      assume (i_rst_n);
      assume (i_sched_cfg == cfg_r);
    end
    assume (!i_wr_valid || in_reach(i_wr_line.addr));
    assume (!i_wq_row_take || (o_wq_row_cand.valid &&
        (o_wq_row_cand.cmd == ROW_ACT ? !i_bank_state[row_bank].open :
         o_wq_row_cand.cmd == ROW_PRE && i_bank_state[row_bank].open)));
    assume (!i_wr_col_take || (o_wr_col_cand.valid && i_bank_state[wr_bank].open && !i_wq_row_take));
    assume (!i_rmw_col_take || (o_rmw_col_cand.valid && i_bank_state[rmw_bank].open && !i_wq_row_take &&
        !i_wr_col_take && i_bank_state[rmw_bank].row == o_rmw_col_cand.addr.row));
    assume (!i_dec_valid || (i_dec_line.src == SRC_RMW && rmw_out_r[i_dec_line.idx] &&
        i_dec_line.verdict == VERDICT_CLEAN));
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      assume (!i_can_act[b] || !i_bank_state[b].open);
      assume (!(i_can_pre[b] || i_can_rd[b] || i_can_wr[b]) || i_bank_state[b].open);
    end
  end

endmodule
