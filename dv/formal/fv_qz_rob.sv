// Reorder buffer proof harness

module fv_qz_rob
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int AXI_ID_W  = 2,
    parameter int META_W    = 4,
    parameter int DEPTH     = 4,
    localparam int SUBCH_W  = (NUM_SUBCH > 1) ? $clog2(NUM_SUBCH) : 1
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_alloc_valid,
    input logic [    SUBCH_W-1:0] i_alloc_subch,
    input logic [   AXI_ID_W-1:0] i_alloc_id,
    input logic [     META_W-1:0] i_alloc_meta,
    input logic                   i_err_valid,
    input logic [   AXI_ID_W-1:0] i_err_id,
    input logic [     META_W-1:0] i_err_meta,
    input logic [  NUM_SUBCH-1:0] i_ret_valid,
    input rd_ret_t [NUM_SUBCH-1:0] i_ret,
    input logic                   i_line_pop
);

  logic [NUM_SUBCH-1:0] o_free_valid;
  logic [NUM_SUBCH-1:0][TAG_W-1:0] o_free_tag;
  logic o_err_ready;
  logic o_line_valid;
  logic [AXI_ID_W-1:0] o_line_id;
  logic [META_W-1:0] o_line_meta;
  logic o_line_poison;
  logic o_line_decerr;
  line_data_t o_line_data;
  logic o_idle;

  logic init_r = 1'b1;
  logic [2:0] reset_cycles_r = '0;
  logic [AXI_ID_W-1:0] track_id_r;
  logic [NUM_SUBCH-1:0][RQ_DEPTH-1:0] out_r;
  logic [META_W-1:0] seq_r;
  logic [$clog2(DEPTH+1)-1:0] live_r;
  logic push_track, pop_track;

  qz_rob #(
      .NUM_SUBCH(NUM_SUBCH),
      .AXI_ID_W (AXI_ID_W),
      .META_W   (META_W)
  ) u_dut (
      .*
  );

  qz_rob_check #(
      .AXI_ID_W(AXI_ID_W),
      .META_W  (META_W),
      .DEPTH   (DEPTH)
  ) u_check (
      .i_clk,
      .i_rst_n,
      .i_track_id   (track_id_r),
      .i_alloc_valid,
      .i_alloc_id,
      .i_alloc_meta,
      .i_err_valid,
      .i_err_ready  (o_err_ready),
      .i_err_id,
      .i_err_meta,
      .i_line_valid (o_line_valid),
      .i_line_id    (o_line_id),
      .i_line_meta  (o_line_meta),
      .i_line_decerr(o_line_decerr),
      .i_line_pop
  );

  // Keep the tags out, and number the lines of the tracked ID
  always_comb begin
    push_track = (i_alloc_valid && i_alloc_id == track_id_r) ||
        (i_err_valid && o_err_ready && i_err_id == track_id_r);
    pop_track = o_line_valid && i_line_pop && o_line_id == track_id_r;
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (reset_cycles_r != 3'd7) reset_cycles_r <= reset_cycles_r + 1'b1;
    track_id_r <= track_id_r;
    if (!i_rst_n) begin
      out_r <= '0;
      seq_r <= '0;
      live_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (i_ret_valid[s]) out_r[s][i_ret[s].tag] <= 1'b0;
      end
      if (i_alloc_valid) out_r[i_alloc_subch][o_free_tag[i_alloc_subch]] <= 1'b1;
      if (push_track) seq_r <= seq_r + 1'b1;
      live_r <= live_r + push_track - pop_track;
    end
  end

  // Start in reset; tags taken only when free and returned once; one line
  // request per cycle; pops only of a presented line; lines of the tracked ID numbered in request order and
  // at most DEPTH of them out
  always_comb begin
    if (reset_cycles_r < 3'd4) assume (!i_rst_n);
    else assume (i_rst_n);
    assume (!i_alloc_valid || (o_free_valid[i_alloc_subch] && int'(i_alloc_subch) < NUM_SUBCH));
    assume (!(i_alloc_valid && i_err_valid));
    assume (!i_line_pop || o_line_valid);
    for (int s = 0; s < NUM_SUBCH; s++) begin
      assume (!i_ret_valid[s] || out_r[s][i_ret[s].tag]);
    end
    assume (!(i_alloc_valid && i_alloc_id == track_id_r) || i_alloc_meta == seq_r);
    assume (!(i_err_valid && i_err_id == track_id_r) || i_err_meta == seq_r);
    assume (int'(live_r) < DEPTH || !push_track);
  end

endmodule
