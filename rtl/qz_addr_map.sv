// Line address map

module qz_addr_map
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int NUM_RANKS = 2,
    localparam int SUBCH_W = (NUM_SUBCH > 1) ? $clog2(NUM_SUBCH) : 1,
    localparam int LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W
) (
    input  map_cfg_t                     i_cfg,
    input  logic       [LINE_ADDR_W-1:0] i_line_addr,
    output logic       [    SUBCH_W-1:0] o_subch,
    output dram_addr_t                   o_addr,
    output logic                         o_decerr,
    output logic                         o_persistent
);

  // Field positions, least significant first
  localparam int SUBCH_BITS = (NUM_SUBCH > 1) ? 1 : 0;
  localparam int RANK_BITS = (NUM_RANKS > 1) ? 1 : 0;
  localparam int BG_LSB = SUBCH_BITS;
  localparam int BANK_LSB = BG_LSB + BG_W;
  localparam int COL_LSB = BANK_LSB + BANK_W;
  localparam int RANK_LSB = COL_LSB + COL_W;
  localparam int ROW_LSB = RANK_LSB + RANK_BITS;
  localparam int MAP_W = ROW_LSB + ROW_W;

  // Largest capacity of the build in MiB
  localparam int MIB_LINE_W = CAPACITY_UNIT_W - LINE_OFFSET_W;
  localparam int CAP_MIB_W = CAPACITY_UNIT_W;
  localparam logic [CAP_MIB_W-1:0] MAX_CAP_MIB = CAP_MIB_W'(1 << (MAP_W - MIB_LINE_W));
  localparam int PAGE_LINE_W = 12 - LINE_OFFSET_W;
  localparam int PAGE_W = AXI_ADDR_W - 12;

  logic [CAP_MIB_W-1:0] capacity_mib;
  logic [CAP_MIB_W-1:0] addr_mib;
  logic [PAGE_W-1:0] page;
  logic [BG_W-1:0] bg_raw;

  // Split fields
  assign bg_raw = i_line_addr[BG_LSB+:BG_W];
  assign o_addr.bank = i_line_addr[BANK_LSB+:BANK_W];
  assign o_addr.col = i_line_addr[COL_LSB+:COL_W];
  assign o_addr.row = i_line_addr[ROW_LSB+:ROW_W];
  assign o_addr.bg = i_cfg.bg_hash ? (bg_raw ^ o_addr.row[BG_W-1:0]) : bg_raw;

  if (NUM_RANKS > 1) begin : g_rank
    assign o_addr.rank = i_line_addr[RANK_LSB+:RANK_W];
  end else begin : g_no_rank
    assign o_addr.rank = '0;
  end

  if (NUM_SUBCH > 1) begin : g_subch
    assign o_subch = i_line_addr[SUBCH_W-1:0];
  end else begin : g_no_subch
    assign o_subch = '0;
  end

  // Check capacity in MiB units
  assign capacity_mib = (i_cfg.capacity_mib > MAX_CAP_MIB) ? MAX_CAP_MIB : i_cfg.capacity_mib;
  assign addr_mib = i_line_addr[LINE_ADDR_W-1:MIB_LINE_W];
  assign o_decerr = (addr_mib >= capacity_mib);

  // Check persistent window in 4 KiB pages
  assign page = i_line_addr[LINE_ADDR_W-1:PAGE_LINE_W];
  assign o_persistent = (page >= i_cfg.persist_base) && (page < i_cfg.persist_limit);

`ifndef SYNTHESIS
  // Check that every accepted line lies inside the mapped space
  always_comb begin
    if (!$isunknown(i_line_addr) && !$isunknown(i_cfg)) begin
      a_mapped :
      assert (o_decerr || ((i_line_addr >> MAP_W) == '0))
      else $error("line above the mapped space accepted");
    end
  end
`endif

endmodule
