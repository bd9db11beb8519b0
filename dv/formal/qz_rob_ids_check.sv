// Reorder buffer order checkers for every ID

module qz_rob_ids_check #(
    parameter int AXI_ID_W = 6,
    parameter int META_W   = 8,
    parameter int DEPTH    = 256
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_alloc_valid,
    input logic [AXI_ID_W-1:0] i_alloc_id,
    input logic [  META_W-1:0] i_alloc_meta,
    input logic                i_err_valid,
    input logic                i_err_ready,
    input logic [AXI_ID_W-1:0] i_err_id,
    input logic [  META_W-1:0] i_err_meta,
    input logic                i_line_valid,
    input logic [AXI_ID_W-1:0] i_line_id,
    input logic [  META_W-1:0] i_line_meta,
    input logic                i_line_decerr,
    input logic                i_line_pop
);

  for (genvar id = 0; id < 2 ** AXI_ID_W; id++) begin : g_id
    qz_rob_check #(
        .AXI_ID_W(AXI_ID_W),
        .META_W  (META_W),
        .DEPTH   (DEPTH)
    ) u_check (
        .i_clk,
        .i_rst_n,
        .i_track_id(AXI_ID_W'(id)),
        .i_alloc_valid,
        .i_alloc_id,
        .i_alloc_meta,
        .i_err_valid,
        .i_err_ready,
        .i_err_id,
        .i_err_meta,
        .i_line_valid,
        .i_line_id,
        .i_line_meta,
        .i_line_decerr,
        .i_line_pop
    );
  end

endmodule
