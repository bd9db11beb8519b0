// fakeregfile_64x64 simulation model

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_r[64];
  logic [63:0] rdata_r;

  // Write the masked bits on wclk
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register the read on rclk and hold it while ren_in is low
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_r <= mem_r[raddr_in];
    end
  end

  assign rdata_out = rdata_r;

`ifndef SYNTHESIS
  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in) && !$isunknown(wmask_in))
  else $error("fakeregfile_64x64 write address or mask unknown");

  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile_64x64 read address unknown");
`endif

endmodule
