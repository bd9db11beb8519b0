// Isolation request register

module qz_iso_req_reg
  import qz_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_load,
    input  logic     i_capture,
    input  iso_req_t i_req,
    output logic     o_free,
    output logic     o_valid,
    input  logic     i_ready,
    output iso_req_t o_req
);

  logic     valid_r;
  iso_req_t req_r;

  // Take a new request only when the held one is gone
  assign o_free = !valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (o_free) begin
      valid_r <= i_load;
    end
  end

  // The capture enable may run ahead of the load, because the line is only
  // valid with it
  always_ff @(posedge i_clk) begin
    if (o_free && i_capture) begin
      req_r <= i_req;
    end
  end

  assign o_valid = valid_r;
  assign o_req   = req_r;

`ifndef SYNTHESIS
  a_load_captures :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> i_capture)
  else $error("isolation request loaded without its line");

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_req
  ))
  else $error("isolation request changed before it was taken");
`endif

endmodule
