// Rank timing counters

module qz_rank_timing
  import qz_pkg::*;
#(
    parameter logic [RANK_W-1:0] RANK = '0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // A rank reads only its own timings and the rank and bank-group fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t                 i_timing_m1,
    input  row_issue_t              i_row_issue,
    input  col_issue_t              i_col_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_sr_load,
    output logic                    o_ready,
    output logic       [NUM_BG-1:0] o_act_ok,
    output logic       [NUM_BG-1:0] o_rd_ok,
    output logic       [NUM_BG-1:0] o_wr_ok,
    output logic                    o_refab_ok,
    output logic                    o_refsb_ok,
    output logic                    o_sre_ok,
    output logic                    o_srx_ok
);

  localparam int FAW_DEPTH = 4;

  typedef logic [TIMING_W-1:0] wait_t;

  function automatic wait_t next_wait(input wait_t current, input logic load, input wait_t value);
    wait_t down;
    down = (current == '0) ? '0 : current - 1'b1;
    return (load && (value > down)) ? value : down;
  endfunction

  wait_t [NUM_BG-1:0] act_wait_r;
  wait_t [NUM_BG-1:0] act_wait_nxt;
  wait_t [NUM_BG-1:0] rd_wait_r;
  wait_t [NUM_BG-1:0] rd_wait_nxt;
  wait_t [NUM_BG-1:0] wr_wait_r;
  wait_t [NUM_BG-1:0] wr_wait_nxt;
  wait_t [FAW_DEPTH-1:0] faw_r;
  wait_t [FAW_DEPTH-1:0] faw_nxt;
  wait_t rfc_wait_r;
  wait_t rfc_wait_nxt;
  wait_t refsb_wait_r;
  wait_t refsb_wait_nxt;
  wait_t xs_wait_r;
  wait_t xs_wait_nxt;
  wait_t cksre_wait_r;
  wait_t cksre_wait_nxt;
  logic in_sr_r;
  logic in_sr_nxt;

  // Decode the commands of this cycle
  logic row_here;
  logic act_here;
  logic col_here;
  logic col_other;
  logic rd_here;
  logic wr_here;
  logic rd_other;
  logic wr_other;

  assign row_here  = (i_row_issue.rank == RANK);
  assign act_here  = row_here && (i_row_issue.cmd == ROW_ACT);
  assign col_here  = i_col_issue.valid && (i_col_issue.rank == RANK);
  assign col_other = i_col_issue.valid && (i_col_issue.rank != RANK);
  assign rd_here   = col_here && (i_col_issue.cmd == COL_RD);
  assign wr_here   = col_here && (i_col_issue.cmd == COL_WR);
  assign rd_other  = col_other && (i_col_issue.cmd == COL_RD);
  assign wr_other  = col_other && (i_col_issue.cmd == COL_WR);

  // Update bank-group counters
  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      logic  same_bg_act;
      logic  same_bg_col;
      wait_t act_load;
      wait_t rd_load;
      wait_t wr_load;
      same_bg_act = (i_row_issue.bg == BG_W'(g));
      same_bg_col = (i_col_issue.bg == BG_W'(g));
      act_load = same_bg_act ? i_timing_m1.rrd_l : i_timing_m1.rrd_s;
      act_wait_nxt[g] = next_wait(act_wait_r[g], act_here, act_load);

      // Reads wait on reads and writes of this rank and on other-rank traffic
      rd_load = '0;
      if (rd_here) begin
        rd_load = same_bg_col ? i_timing_m1.ccd_l : i_timing_m1.ccd_s;
      end else if (wr_here) begin
        rd_load = same_bg_col ? i_timing_m1.wtr_l : i_timing_m1.wtr_s;
      end else if (rd_other || wr_other) begin
        rd_load = i_timing_m1.rtrs;
      end
      rd_wait_nxt[g] = next_wait(rd_wait_r[g], i_col_issue.valid, rd_load);

      // Writes wait on reads of any rank and on writes
      wr_load = '0;
      if (wr_here) begin
        wr_load = same_bg_col ? i_timing_m1.ccd_l_wr : i_timing_m1.ccd_s;
      end else if (wr_other) begin
        wr_load = i_timing_m1.rtrs;
      end else if (rd_here || rd_other) begin
        wr_load = i_timing_m1.rtw;
      end
      wr_wait_nxt[g] = next_wait(wr_wait_r[g], i_col_issue.valid, wr_load);
    end
  end

  // Shift the four-activate window
  always_comb begin
    for (int k = 0; k < FAW_DEPTH; k++) begin
      faw_nxt[k] = next_wait(faw_r[k], 1'b0, '0);
    end
    if (act_here) begin
      faw_nxt[0] = i_timing_m1.faw;
      for (int k = 1; k < FAW_DEPTH; k++) begin
        faw_nxt[k] = next_wait(faw_r[k-1], 1'b0, '0);
      end
    end
  end

  // Update refresh and self-refresh counters
  always_comb begin
    rfc_wait_nxt =
        next_wait(rfc_wait_r, row_here && (i_row_issue.cmd == ROW_REFAB), i_timing_m1.rfc);
    refsb_wait_nxt =
        next_wait(refsb_wait_r, row_here && (i_row_issue.cmd == ROW_REFSB), i_timing_m1.refsbrd);
    xs_wait_nxt = next_wait(xs_wait_r, row_here && (i_row_issue.cmd == ROW_SRX), i_timing_m1.xs);
    cksre_wait_nxt =
        next_wait(cksre_wait_r, row_here && (i_row_issue.cmd == ROW_SRE), i_timing_m1.cksre);
    in_sr_nxt = in_sr_r;
    if (row_here && (i_row_issue.cmd == ROW_SRE)) begin
      in_sr_nxt = 1'b1;
    end else if (row_here && (i_row_issue.cmd == ROW_SRX)) begin
      in_sr_nxt = 1'b0;
    end

    // The resume start finds the rank in self-refresh since an unknown time
    if (i_sr_load) begin
      in_sr_nxt      = 1'b1;
      cksre_wait_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_wait_r   <= '0;
      rd_wait_r    <= '0;
      wr_wait_r    <= '0;
      faw_r        <= '0;
      rfc_wait_r   <= '0;
      refsb_wait_r <= '0;
      xs_wait_r    <= '0;
      cksre_wait_r <= '0;
      in_sr_r      <= 1'b0;
    end else begin
      act_wait_r   <= act_wait_nxt;
      rd_wait_r    <= rd_wait_nxt;
      wr_wait_r    <= wr_wait_nxt;
      faw_r        <= faw_nxt;
      rfc_wait_r   <= rfc_wait_nxt;
      refsb_wait_r <= refsb_wait_nxt;
      xs_wait_r    <= xs_wait_nxt;
      cksre_wait_r <= cksre_wait_nxt;
      in_sr_r      <= in_sr_nxt;
    end
  end

  // Rank readiness
  logic act_rank_ok;
  logic refresh_idle;

  assign o_ready = !in_sr_r && (xs_wait_r == '0);
  assign refresh_idle = (rfc_wait_r == '0) && (refsb_wait_r == '0);
  assign act_rank_ok = o_ready && refresh_idle && (faw_r[FAW_DEPTH-1] == '0);

  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      o_act_ok[g] = act_rank_ok && (act_wait_r[g] == '0);
      o_rd_ok[g]  = o_ready && (rd_wait_r[g] == '0);
      o_wr_ok[g]  = o_ready && (wr_wait_r[g] == '0);
    end
  end

  assign o_refab_ok = o_ready && (rfc_wait_r == '0);
  assign o_refsb_ok = o_ready && refresh_idle;
  assign o_sre_ok   = o_ready && refresh_idle;
  assign o_srx_ok   = in_sr_r && (cksre_wait_r == '0);

`ifndef SYNTHESIS
  logic row_cmd_here;
  assign row_cmd_here = row_here && (i_row_issue.cmd != ROW_NOP);

  a_act_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_here |-> o_act_ok[i_row_issue.bg])
  else $error("ACT issued against rank timing");

  a_rd_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_here |-> o_rd_ok[i_col_issue.bg])
  else $error("RD issued against rank timing");

  a_wr_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_here |-> o_wr_ok[i_col_issue.bg])
  else $error("WR issued against rank timing");

  a_self_refresh_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_sr_r && (row_cmd_here || col_here) |-> row_cmd_here && (i_row_issue.cmd == ROW_SRX))
  else $error("command other than SRX to a rank in self-refresh");

  a_srx_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_here && (i_row_issue.cmd == ROW_SRX) |-> o_srx_ok)
  else $error("SRX issued early or outside self-refresh");

  a_xs_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (xs_wait_r != '0) |-> !row_cmd_here && !col_here)
  else $error("command to a rank inside its exit time");
`endif

endmodule
