// Queued requests per rank

module qz_rank_count
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter int ENTRIES   = 64
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_insert,
    input  logic       [   RANK_W-1:0] i_insert_rank,
    input  logic                       i_free,
    input  logic       [   RANK_W-1:0] i_free_rank,
    // A second free that is decided late in the cycle
    input  logic                       i_late_free,
    input  logic       [   RANK_W-1:0] i_late_rank,
    // Entries, for the check of the counts only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [  ENTRIES-1:0] i_entry_valid,
    input  dram_addr_t [  ENTRIES-1:0] i_entry_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [NUM_RANKS-1:0] o_pending
);

  localparam int CNT_W = $clog2(ENTRIES + 1);

  logic [CNT_W-1:0] count_r[NUM_RANKS];
  logic [CNT_W-1:0] base   [NUM_RANKS];
  logic [NUM_RANKS-1:0] late;
  logic [NUM_RANKS-1:0] pending_r;

  // Add the late free last, as a select between two sums
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      base[r] = count_r[r] + CNT_W'(i_insert && i_insert_rank == RANK_W'(r))
          - CNT_W'(i_free && i_free_rank == RANK_W'(r));
      late[r] = i_late_free && i_late_rank == RANK_W'(r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        count_r[r] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        count_r[r]   <= late[r] ? base[r] - 1'b1 : base[r];
        pending_r[r] <= late[r] ? base[r] != CNT_W'(1) : base[r] != '0;
      end
    end
  end

  assign o_pending = pending_r;

`ifndef SYNTHESIS
  a_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_free && i_late_free))
  else $error("two entries freed in one cycle");

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[r] == '0 |=> count_r[r] <= CNT_W'(1))
    else $error("rank %0d count went below zero", r);

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r[r]) <= ENTRIES)
    else $error("rank %0d count above the number of entries", r);
  end

  // The count of a rank equals its valid entries, and the flag is set exactly
  // while one is valid
  always_comb begin
    int held;
    for (int r = 0; r < NUM_RANKS; r++) begin
      held = 0;
      for (int e = 0; e < ENTRIES; e++) begin
        held += int'(i_entry_valid[e] && i_entry_addr[e].rank == RANK_W'(r));
      end
      if (i_rst_n && !$isunknown(i_entry_valid)) begin
        a_count_entries :
        assert final (int'(count_r[r]) == held && pending_r[r] == (held != 0))
        else
          $error(
              "rank %0d count %0d and pending flag %0d, %0d entries valid",
              r,
              count_r[r],
              pending_r[r],
              held
          );
      end
    end
  end
`endif

endmodule
