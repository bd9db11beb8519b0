// Age matrix with oldest-first picks

module qz_age_matrix #(
    parameter  int ENTRIES = 64,
    parameter  int PICKS   = 1,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_alloc_valid,
    input  logic [IDX_W-1:0]              i_alloc_idx,
    input  logic [PICKS-1:0][ENTRIES-1:0] i_req,
    output logic [PICKS-1:0][ENTRIES-1:0] o_grant
);

  localparam int PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  // One bit per pair (i, j) with i < j, in row order: set when entry i was
  // allocated before entry j
  logic [PAIRS-1:0] older_r;
  logic [PAIRS-1:0] older_nxt;
  logic [ENTRIES-1:0] alloc_hot;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_than;

  assign alloc_hot = i_alloc_valid ? ENTRIES'(1) << i_alloc_idx : '0;

  // Make a new entry younger than every other
  always_comb begin
    int p;
    p = 0;
    older_nxt = older_r;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (alloc_hot[i]) begin
          older_nxt[p] = 1'b0;
        end else if (alloc_hot[j]) begin
          older_nxt[p] = 1'b1;
        end
        p++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
    end else begin
      older_r <= older_nxt;
    end
  end

  // Expand to the full matrix: older_than[i][j] when j is older than i
  always_comb begin
    int p;
    p = 0;
    older_than = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        older_than[j][i] = older_r[p];
        older_than[i][j] = !older_r[p];
        p++;
      end
    end
  end

  // Grant a requester that no older requester beats
  always_comb begin
    for (int k = 0; k < PICKS; k++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        o_grant[k][i] = i_req[k][i] && !(|(i_req[k] & older_than[i]));
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < PICKS; p++) begin : g_check
    a_grant_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant[p]))
    else $error("age matrix granted more than one entry");

    a_grant_when_req :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req[p]) |-> (|o_grant[p]))
    else $error("age matrix granted nothing to a request");
  end
`endif

endmodule
