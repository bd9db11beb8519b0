// Refresh debt checker

module qz_refresh_check
  import qz_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_enable,
    input logic [    REFI_W-1:0] i_refi,
    input logic [POSTPONE_W-1:0] i_postpone,
    input logic                  i_take,
    input logic                  i_req_valid,
    input row_cmd_e              i_req_cmd
);

  localparam int QUARTERS = BANKS_PER_BG;
  localparam int DEBT_W = POSTPONE_W + 4;

  // Debt in quarters of an interval: four per interval, four per REFab and
  // one per REFsb, counted from enable
  logic [REFI_W-1:0] refi_r;
  logic signed [DEBT_W-1:0] debt_r, debt_nxt;
  logic tick;
  logic debt_over;

  always_comb begin
    tick = refi_r + 1'b1 >= i_refi;
    debt_nxt = debt_r;
    if (tick) debt_nxt = debt_nxt + DEBT_W'(QUARTERS);
    if (i_take && i_req_valid && i_req_cmd == ROW_REFAB) debt_nxt = debt_nxt - DEBT_W'(QUARTERS);
    if (i_take && i_req_valid && i_req_cmd == ROW_REFSB) debt_nxt = debt_nxt - DEBT_W'(1);
    debt_over = debt_r > $signed(DEBT_W'(QUARTERS * (int'(i_postpone) + 1)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      refi_r <= '0;
      debt_r <= '0;
    end else begin
      refi_r <= tick ? '0 : refi_r + 1'b1;
      debt_r <= debt_nxt;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!debt_over);
      cover (debt_r == $signed(DEBT_W'(QUARTERS * (int'(i_postpone) + 1))));
    end
  end
`else
  a_refresh_debt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !debt_over)
  else $error("refresh debt %0d quarters past the postponement limit %0d", debt_r, i_postpone);
`endif

endmodule
