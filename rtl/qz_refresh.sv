// Rank refresh machine

module qz_refresh
  import qz_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic     [      REFI_W-1:0] i_refi,
    input  logic                        i_samebank,
    input  logic     [  POSTPONE_W-1:0] i_postpone,
    input  logic     [  POSTPONE_W-1:0] i_pullin,
    input  logic                        i_busy,
    input  logic                        i_pull_busy,
    input  logic                        i_rank_open,
    input  logic     [BANKS_PER_BG-1:0] i_index_open,
    input  logic                        i_take,
    output logic                        o_req_valid,
    output row_cmd_e                    o_req_cmd,
    output logic     [      BANK_W-1:0] o_req_index,
    output logic                        o_forced,
    output logic                        o_owed,
    output logic                        o_reserve_rank,
    output logic     [BANKS_PER_BG-1:0] o_reserve_index
);

  // Debt spans -pullin to postpone + 1 with one spare bit
  localparam int DEBT_W = POSTPONE_W + 2;

  typedef logic signed [DEBT_W-1:0] debt_t;

  logic [REFI_W-1:0] interval_r;
  logic [REFI_W-1:0] interval_nxt;
  debt_t debt_r;
  debt_t debt_nxt;
  logic [BANK_W-1:0] index_r;
  logic [BANK_W-1:0] index_nxt;
  logic started_r;
  logic started_nxt;

  debt_t postpone_limit;
  debt_t pullin_floor;
  logic interval_tick;
  logic refresh_done;
  logic ref_taken;

  assign postpone_limit = debt_t'({2'b00, i_postpone});
  assign pullin_floor   = -debt_t'({2'b00, i_pullin});

  // Count the refresh interval
  assign interval_tick  = i_enable && (interval_r == '0);

  always_comb begin
    interval_nxt = interval_r - 1'b1;
    if (!i_enable || interval_tick) begin
      interval_nxt = i_refi - 1'b1;
    end
  end

  // Follow a take from row_issue_r
  // The request and its command are registers, so the command taken is the
  // registered one. The machine steps a cycle after the take, as the tables do.
  logic take_r;
  row_cmd_e take_cmd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
    end else begin
      take_r <= i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    take_cmd_r <= o_req_cmd;
  end

  // Settle the debt, a round of four REFsb paying one interval
  assign ref_taken = take_r && ((take_cmd_r == ROW_REFAB) || (take_cmd_r == ROW_REFSB));
  assign refresh_done = take_r && ((take_cmd_r == ROW_REFAB) ||
      ((take_cmd_r == ROW_REFSB) && (index_r == '1)));

  always_comb begin
    debt_nxt  = debt_r;
    index_nxt = index_r;
    if (interval_tick && !refresh_done) begin
      debt_nxt = debt_r + 1'b1;
    end else if (!interval_tick && refresh_done) begin
      debt_nxt = debt_r - 1'b1;
    end
    if (ref_taken && (take_cmd_r == ROW_REFSB)) begin
      index_nxt = index_r + 1'b1;
    end
    if (!i_enable) begin
      debt_nxt  = '0;
      index_nxt = '0;
    end
  end

  // Hold a refresh from its precharge to its REF
  // An owed refresh goes in any short pause, a pull-in only when the rank has
  // been idle for longer. A pull-in gives up its precharged banks as soon as
  // the rank has work again, so a pulled-in REF never waits in front of
  // requests, while an owed refresh keeps them.
  logic owed;
  logic held_off;

  assign owed = (debt_r > debt_t'(0));
  assign held_off = owed ? i_busy : i_pull_busy;

  always_comb begin
    started_nxt = started_r;
    if (take_r) begin
      started_nxt = !ref_taken;
    end else if (held_off && !owed) begin
      started_nxt = 1'b0;
    end
    if (!i_enable) begin
      started_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_r <= '0;
      debt_r     <= '0;
      index_r    <= '0;
      started_r  <= 1'b0;
    end else begin
      interval_r <= interval_nxt;
      debt_r     <= debt_nxt;
      index_r    <= index_nxt;
      started_r  <= started_nxt;
    end
  end

  // Form the request from the next state, and register it
  // Force at the postponement limit, but never with nothing owed. The request
  // is dropped in the cycle of its take, in which the machine has not yet
  // stepped.
  logic owed_nxt;
  logic held_off_nxt;
  logic forced_nxt;
  logic valid_nxt;
  logic reserve_nxt;
  row_cmd_e cmd_nxt;
  logic req_valid_r;
  logic forced_r;
  logic reserve_r;

  assign owed_nxt = (debt_nxt > debt_t'(0));
  assign held_off_nxt = owed_nxt ? i_busy : i_pull_busy;
  assign forced_nxt = owed_nxt && (debt_nxt >= postpone_limit);
  assign valid_nxt = forced_nxt || (started_nxt && owed_nxt) ||
      (!held_off_nxt && (started_nxt || (debt_nxt > pullin_floor)));
  assign reserve_nxt = forced_nxt || (started_nxt && (owed_nxt || !held_off_nxt));

  // Follow a precharge with its REF without the bank table, which shows the
  // precharge only a cycle after the take has stepped the machine. The banks
  // stay reserved and closed until then.
  always_comb begin
    if (i_samebank) begin
      cmd_nxt = (i_index_open[index_nxt] && !started_nxt) ? ROW_PRESB : ROW_REFSB;
    end else begin
      cmd_nxt = (i_rank_open && !started_nxt) ? ROW_PREAB : ROW_REFAB;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      forced_r    <= 1'b0;
      reserve_r   <= 1'b0;
    end else begin
      req_valid_r <= i_enable && valid_nxt && !i_take;
      forced_r    <= i_enable && forced_nxt;
      reserve_r   <= i_enable && reserve_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_req_cmd <= cmd_nxt;
  end

  assign o_owed = i_enable && owed;
  assign o_forced = i_enable && forced_r;
  assign o_req_valid = i_enable && req_valid_r;
  assign o_req_index = index_r;

  // Reserve the banks of a forced refresh
  // A refresh that has precharged its banks also keeps them, because an ACT
  // between its PRE and REF would cost the precharge and can repeat forever.
  always_comb begin
    o_reserve_rank  = i_enable && reserve_r && !i_samebank;
    o_reserve_index = '0;
    if (i_enable && reserve_r && i_samebank) begin
      o_reserve_index[index_r] = 1'b1;
    end
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  a_debt_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) debt_r <= postpone_limit + debt_t'(1))
  else $error("refresh debt %0d past the postponement limit", debt_r);

  a_pullin_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) debt_r >= pullin_floor)
  else $error("refresh pulled in past the limit, debt %0d", debt_r);

  a_take_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_req_valid)
  else $error("refresh take without a request");

  // A forced refresh keeps its banks reserved until its REF
  logic ref_take_now;

  assign ref_take_now = i_take && ((o_req_cmd == ROW_REFAB) || (o_req_cmd == ROW_REFSB));

  a_reserve_until_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_forced && !ref_take_now && !ref_taken |=>
      !i_enable || o_reserve_rank || (o_reserve_index != '0))
  else $error("forced refresh gave up its banks before its REF");

  a_started_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r && take_r |-> ref_taken)
  else $error("second precharge step of one refresh");

  // The request follows no take in the next cycle
  a_request_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |=> !o_req_valid)
  else $error("refresh request in the cycle after its take");

  // A precharge step is followed by the REF
  a_ref_after_precharge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && o_req_valid |-> (o_req_cmd == ROW_REFAB) || (o_req_cmd == ROW_REFSB))
  else $error("refresh request other than REF after its precharge");
`endif
`endif

endmodule
