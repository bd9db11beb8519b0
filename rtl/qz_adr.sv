// ADR drain control

module qz_adr #(
    parameter int NUM_SUBCH    = 2,
    parameter int DRAIN_SETTLE = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request and controller state
    input  logic i_adr_req,
    input  logic i_enable,
    input  logic i_cmd_sent,
    output logic o_enable,
    output logic o_stop_accept,

    // Drain of each subchannel
    input  logic                 i_fe_wr_idle,
    input  logic [NUM_SUBCH-1:0] i_wq_empty,
    input  logic [NUM_SUBCH-1:0] i_phy_idle,
    input  logic [NUM_SUBCH-1:0] i_rec_idle,
    input  logic [NUM_SUBCH-1:0] i_rh_idle,
    input  logic [NUM_SUBCH-1:0] i_sr_done,
    input  logic [NUM_SUBCH-1:0] i_awake,
    output logic                 o_drain,
    output logic [NUM_SUBCH-1:0] o_drain_idle,

    output logic o_adr_active,
    output logic o_adr_done
);

  localparam int SETTLE_W = $clog2(DRAIN_SETTLE + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_DONE = SETTLE_W'(DRAIN_SETTLE);

  logic adr_r;
  logic adr_start;
  logic started_r;
  logic unstarted_r;
  logic unstarted_nxt;
  logic drain_r;
  logic done_r;
  logic done_nxt;
  logic [NUM_SUBCH-1:0] idle_now;
  logic [NUM_SUBCH-1:0][SETTLE_W-1:0] settle_r;

  // Remember a command or an accepted write since reset. A write that no
  // command has served yet must still be drained, so it counts as a start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (i_cmd_sent || !i_fe_wr_idle || !(&i_wq_empty)) begin
      started_r <= 1'b1;
    end
  end

  // Choose the kind of ADR when the request rises and keep it to the end
  assign adr_start = i_adr_req && !adr_r;

  always_comb begin
    if (adr_start) begin
      unstarted_nxt = !started_r;
    end else begin
      unstarted_nxt = unstarted_r && i_adr_req;
    end
  end

  // Report done two cycles after an ADR that has nothing to drain, else once
  // every rank sits in self-refresh
  always_comb begin
    if (!i_adr_req) begin
      done_nxt = 1'b0;
    end else if (unstarted_r) begin
      done_nxt = adr_r;
    end else begin
      done_nxt = drain_r && (&i_sr_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adr_r       <= 1'b0;
      unstarted_r <= 1'b0;
      drain_r     <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      adr_r       <= i_adr_req;
      unstarted_r <= unstarted_nxt;
      drain_r     <= i_adr_req && !unstarted_nxt;
      done_r      <= done_nxt;
    end
  end

  // Hold an enable written during an ADR before start-up until the request falls
  assign o_enable = i_enable && !unstarted_nxt;

  // Keep acceptance stopped after the request falls until every rank is out
  // of self-refresh and past T_XS
  assign o_stop_accept = i_adr_req || drain_r || !(&i_awake);
  assign o_drain = drain_r;
  assign o_adr_active = i_adr_req;
  assign o_adr_done = done_r;

  // Drain-idle of each subchannel. The state must hold for DRAIN_SETTLE
  // cycles, because a read that leaves the PHY interface just before can still
  // bring an isolation request to the recovery engine a few cycles later.
  assign idle_now = {NUM_SUBCH{i_fe_wr_idle}} & i_wq_empty & i_phy_idle & i_rec_idle & i_rh_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (!idle_now[s]) begin
          settle_r[s] <= '0;
        end else if (settle_r[s] != SETTLE_DONE) begin
          settle_r[s] <= settle_r[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      o_drain_idle[s] = idle_now[s] && (settle_r[s] == SETTLE_DONE);
    end
  end

`ifndef SYNTHESIS
  // Done needs a request held for two cycles, and falls the cycle after it
  a_done_within_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_adr_done |-> $past(
      i_adr_req
  ) && $past(
      i_adr_req, 2
  ))
  else $error("ADR done without a request held since two cycles");

  a_unstarted_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    adr_start && unstarted_nxt ##1 i_adr_req |=> o_adr_done)
  else $error("ADR before start-up not done two cycles after the request");

  // An ADR before start-up sends no command
  a_unstarted_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unstarted_r |-> !i_cmd_sent)
  else $error("command sent during an ADR before start-up");
`endif

endmodule
