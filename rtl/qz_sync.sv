// Synchronizer

module qz_sync #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  // Reset the chain to 0 so that no request is seen while reset is held and
  // the output is known in the first cycle after reset, also from an X start.
  (* async_reg = "true" *) logic [WIDTH-1:0] stage_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        stage_r[s] <= '0;
      end
    end else begin
      stage_r[0] <= i_async;
      for (int s = 1; s < STAGES; s++) begin
        stage_r[s] <= stage_r[s-1];
      end
    end
  end

  assign o_sync = stage_r[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    a_stages :
    assert (STAGES >= 2)
    else $error("a synchronizer needs at least two stages");
  end

  a_known_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_sync))
  else $error("synchronizer output unknown");

  sequence s_settled;
    i_rst_n && (i_async == $past(
        i_async
    ));
  endsequence

  property p_delay;
    @(posedge i_clk) disable iff (!i_rst_n) s_settled [* STAGES] ##1 1'b1 |-> o_sync == $past(
        i_async
    );
  endproperty

  a_delay :
  assert property (p_delay)
  else $error("synchronizer output differs from its settled input");
`endif

endmodule
