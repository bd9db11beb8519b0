// AXI front end

module qz_fe
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int NUM_RANKS = 2,
    parameter int AXI_DATA_W = 512,
    parameter int AXI_ID_W = 6,
    localparam int STRB_W = AXI_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Acceptance and configuration
    input  logic     i_accept,
    input  map_cfg_t i_map_cfg,
    output logic     o_wr_idle,
    output logic     o_rd_idle,
    output logic     o_persist_line,

    // AW
    input  logic                      i_axi_awvalid,
    output logic                      o_axi_awready,
    input  logic      [ AXI_ID_W-1:0] i_axi_awid,
    input  axi_addr_t                 i_axi_awaddr,
    input  logic      [AXI_LEN_W-1:0] i_axi_awlen,
    input  logic      [          2:0] i_axi_awsize,
    input  logic      [          1:0] i_axi_awburst,
    input  logic                      i_axi_awlock,
    input  logic      [          3:0] i_axi_awcache,
    input  logic      [          2:0] i_axi_awprot,
    input  logic      [          3:0] i_axi_awqos,
    input  logic      [          0:0] i_axi_awuser,

    // W
    input  logic                  i_axi_wvalid,
    output logic                  o_axi_wready,
    input  logic [AXI_DATA_W-1:0] i_axi_wdata,
    input  logic [    STRB_W-1:0] i_axi_wstrb,
    input  logic                  i_axi_wlast,

    // B
    output logic                o_axi_bvalid,
    input  logic                i_axi_bready,
    output logic [AXI_ID_W-1:0] o_axi_bid,
    output logic [         1:0] o_axi_bresp,

    // AR
    input  logic                      i_axi_arvalid,
    output logic                      o_axi_arready,
    input  logic      [ AXI_ID_W-1:0] i_axi_arid,
    input  axi_addr_t                 i_axi_araddr,
    input  logic      [AXI_LEN_W-1:0] i_axi_arlen,
    input  logic      [          2:0] i_axi_arsize,
    input  logic      [          1:0] i_axi_arburst,
    input  logic                      i_axi_arlock,
    input  logic      [          3:0] i_axi_arcache,
    input  logic      [          2:0] i_axi_arprot,
    input  logic      [          3:0] i_axi_arqos,

    // R
    output logic                  o_axi_rvalid,
    input  logic                  i_axi_rready,
    output logic [  AXI_ID_W-1:0] o_axi_rid,
    output logic [AXI_DATA_W-1:0] o_axi_rdata,
    output logic [           1:0] o_axi_rresp,
    output logic                  o_axi_rlast,
    output logic [           0:0] o_axi_ruser,

    // Subchannel write queues
    output logic     [NUM_SUBCH-1:0] o_wr_valid,
    input  logic     [NUM_SUBCH-1:0] i_wr_ready,
    output wr_line_t [NUM_SUBCH-1:0] o_wr_line,

    // Subchannel read queues
    output logic     [NUM_SUBCH-1:0] o_rd_valid,
    input  logic     [NUM_SUBCH-1:0] i_rd_ready,
    output rd_line_t [NUM_SUBCH-1:0] o_rd_line,
    input  logic     [NUM_SUBCH-1:0] i_ret_valid,
    input  rd_ret_t  [NUM_SUBCH-1:0] i_ret
);

  localparam int SUBCH_W = (NUM_SUBCH > 1) ? $clog2(NUM_SUBCH) : 1;
  localparam int LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int RD_META_W = 3 * LINE_OFFSET_W + 4;

  // Exclusive accesses are answered OKAY, and cache, protection and QoS
  // attributes do not change how a request is served.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_attributes;
  assign unused_attributes = ^{
          i_axi_awlock,
          i_axi_awcache,
          i_axi_awprot,
          i_axi_awqos,
          i_axi_arlock,
          i_axi_arcache,
          i_axi_arprot,
          i_axi_arqos
      };
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [LINE_ADDR_W-1:0]            aw_line_addr;
  logic       [    SUBCH_W-1:0]            aw_subch;
  dram_addr_t                              aw_dram_addr;
  logic                                    aw_decerr;
  logic                                    aw_persistent;

  logic       [LINE_ADDR_W-1:0]            ar_line_addr;
  logic       [    SUBCH_W-1:0]            ar_subch;
  dram_addr_t                              ar_dram_addr;
  logic                                    ar_decerr;
  logic                                    ar_persistent_unused;

  logic       [  NUM_SUBCH-1:0]            free_valid;
  logic       [  NUM_SUBCH-1:0][TAG_W-1:0] free_tag;
  logic                                    alloc_valid;
  logic       [    SUBCH_W-1:0]            alloc_subch;
  logic       [   AXI_ID_W-1:0]            alloc_id;
  logic       [  RD_META_W-1:0]            alloc_meta;
  logic                                    err_valid;
  logic       [   AXI_ID_W-1:0]            err_id;
  logic       [  RD_META_W-1:0]            err_meta;
  logic                                    err_ready;
  logic                                    line_valid;
  logic       [   AXI_ID_W-1:0]            line_id;
  logic       [  RD_META_W-1:0]            line_meta;
  logic                                    line_poison;
  logic                                    line_decerr;
  line_data_t                              line_data;
  logic                                    line_pop;
  logic                                    rd_path_idle;
  logic                                    rob_idle;

  // Address maps
  qz_addr_map #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_aw_map (
      .i_cfg       (i_map_cfg),
      .i_line_addr (aw_line_addr),
      .o_subch     (aw_subch),
      .o_addr      (aw_dram_addr),
      .o_decerr    (aw_decerr),
      .o_persistent(aw_persistent)
  );

  qz_addr_map #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_ar_map (
      .i_cfg       (i_map_cfg),
      .i_line_addr (ar_line_addr),
      .o_subch     (ar_subch),
      .o_addr      (ar_dram_addr),
      .o_decerr    (ar_decerr),
      .o_persistent(ar_persistent_unused)
  );

  // Write path
  qz_axi_wr #(
      .NUM_SUBCH (NUM_SUBCH),
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_accept        (i_accept),
      .i_axi_awvalid   (i_axi_awvalid),
      .o_axi_awready   (o_axi_awready),
      .i_axi_awid      (i_axi_awid),
      .i_axi_awaddr    (i_axi_awaddr),
      .i_axi_awlen     (i_axi_awlen),
      .i_axi_awsize    (i_axi_awsize),
      .i_axi_awburst   (i_axi_awburst),
      .i_axi_awuser    (i_axi_awuser),
      .i_axi_wvalid    (i_axi_wvalid),
      .o_axi_wready    (o_axi_wready),
      .i_axi_wdata     (i_axi_wdata),
      .i_axi_wstrb     (i_axi_wstrb),
      .i_axi_wlast     (i_axi_wlast),
      .o_axi_bvalid    (o_axi_bvalid),
      .i_axi_bready    (i_axi_bready),
      .o_axi_bid       (o_axi_bid),
      .o_axi_bresp     (o_axi_bresp),
      .o_map_line_addr (aw_line_addr),
      .i_map_subch     (aw_subch),
      .i_map_addr      (aw_dram_addr),
      .i_map_decerr    (aw_decerr),
      .i_map_persistent(aw_persistent),
      .o_wr_valid      (o_wr_valid),
      .i_wr_ready      (i_wr_ready),
      .o_wr_line       (o_wr_line),
      .o_wr_idle       (o_wr_idle),
      .o_persist_line  (o_persist_line)
  );

  // Read path
  qz_axi_rd #(
      .NUM_SUBCH (NUM_SUBCH),
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ID_W  (AXI_ID_W),
      .META_W    (RD_META_W)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_accept       (i_accept),
      .i_axi_arvalid  (i_axi_arvalid),
      .o_axi_arready  (o_axi_arready),
      .i_axi_arid     (i_axi_arid),
      .i_axi_araddr   (i_axi_araddr),
      .i_axi_arlen    (i_axi_arlen),
      .i_axi_arsize   (i_axi_arsize),
      .i_axi_arburst  (i_axi_arburst),
      .o_axi_rvalid   (o_axi_rvalid),
      .i_axi_rready   (i_axi_rready),
      .o_axi_rid      (o_axi_rid),
      .o_axi_rdata    (o_axi_rdata),
      .o_axi_rresp    (o_axi_rresp),
      .o_axi_rlast    (o_axi_rlast),
      .o_axi_ruser    (o_axi_ruser),
      .o_map_line_addr(ar_line_addr),
      .i_map_subch    (ar_subch),
      .i_map_addr     (ar_dram_addr),
      .i_map_decerr   (ar_decerr),
      .o_rd_valid     (o_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd_line      (o_rd_line),
      .i_free_valid   (free_valid),
      .i_free_tag     (free_tag),
      .o_alloc_valid  (alloc_valid),
      .o_alloc_subch  (alloc_subch),
      .o_alloc_id     (alloc_id),
      .o_alloc_meta   (alloc_meta),
      .o_err_valid    (err_valid),
      .o_err_id       (err_id),
      .o_err_meta     (err_meta),
      .i_err_ready    (err_ready),
      .i_line_valid   (line_valid),
      .i_line_id      (line_id),
      .i_line_meta    (line_meta),
      .i_line_poison  (line_poison),
      .i_line_decerr  (line_decerr),
      .i_line_data    (line_data),
      .o_line_pop     (line_pop),
      .o_idle         (rd_path_idle)
  );

  // Reorder buffer
  qz_rob #(
      .NUM_SUBCH(NUM_SUBCH),
      .AXI_ID_W (AXI_ID_W),
      .META_W   (RD_META_W)
  ) u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_free_valid (free_valid),
      .o_free_tag   (free_tag),
      .i_alloc_valid(alloc_valid),
      .i_alloc_subch(alloc_subch),
      .i_alloc_id   (alloc_id),
      .i_alloc_meta (alloc_meta),
      .i_err_valid  (err_valid),
      .i_err_id     (err_id),
      .i_err_meta   (err_meta),
      .o_err_ready  (err_ready),
      .i_ret_valid  (i_ret_valid),
      .i_ret        (i_ret),
      .o_line_valid (line_valid),
      .o_line_id    (line_id),
      .o_line_meta  (line_meta),
      .o_line_poison(line_poison),
      .o_line_decerr(line_decerr),
      .o_line_data  (line_data),
      .i_line_pop   (line_pop),
      .o_idle       (rob_idle)
  );

  assign o_rd_idle = rd_path_idle && rob_idle;

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axi_awready && !o_axi_wready && !o_axi_arready && !o_axi_bvalid &&
          !o_axi_rvalid)
  else $error("AXI handshake possible during reset");

  // Count accepted bursts against those whose last line has left the write
  // path, and against the R bursts handed out
  logic [31:0] aw_taken_r;
  logic [31:0] aw_passed_r;
  logic [31:0] ar_taken_r;
  logic [31:0] r_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_taken_r  <= '0;
      aw_passed_r <= '0;
      ar_taken_r  <= '0;
      r_last_r    <= '0;
    end else begin
      aw_taken_r  <= aw_taken_r + 32'(i_axi_awvalid && o_axi_awready);
      aw_passed_r <= aw_passed_r + 32'(u_wr.tok_pop && u_wr.tok_head.last);
      ar_taken_r  <= ar_taken_r + 32'(i_axi_arvalid && o_axi_arready);
      r_last_r    <= r_last_r + 32'(o_axi_rvalid && i_axi_rready && o_axi_rlast);
    end
  end

  a_wr_idle_all_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_idle |-> aw_taken_r == aw_passed_r)
  else $error("write path idle with an accepted write still in it");

  a_rd_idle_all_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_idle |-> ar_taken_r == r_last_r)
  else $error("read path idle with an accepted read not answered");
`endif

endmodule
