// Write queue line and byte checker

module qz_wq_check
  import qz_pkg::*;
(
    // Only the fields that the checks read are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_wr_valid,
    input logic              i_wr_ready,
    input wr_line_t          i_wr_line,
    input logic              i_lookup_valid,
    input dram_addr_t        i_lookup_addr,
    input logic              i_lookup_hit,
    input bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    input col_cand_t         i_wr_col_cand,
    input logic              i_wr_col_take,
    input col_cand_t         i_rmw_col_cand,
    input logic              i_rmw_col_take,
    input row_cand_t         i_wq_row_cand,
    input logic              i_wr_data_valid,
    input wr_data_t          i_wr_data,
    input logic              i_dec_valid,
    input dec_line_t         i_dec_line,
    input logic              i_empty
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int BYTE_IDX_W = $clog2(LINE_BYTES);

  // Tracked line and byte. The proof leaves them free. In simulation a line
  // is tracked from an accepted write, with its first set byte, once the line
  // tracked before has been written.
  dram_addr_t track_addr_r, track_addr;
  logic [BYTE_IDX_W-1:0] track_byte_r, track_byte;
  logic retrack;

  logic pending_r;
  logic byte_set_r;
  logic [7:0] byte_r;
  logic [1:0] data_due_r;
  logic [1:0] byte_due_r;
  logic [1:0][7:0] byte_exp_r;
  logic rmw_out_r;
  logic [WQ_IDX_W-1:0] rmw_slot_r;
  logic checking_r;

  logic accept, accept_track, accept_byte;
  logic take_wr, take_track, take_rmw_track;
  logic rmw_back;
  logic [7:0] data_byte;
  bank_idx_t wr_bank;
  logic bad_dup_write, bad_lost_byte, bad_data_slot, bad_row, bad_lookup, bad_empty, bad_slot_reuse, bad_rmw_twice;

  always_comb begin
    accept = i_wr_valid && i_wr_ready;
    take_wr = i_wr_col_take && i_wr_col_cand.valid;

    // Move to a new line only while nothing of the tracked one is in flight
    // and no WR is taken
    track_addr = track_addr_r;
    track_byte = track_byte_r;
`ifdef FORMAL
    retrack = 1'b0;
`else
    retrack = accept && !pending_r && byte_due_r == '0 && !rmw_out_r && !take_wr;
    if (retrack) begin
      track_addr = i_wr_line.addr;
      for (int k = LINE_BYTES - 1; k >= 0; k--) begin
        if (i_wr_line.strb[k]) track_byte = BYTE_IDX_W'(k);
      end
    end
`endif

    accept_track = accept && i_wr_line.addr == track_addr;
    accept_byte = accept_track && i_wr_line.strb[track_byte];
    take_track = take_wr && i_wr_col_cand.addr == track_addr;
    take_rmw_track = i_rmw_col_take && i_rmw_col_cand.valid && i_rmw_col_cand.addr == track_addr;
    rmw_back = i_dec_valid && i_dec_line.src == SRC_RMW && rmw_out_r && i_dec_line.idx == rmw_slot_r;
    data_byte = i_wr_data.data[track_byte_r*8+:8];
    wr_bank = {i_wr_col_cand.addr.rank, i_wr_col_cand.addr.bg, i_wr_col_cand.addr.bank};

    // A line is written once for the lines merged into it
    bad_dup_write = take_track && !pending_r;

    // Write data comes two cycles after each take and holds the last byte
    // accepted for the line before its take, unless the line is poisoned
    bad_data_slot = i_wr_data_valid != data_due_r[1];
    bad_lost_byte = byte_due_r[1] && !i_wr_data.poison && data_byte != byte_exp_r[1];

    // A WR goes to the open row of its line
    bad_row = take_wr && !(i_bank_state[wr_bank].open && i_bank_state[wr_bank].row == i_wr_col_cand.addr.row);

    // An accepted line not yet written is found and keeps the queue busy
    bad_lookup = i_lookup_valid && i_lookup_addr == track_addr_r && pending_r && !i_lookup_hit;
    bad_empty = pending_r && i_empty;

    // A slot whose RMW read is out keeps its line
    bad_slot_reuse = rmw_out_r &&
        ((i_wr_col_cand.valid && i_wr_col_cand.idx == rmw_slot_r && i_wr_col_cand.addr != track_addr_r) ||
         (i_rmw_col_cand.valid && i_rmw_col_cand.idx == rmw_slot_r && i_rmw_col_cand.addr != track_addr_r) ||
         (i_wq_row_cand.valid && i_wq_row_cand.idx == rmw_slot_r && i_wq_row_cand.addr != track_addr_r));
    bad_rmw_twice = rmw_out_r && i_rmw_col_take && i_rmw_col_cand.valid && i_rmw_col_cand.idx == rmw_slot_r;
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    track_addr_r <= track_addr_r;
    track_byte_r <= track_byte_r;
  end
`else
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_addr_r <= '0;
      track_byte_r <= '0;
    end else begin
      track_addr_r <= track_addr;
      track_byte_r <= track_byte;
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      byte_set_r <= 1'b0;
      byte_r <= '0;
      data_due_r <= '0;
      byte_due_r <= '0;
      byte_exp_r <= '0;
      rmw_out_r <= 1'b0;
      rmw_slot_r <= '0;
      checking_r <= 1'b0;
    end else begin
      checking_r <= 1'b1;

      // Lines waiting for their WR; a line accepted in the cycle of the take
      // opens a new entry
      if (accept_track) pending_r <= 1'b1;
      else if (take_track) pending_r <= 1'b0;
      if (accept_byte) begin
        byte_set_r <= 1'b1;
        byte_r <= i_wr_line.data[track_byte*8+:8];
      end else if (take_track) begin
        byte_set_r <= 1'b0;
      end

      // Expected write data
      data_due_r <= {data_due_r[0], take_wr};
      byte_due_r <= {byte_due_r[0], take_track && byte_set_r};
      byte_exp_r <= {byte_exp_r[0], byte_r};

      // RMW read of the tracked line
      if (take_rmw_track && !rmw_out_r) begin
        rmw_out_r <= 1'b1;
        rmw_slot_r <= i_rmw_col_cand.idx;
      end else if (rmw_back) begin
        rmw_out_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && checking_r) begin
      assert (!bad_dup_write);
      assert (!bad_data_slot);
      assert (!bad_lost_byte);
      assert (!bad_row);
      assert (!bad_lookup);
      assert (!bad_empty);
      assert (!bad_slot_reuse);
      assert (!bad_rmw_twice);
      cover (take_track && byte_set_r);
    end
  end
`else
  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_dup_write)
  else $error("WR of line %h with no accepted line left to write", track_addr_r);

  a_data_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_data_slot)
  else $error("write data not two cycles after its WR take");

  a_byte_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_lost_byte)
  else $error("byte %0d of line %h written as %h, last accepted %h", track_byte_r, track_addr_r, data_byte,
              byte_exp_r[1]);

  a_wr_open_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_row)
  else $error("WR taken for a row that is not open");

  a_lookup_finds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_lookup)
  else $error("lookup of unwritten line %h missed", track_addr_r);

  a_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_empty)
  else $error("queue empty with line %h unwritten", track_addr_r);

  a_rmw_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_slot_reuse)
  else $error("slot %0d reused while its RMW read is out", rmw_slot_r);

  a_rmw_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_rmw_twice)
  else $error("second RMW read of slot %0d while one is out", rmw_slot_r);
`endif

endmodule
