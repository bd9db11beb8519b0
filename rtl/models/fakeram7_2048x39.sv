// fakeram7_2048x39 simulation model

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem_r[2048];
  logic [38:0] rd_out_r;

  // Write when enabled with we_in high
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  // Register a read and hold it until the next read
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out_r <= mem_r[addr_in];
    end
  end

  assign rd_out = rd_out_r;

`ifndef SYNTHESIS
  a_access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown(we_in) && !$isunknown(addr_in))
  else $error("fakeram7_2048x39 access with unknown we_in or addr_in");
`endif

endmodule
