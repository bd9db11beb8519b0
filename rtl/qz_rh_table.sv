// Row-hammer recent-aggressor table

module qz_rh_table
  import qz_pkg::*;
#(
    parameter  int NUM_RANKS  = 2,
    localparam int RANK_SEL_W = RANK_W,
    localparam int BANK_SEL_W = BG_W + BANK_W,
    localparam int EST_W      = RH_THRESHOLD_W + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic [RH_THRESHOLD_W-1:0] i_threshold,
    // Banks waiting for or under a sweep
    input  logic [  NUM_BANK_IDX-1:0] i_sweep_banks,
    // Lookup at t + 3
    input  logic                      i_lookup_valid,
    input  logic [    RANK_SEL_W-1:0] i_lookup_rank,
    input  logic [    BANK_SEL_W-1:0] i_lookup_bank,
    input  logic [         ROW_W-1:0] i_lookup_row,
    // Estimate at t + 4
    input  logic                      i_est_valid,
    input  logic [         EST_W-1:0] i_est,
    // Trigger and eviction of the verdict
    output logic                      o_trigger_valid,
    output logic [    RANK_SEL_W-1:0] o_trigger_rank,
    output logic [    BANK_SEL_W-1:0] o_trigger_bank,
    output logic [         ROW_W-1:0] o_trigger_row,
    output logic                      o_evict_valid,
    output logic [    BANK_SEL_W-1:0] o_evict_bank,
    output logic [         ROW_W-1:0] o_evict_row,
    // Removal of one bank's entries after its sweep
    input  logic                      i_clear_valid,
    input  logic [    RANK_SEL_W-1:0] i_clear_rank,
    input  logic [    BANK_SEL_W-1:0] i_clear_bank
);

  localparam int ENTRIES = 16;
  localparam int IDX_W = $clog2(ENTRIES);
  localparam int GROUPS = 4;
  localparam int GROUP_SIZE = ENTRIES / GROUPS;
  localparam int COUNT_W = RH_THRESHOLD_W;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic                  valid;
    logic [BANK_SEL_W-1:0] bank;
    logic [ROW_W-1:0]      row;
    logic [COUNT_W-1:0]    count;
  } entry_t;

  typedef struct packed {
    logic [IDX_W-1:0]   idx;
    logic [COUNT_W-1:0] count;
  } candidate_t;

  // Index the ranks, all of them rank 0 in a one-rank build
  function automatic logic [RANK_SEL_W-1:0] rank_index(input logic [RANK_SEL_W-1:0] rank);
    return (NUM_RANKS > 1) ? rank : '0;
  endfunction

  entry_t [NUM_RANKS-1:0][ENTRIES-1:0] table_r;
  entry_t [NUM_RANKS-1:0][ENTRIES-1:0] table_nxt;

  // Search the entries of the looked-up rank
  entry_t [ENTRIES-1:0] rank_entries;
  logic [ENTRIES-1:0] match;
  logic hit;
  logic [IDX_W-1:0] hit_idx;
  logic free;
  logic [IDX_W-1:0] free_idx;
  candidate_t [GROUPS-1:0] group_low;

  assign rank_entries = table_r[rank_index(i_lookup_rank)];

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      match[i] = rank_entries[i].valid && (rank_entries[i].bank == i_lookup_bank) &&
          (rank_entries[i].row == i_lookup_row);
    end
  end

  always_comb begin
    hit = 1'b0;
    hit_idx = '0;
    free = 1'b0;
    free_idx = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (match[i]) begin
        hit = 1'b1;
        hit_idx = IDX_W'(i);
      end
      if (!rank_entries[i].valid) begin
        free = 1'b1;
        free_idx = IDX_W'(i);
      end
    end
  end

  // Lowest count of each group of four, lowest index on a tie
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_low[g].idx   = IDX_W'(g * GROUP_SIZE);
      group_low[g].count = rank_entries[g*GROUP_SIZE].count;
      for (int k = 1; k < GROUP_SIZE; k++) begin
        if (rank_entries[g*GROUP_SIZE+k].count < group_low[g].count) begin
          group_low[g].idx   = IDX_W'(g * GROUP_SIZE + k);
          group_low[g].count = rank_entries[g*GROUP_SIZE+k].count;
        end
      end
    end
  end

  // Register the lookup
  logic v_valid_r;
  logic [RANK_SEL_W-1:0] v_rank_r;
  logic [BANK_SEL_W-1:0] v_bank_r;
  logic [ROW_W-1:0] v_row_r;
  logic v_hit_r;
  logic [IDX_W-1:0] v_hit_idx_r;
  logic v_free_r;
  logic [IDX_W-1:0] v_free_idx_r;
  candidate_t [GROUPS-1:0] v_group_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_valid_r <= 1'b0;
    end else begin
      v_valid_r <= i_lookup_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    v_rank_r      <= i_lookup_rank;
    v_bank_r      <= i_lookup_bank;
    v_row_r       <= i_lookup_row;
    v_hit_r       <= hit;
    v_hit_idx_r   <= hit_idx;
    v_free_r      <= free;
    v_free_idx_r  <= free_idx;
    v_group_low_r <= group_low;
  end

  // Verdict: count, enter, evict and trigger
  entry_t [ENTRIES-1:0] v_entries;
  logic [COUNT_W-1:0] hit_count_old;
  candidate_t lowest;
  logic [COUNT_W-1:0] hit_count;
  logic [IDX_W-1:0] enter_idx;
  logic enter;
  logic exact_trigger;
  logic threshold_on;
  logic covered;

  assign v_entries = table_r[rank_index(v_rank_r)];
  assign hit_count_old = v_entries[v_hit_idx_r].count;
  assign hit_count = (hit_count_old == COUNT_MAX) ? hit_count_old : hit_count_old + 1'b1;
  assign threshold_on = (i_threshold != '0);

  // A bank that waits for its sweep takes no new trigger or entry, because
  // the sweep refreshes every row of it
  assign covered = i_sweep_banks[{v_rank_r, v_bank_r}];
  assign exact_trigger = v_valid_r && v_hit_r && threshold_on && (hit_count >= i_threshold);
  assign enter = v_valid_r && !v_hit_r && threshold_on && !covered &&
      (i_est >= EST_W'(i_threshold));

  always_comb begin
    lowest = v_group_low_r[0];
    for (int g = 1; g < GROUPS; g++) begin
      if (v_group_low_r[g].count < lowest.count) begin
        lowest = v_group_low_r[g];
      end
    end
    enter_idx = v_free_r ? v_free_idx_r : lowest.idx;
  end

  always_comb begin
    table_nxt = table_r;

    // Drop the entries of a swept bank
    if (i_clear_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (table_r[rank_index(i_clear_rank)][i].bank == i_clear_bank) begin
          table_nxt[rank_index(i_clear_rank)][i].valid = 1'b0;
          table_nxt[rank_index(i_clear_rank)][i].count = '0;
        end
      end
    end

    if (v_valid_r && v_hit_r) begin
      table_nxt[rank_index(v_rank_r)][v_hit_idx_r].count = exact_trigger ? '0 : hit_count;
    end
    if (enter) begin
      table_nxt[rank_index(v_rank_r)][enter_idx].valid = 1'b1;
      table_nxt[rank_index(v_rank_r)][enter_idx].bank  = v_bank_r;
      table_nxt[rank_index(v_rank_r)][enter_idx].row   = v_row_r;
      table_nxt[rank_index(v_rank_r)][enter_idx].count = '0;
    end
  end

  // Reset the valid bits and counts, the addresses need none
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          table_r[r][i].valid <= 1'b0;
          table_r[r][i].count <= '0;
        end
      end
    end else begin
      table_r <= table_nxt;
    end
  end

  assign o_trigger_valid = (exact_trigger && !covered) || enter;
  assign o_trigger_rank = v_rank_r;
  assign o_trigger_bank = v_bank_r;
  assign o_trigger_row = v_row_r;

  // A full table gives up the entry with the lowest count
  assign o_evict_valid = enter && !v_free_r && v_entries[lowest.idx].valid;
  assign o_evict_bank = v_entries[lowest.idx].bank;
  assign o_evict_row = v_entries[lowest.idx].row;

`ifndef SYNTHESIS
  a_verdict_has_estimate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v_valid_r == i_est_valid)
  else $error("verdict and estimate out of step");

  a_one_entry_per_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match))
  else $error("row held by two table entries");

  a_clear_not_looked_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid && v_valid_r |-> !(v_rank_r == i_clear_rank && v_bank_r == i_clear_bank))
  else $error("table clear of the bank of a verdict");
`endif

endmodule
