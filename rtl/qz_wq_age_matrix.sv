// Age matrix with oldest-first picks

module qz_wq_age_matrix #(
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

  // Bit of the pair (i, j) with i < j: set when entry i was allocated before entry j
  function automatic int pair(input int i, input int j);
    return i * ENTRIES - i * (i + 1) / 2 + j - i - 1;
  endfunction

  logic [PAIRS-1:0] older_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_than;

  // Make a new entry younger than every other
  for (genvar i = 0; i < ENTRIES; i++) begin : g_row
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_col
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          older_r[pair(i, j)] <= 1'b0;
        end else if (i_alloc_valid && int'(i_alloc_idx) == i) begin
          older_r[pair(i, j)] <= 1'b0;
        end else if (i_alloc_valid && int'(i_alloc_idx) == j) begin
          older_r[pair(i, j)] <= 1'b1;
        end
      end
    end
  end

  // Expand to the full matrix: older_than[i][j] when j is older than i
  for (genvar i = 0; i < ENTRIES; i++) begin : g_full_row
    for (genvar j = 0; j < ENTRIES; j++) begin : g_full_col
      if (j < i) begin : g_lower
        assign older_than[i][j] = older_r[pair(j, i)];
      end else if (j > i) begin : g_upper
        assign older_than[i][j] = !older_r[pair(i, j)];
      end else begin : g_diag
        assign older_than[i][j] = 1'b0;
      end
    end
  end

  // Grant a requester that no older requester beats
  for (genvar p = 0; p < PICKS; p++) begin : g_pick
    for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
      assign o_grant[p][i] = i_req[p][i] && !(|(i_req[p] & older_than[i]));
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
