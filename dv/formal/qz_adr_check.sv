// ADR drain checker

module qz_adr_check #(
    parameter int NUM_SUBCH    = 2,
    parameter int DRAIN_SETTLE = 8,
    parameter int DONE_WAIT    = 2
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_adr_req,
    input logic                 i_stop_accept,
    input logic                 i_fe_wr_idle,
    input logic [NUM_SUBCH-1:0] i_wq_empty,
    input logic [NUM_SUBCH-1:0] i_phy_idle,
    input logic [NUM_SUBCH-1:0] i_rec_idle,
    input logic [NUM_SUBCH-1:0] i_rh_idle,
    input logic [NUM_SUBCH-1:0] i_sr_done,
    input logic [NUM_SUBCH-1:0] i_awake,
    input logic                 i_drain,
    input logic [NUM_SUBCH-1:0] i_drain_idle,
    input logic                 i_adr_done
);

  localparam int COUNT_W = $clog2(DRAIN_SETTLE + DONE_WAIT + 4);

  logic [NUM_SUBCH-1:0] idle;
  logic [NUM_SUBCH-1:0][COUNT_W-1:0] quiet_r;
  logic [COUNT_W-1:0] asleep_r;
  logic req_r;
  logic drain_r;
  logic sr_done_r;
  logic checking_r;

  // Idle inputs of each subchannel
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      idle[s] = i_fe_wr_idle && i_wq_empty[s] && i_phy_idle[s] && i_rec_idle[s] && i_rh_idle[s];
    end
  end

  // Count the cycles of idle inputs, and of a request with every subchannel
  // in self-refresh
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
      asleep_r <= '0;
      req_r <= 1'b0;
      drain_r <= 1'b0;
      sr_done_r <= 1'b0;
      checking_r <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (!idle[s]) quiet_r[s] <= '0;
        else if (int'(quiet_r[s]) != DRAIN_SETTLE + 2) quiet_r[s] <= quiet_r[s] + 1'b1;
      end
      if (!(i_adr_req && (&i_sr_done) && (&i_drain_idle))) asleep_r <= '0;
      else if (int'(asleep_r) != DONE_WAIT + 1) asleep_r <= asleep_r + 1'b1;
      req_r <= i_adr_req;
      drain_r <= i_drain;
      sr_done_r <= &i_sr_done;
      checking_r <= 1'b1;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && checking_r) begin
      assert (!i_adr_req || i_stop_accept);
      assert (!i_drain || i_stop_accept);
      assert ((&i_awake) || i_stop_accept);
      assert (!i_adr_done || req_r);
      assert (!(i_adr_done && drain_r) || sr_done_r);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        assert (!i_drain_idle[s] || int'(quiet_r[s]) >= DRAIN_SETTLE);
        assert (!(i_drain && idle[s] && int'(quiet_r[s]) >= DRAIN_SETTLE) || i_drain_idle[s]);
      end
      assert (int'(asleep_r) < DONE_WAIT || i_adr_done);
    end
  end
`else
  a_adr_stops_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adr_req |-> i_stop_accept)
  else $error("write acceptance open while the ADR request is high");

  a_drain_stops_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain |-> i_stop_accept)
  else $error("write acceptance open during the drain");

  a_asleep_stops_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&i_awake) |-> i_stop_accept)
  else $error("write acceptance open with a rank in self-refresh or within T_XS");

  a_done_after_sleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking_r && i_adr_done && drain_r |-> sr_done_r)
  else $error("ADR done after a drain without every rank settled in self-refresh");

  a_adr_done_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r && i_adr_done |-> req_r)
  else $error("ADR done without a request in the cycle before");

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    a_drain_idle_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_idle[s] |-> int'(quiet_r[s]) >= DRAIN_SETTLE)
    else $error("drain-idle of subchannel %0d before its inputs settled", s);

    a_drain_idle_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_drain && idle[s] && int'(quiet_r[s]) >= DRAIN_SETTLE |-> i_drain_idle[s])
    else $error("drain-idle of subchannel %0d missing after the settle time", s);
  end

  a_adr_done_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(asleep_r) >= DONE_WAIT |-> i_adr_done)
  else $error("ADR done missing with every subchannel in self-refresh");
`endif

endmodule
