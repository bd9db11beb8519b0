// Row-hit bits of queue entries

module qz_row_hit
  import qz_pkg::*;
#(
    parameter  int ENTRIES = 64,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  dram_addr_t  [     ENTRIES-1:0] i_entry_addr,
    input  logic                           i_alloc_valid,
    input  logic        [       IDX_W-1:0] i_alloc_idx,
    input  dram_addr_t                     i_alloc_addr,
    input  bank_state_t [NUM_BANK_IDX-1:0] i_bank_state,
    input  logic                           i_row_bcast_valid,
    input  row_issue_t                     i_row_bcast,
    output logic        [     ENTRIES-1:0] o_row_hit
);

  logic [ENTRIES-1:0] hit_r;
  logic [ENTRIES-1:0] hit_nxt;
  logic [ENTRIES-1:0] touched;
  logic [ENTRIES-1:0] act_match;
  logic alloc_touched;
  logic alloc_act_match;
  logic alloc_table_hit;
  bank_state_t alloc_bank;

  // Tell whether a row command reaches an address, and whether an ACT opens its row.
  // The column field plays no part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] bcast_effect(input row_issue_t cmd, input dram_addr_t addr);
    logic same_rank;
    logic same_bank;
    logic same_bg;
    logic touch;
    same_rank = cmd.rank == addr.rank;
    same_bank = cmd.bank == addr.bank;
    same_bg   = cmd.bg == addr.bg;
    case (cmd.cmd)
      ROW_ACT, ROW_PRE:     touch = same_rank && same_bg && same_bank;
      ROW_PRESB, ROW_REFSB: touch = same_rank && same_bank;
      ROW_PREAB, ROW_REFAB: touch = same_rank;
      default:              touch = 1'b0;
    endcase
    return {touch, cmd.cmd == ROW_ACT && cmd.row == addr.row};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Apply this cycle's row command to queued entries
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      {touched[e], act_match[e]} = bcast_effect(i_row_bcast, i_entry_addr[e]);
      touched[e] = touched[e] && i_row_bcast_valid;
    end
  end

  // Take a new entry's bit from the bank table, then from the same-cycle command
  assign alloc_bank = i_bank_state[{i_alloc_addr.rank, i_alloc_addr.bg, i_alloc_addr.bank}];
  assign alloc_table_hit = alloc_bank.open && alloc_bank.row == i_alloc_addr.row;

  always_comb begin
    {alloc_touched, alloc_act_match} = bcast_effect(i_row_bcast, i_alloc_addr);
    alloc_touched = alloc_touched && i_row_bcast_valid;
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hit_nxt[e] = touched[e] ? act_match[e] : hit_r[e];
    end
    if (i_alloc_valid) begin
      hit_nxt[i_alloc_idx] = alloc_touched ? alloc_act_match : alloc_table_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  assign o_row_hit = hit_r;

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] opened_r;
  logic [ENTRIES-1:0] closed_r;
  logic               bcast_unknown;
  logic               alloc_unknown;

  // Remember the entries that a row command opened or closed, other than a new
  // one; entries never written have unknown addresses and are left out
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      opened_r[e] <= (i_rst_n && touched[e] && act_match[e]
          && !(i_alloc_valid && int'(i_alloc_idx) == e)) === 1'b1;
      closed_r[e] <= (i_rst_n && touched[e] && !act_match[e]
          && !(i_alloc_valid && int'(i_alloc_idx) == e)) === 1'b1;
    end
  end

  assign bcast_unknown = $isunknown(i_row_bcast);
  assign alloc_unknown = $isunknown({i_alloc_idx, i_alloc_addr});

  a_bcast_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_bcast_valid |-> !bcast_unknown)
  else $error("row broadcast unknown");

  a_alloc_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !alloc_unknown)
  else $error("new entry index or address unknown");

  a_act_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hit_r & opened_r) == opened_r)
  else $error("ACT left a row hit of its row clear");

  a_pre_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hit_r & closed_r) == '0)
  else $error("row command left a row hit of a closed bank set");
`endif

endmodule
