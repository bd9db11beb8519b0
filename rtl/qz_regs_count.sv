// Event counters

module qz_regs_count
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  subch_events_t [NUM_SUBCH-1:0]       i_events,
    output logic          [MAX_SUBCH-1:0][31:0] o_iso_count,
    output logic          [MAX_SUBCH-1:0][31:0] o_scrub_count,
    output logic          [MAX_SUBCH-1:0][31:0] o_rh_mitig_count,
    output logic          [         31:0]       o_rh_sweep_count
);

  localparam int HALF_W = 16;
  localparam int FULL_W = 32;

  logic [NUM_SUBCH-1:0][HALF_W-1:0] iso_all_r;
  logic [NUM_SUBCH-1:0][HALF_W-1:0] iso_hard_r;
  logic [NUM_SUBCH-1:0][HALF_W-1:0] scrub_pass_r;
  logic [NUM_SUBCH-1:0][HALF_W-1:0] scrub_fix_r;
  logic [NUM_SUBCH-1:0][FULL_W-1:0] rh_mitig_r;
  logic [NUM_SUBCH-1:0][HALF_W-1:0] rh_sweep_r;

  // Count every event, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iso_all_r    <= '0;
      iso_hard_r   <= '0;
      scrub_pass_r <= '0;
      scrub_fix_r  <= '0;
      rh_mitig_r   <= '0;
      rh_sweep_r   <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (i_events[s].iso_done && iso_all_r[s] != '1) begin
          iso_all_r[s] <= iso_all_r[s] + 1'b1;
        end
        if (i_events[s].hard_bit && iso_hard_r[s] != '1) begin
          iso_hard_r[s] <= iso_hard_r[s] + 1'b1;
        end
        if (i_events[s].scrub_pass && scrub_pass_r[s] != '1) begin
          scrub_pass_r[s] <= scrub_pass_r[s] + 1'b1;
        end
        if (i_events[s].scrub_fix && scrub_fix_r[s] != '1) begin
          scrub_fix_r[s] <= scrub_fix_r[s] + 1'b1;
        end
        if (i_events[s].rh_mitigation && rh_mitig_r[s] != '1) begin
          rh_mitig_r[s] <= rh_mitig_r[s] + 1'b1;
        end
        if (i_events[s].rh_sweep && rh_sweep_r[s] != '1) begin
          rh_sweep_r[s] <= rh_sweep_r[s] + 1'b1;
        end
      end
    end
  end

  // Place the counts of built subchannels
  always_comb begin
    o_iso_count      = '0;
    o_scrub_count    = '0;
    o_rh_mitig_count = '0;
    o_rh_sweep_count = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      o_iso_count[s]                     = {iso_hard_r[s], iso_all_r[s]};
      o_scrub_count[s]                   = {scrub_fix_r[s], scrub_pass_r[s]};
      o_rh_mitig_count[s]                = rh_mitig_r[s];
      o_rh_sweep_count[s*HALF_W+:HALF_W] = rh_sweep_r[s];
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_count_check
    a_iso_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iso_all_r[s] == '1 |=> iso_all_r[s] == '1)
    else $error("isolation count wrapped");

    a_sweep_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rh_sweep_r[s] == '1 |=> rh_sweep_r[s] == '1)
    else $error("sweep count wrapped");

    a_mitig_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rh_mitig_r[s] == '1 |=> rh_mitig_r[s] == '1)
    else $error("neighbor refresh count wrapped");
  end
`endif

endmodule
