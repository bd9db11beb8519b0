// ADR drain proof harness

module fv_qz_adr #(
    parameter int NUM_SUBCH    = 2,
    parameter int DRAIN_SETTLE = 8
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_adr_req,
    input logic                 i_enable,
    input logic                 i_cmd_sent,
    input logic                 i_fe_wr_idle,
    input logic [NUM_SUBCH-1:0] i_wq_empty,
    input logic [NUM_SUBCH-1:0] i_phy_idle,
    input logic [NUM_SUBCH-1:0] i_rec_idle,
    input logic [NUM_SUBCH-1:0] i_rh_idle,
    input logic [NUM_SUBCH-1:0] i_sr_done,
    input logic [NUM_SUBCH-1:0] i_awake
);

  logic o_enable;
  logic o_stop_accept;
  logic o_drain;
  logic [NUM_SUBCH-1:0] o_drain_idle;
  logic o_adr_active;
  logic o_adr_done;
  logic init_r = 1'b1;

  qz_adr #(
      .NUM_SUBCH   (NUM_SUBCH),
      .DRAIN_SETTLE(DRAIN_SETTLE)
  ) u_dut (
      .*
  );

  qz_adr_check #(
      .NUM_SUBCH   (NUM_SUBCH),
      .DRAIN_SETTLE(DRAIN_SETTLE)
  ) u_check (
      .i_clk,
      .i_rst_n,
      .i_adr_req,
      .i_stop_accept(o_stop_accept),
      .i_fe_wr_idle,
      .i_wq_empty,
      .i_phy_idle,
      .i_rec_idle,
      .i_rh_idle,
      .i_sr_done,
      .i_awake,
      .i_drain      (o_drain),
      .i_drain_idle (o_drain_idle),
      .i_adr_done   (o_adr_done)
  );

  // Start in reset
  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

endmodule
