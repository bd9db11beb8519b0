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
    input  logic                  i_scrub_valid,
    input  log_rec_t              i_scrub,
    input  logic                  i_rh_valid,
    input  log_rec_t              i_rh,
    output logic                  o_valid,
    output log_rec_t              o_rec,
    output logic     [LOST_W-1:0] o_lost
);

  localparam int SOURCES = 3;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;
  localparam logic [CNT_W-1:0] DEPTH_CNT = CNT_W'(DEPTH);

  log_rec_t [SOURCES-1:0]            in_rec;
  logic     [SOURCES-1:0]            in_valid;
  log_rec_t                          mem_r     [DEPTH];
  logic     [  PTR_W-1:0]            wr_ptr_r;
  logic     [  PTR_W-1:0]            rd_ptr_r;
  logic     [  CNT_W-1:0]            count_r;
  logic                              pop;
  logic     [  CNT_W-1:0]            space;
  logic     [  CNT_W-1:0]            accepted;
  logic     [ LOST_W-1:0]            dropped;
  logic     [SOURCES-1:0]            push;
  logic     [SOURCES-1:0][PTR_W-1:0] push_slot;

  // Take the sources in a fixed order
  assign in_valid = {i_rh_valid, i_scrub_valid, i_rec_valid};
  assign in_rec   = {i_rh, i_scrub, i_rec};

  // Send the oldest record every cycle, which frees its place at once
  assign pop      = (count_r != '0);

  always_comb begin
    space    = DEPTH_CNT - count_r + CNT_W'(pop);
    accepted = '0;
    dropped  = '0;
    for (int i = 0; i < SOURCES; i++) begin
      push[i]      = 1'b0;
      push_slot[i] = wr_ptr_r + PTR_W'(accepted);
      if (in_valid[i]) begin
        if (accepted < space) begin
          push[i]  = 1'b1;
          accepted = accepted + 1'b1;
        end else begin
          dropped = dropped + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(accepted);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      count_r  <= count_r + accepted - CNT_W'(pop);
    end
  end

  // Store records
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (push[i]) begin
        mem_r[push_slot[i]] <= in_rec[i];
      end
    end
  end

  assign o_valid = pop;
  assign o_rec   = mem_r[rd_ptr_r];
  assign o_lost  = dropped;

`ifndef SYNTHESIS
  initial begin
    a_depth_power_of_two :
    assert (DEPTH == (1 << PTR_W))
    else $error("merge buffer depth must be a power of two");
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= DEPTH_CNT)
  else $error("merge buffer count out of range");

  a_nothing_unaccounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(accepted) + 32'(dropped) == 32'($countones(
      in_valid
  )))
  else $error("record neither buffered nor counted as lost");

  a_drop_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dropped != '0 |-> 32'(count_r) + 32'(accepted) - 32'(pop) == DEPTH)
  else $error("record dropped with room left in the merge buffer");

  a_record_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_rec.kind != LOG_NONE)
  else $error("merged record without a type");

  a_sources_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(in_valid))
  else $error("record valid unknown");
`endif

endmodule
