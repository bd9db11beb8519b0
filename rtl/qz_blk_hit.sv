// Blocked-line flags of queue entries

module qz_blk_hit
  import qz_pkg::*;
#(
    parameter  int ENTRIES = 64,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  dram_addr_t  [ENTRIES-1:0] i_entry_addr,
    input  logic                      i_alloc_valid,
    input  logic        [  IDX_W-1:0] i_alloc_idx,
    input  dram_addr_t                i_alloc_addr,
    input  line_bcast_t               i_blk,
    output logic        [ENTRIES-1:0] o_blk_hit
);

  logic [ENTRIES-1:0] hit_r;
  logic [ENTRIES-1:0] hit_nxt;

  // Mark entries of the blocked line a cycle after the block appears; the
  // scheduler refuses their column commands exactly in the first cycle
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hit_nxt[e] = i_blk.valid && i_entry_addr[e] == i_blk.addr;
    end
    if (i_alloc_valid) begin
      hit_nxt[i_alloc_idx] = i_blk.valid && i_alloc_addr == i_blk.addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  assign o_blk_hit = hit_r;

endmodule
