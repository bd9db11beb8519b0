// Refresh machine proof harness

module fv_qz_refresh
  import qz_pkg::*;
#(
    parameter int TAKE_WAIT = 1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_enable,
    input logic     [      REFI_W-1:0] i_refi,
    input logic                        i_samebank,
    input logic     [  POSTPONE_W-1:0] i_postpone,
    input logic     [  POSTPONE_W-1:0] i_pullin,
    input logic                        i_busy,
    input logic                        i_pull_busy,
    input logic     [BANKS_PER_BG-1:0] i_act,
    input logic                        i_take
);

  logic o_req_valid;
  row_cmd_e o_req_cmd;
  logic [BANK_W-1:0] o_req_index;
  logic o_forced;
  logic o_owed;
  logic o_reserve_rank;
  logic [BANKS_PER_BG-1:0] o_reserve_index;

  logic init_r = 1'b1;
  logic [REFI_W-1:0] refi_r;
  logic samebank_r;
  logic [POSTPONE_W-1:0] postpone_r, pullin_r;
  logic [1:0] wait_r;
  logic i_rank_open;
  logic [BANKS_PER_BG-1:0] i_index_open;
  logic [BANKS_PER_BG-1:0] opened_r, closed_r;
  logic masked;
  logic allowed;

  qz_refresh u_dut (.*);

  qz_refresh_check u_check (
      .i_clk,
      .i_rst_n,
      .i_enable,
      .i_refi,
      .i_postpone,
      .i_take,
      .i_req_valid(o_req_valid),
      .i_req_cmd  (o_req_cmd)
  );

  // Open banks by bank index
  // A taken PREsb or PREab closes them, and other requesters open only banks
  // that the refresh has not reserved. The bank table shows a row command
  // from the second cycle after its take, because the scheduler registers it
  // in row_issue_r first.
  always_comb i_rank_open = |i_index_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= '0;
      closed_r <= '0;
      i_index_open <= '0;
    end else begin
      for (int k = 0; k < BANKS_PER_BG; k++) begin
        closed_r[k] <= i_take && (o_req_cmd == ROW_PREAB || (o_req_cmd == ROW_PRESB && int'(o_req_index) == k));
        opened_r[k] <= i_act[k] && !o_reserve_rank && !o_reserve_index[k] && !closed_r[k] && !(|opened_r);
        if (closed_r[k]) i_index_open[k] <= 1'b0;
        else if (opened_r[k]) i_index_open[k] <= 1'b1;
      end
    end
  end

  // Mask the banks of the registered row command for one cycle
  always_comb begin
    if (o_req_cmd == ROW_PREAB || o_req_cmd == ROW_REFAB) masked = |(opened_r | closed_r);
    else masked = opened_r[o_req_index] || closed_r[o_req_index];
  end

  assign allowed = o_req_valid && !masked &&
      !(o_req_cmd == ROW_REFAB && i_rank_open) &&
      !(o_req_cmd == ROW_REFSB && i_index_open[o_req_index]);

  // Count the cycles a forced request has waited
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    refi_r <= i_refi;
    samebank_r <= i_samebank;
    postpone_r <= i_postpone;
    pullin_r <= i_pullin;
    if (!i_rst_n || !(o_req_valid && o_forced) || i_take) wait_r <= '0;
    else if (wait_r != 2'd3) wait_r <= wait_r + 1'b1;
  end

  // Start in reset with steady settings; the scheduler takes only a presented
  // request that its tables and mask allow, and a forced request within
  // TAKE_WAIT cycles once it is allowed
  // The requester of an ACT names the rank in the cycle of its pick, so the
  // rank is busy then, and a rank busy for an owed refresh is also busy for a
  // pull-in.
  // T_REFI starts at 31 because the debt limit assumes T_REFI longer than
  // T_WR + 4 * (T_RP + T_RFCSB) + T_RCD + T_MAX + 8, which is 30 with every
  // timing value at the 2 cycles that the scheduler serves at least. A
  // registered request puts its steps 2 cycles or more apart, so a round of
  // four PREsb and REFsb no longer fits in 16 cycles.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    else begin
      assume (i_refi == refi_r && i_samebank == samebank_r);
      assume (i_postpone == postpone_r && i_pullin == pullin_r);
    end
    assume (i_refi >= 31 && i_refi <= 33);
    assume (i_postpone <= 1 && i_pullin <= 1);
    assume (!i_take || allowed);
    assume (!(|i_act) || i_busy);
    assume (!i_busy || i_pull_busy);
    assume (int'(wait_r) < TAKE_WAIT || i_take || !allowed);
  end

endmodule
