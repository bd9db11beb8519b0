// Error-record merge buffer

module qz_log_merge
  import qz_pkg::*;
#(
    parameter  int DEPTH  = 4,
    localparam int LOST_W = 2
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_rec_valid,
    input  log_rec_t              i_rec,
    input  logic                  i_wq_valid,
    input  log_rec_t              i_wq,
    input  logic                  i_rh_valid,
    input  log_rec_t              i_rh,
    output logic                  o_valid,
    output log_rec_t              o_rec,
    output logic     [LOST_W-1:0] o_lost
);

  localparam int SOURCES = 3;

  logic     [SOURCES-1:0] in_valid;
  log_rec_t [SOURCES-1:0] in_rec;

  // Take the sources in a fixed order
  assign in_valid = {i_rh_valid, i_wq_valid, i_rec_valid};
  assign in_rec   = {i_rh, i_wq, i_rec};

  // Send the oldest record every cycle, which frees its place at once
  /* verilator lint_off PINCONNECTEMPTY */
  qz_rec_buf #(
      .WIDTH ($bits(log_rec_t)),
      .DEPTH (DEPTH),
      .INPUTS(SOURCES)
  ) u_buf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (in_valid),
      .i_entry  (in_rec),
      .o_dropped(o_lost),
      .i_pop    (1'b1),
      .o_valid  (o_valid),
      .o_head   (o_rec),
      .o_count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  a_record_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_rec.kind != LOG_NONE)
  else $error("merged record without a type");
`endif

endmodule
