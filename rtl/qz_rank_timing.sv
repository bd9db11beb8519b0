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
    input  col_issue_t              i_col_prev,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_sr_load,
    output logic                    o_ready,
    output logic       [NUM_BG-1:0] o_act_ok,
    output logic       [NUM_BG-1:0] o_rd_ok,
    output logic       [NUM_BG-1:0] o_wr_ok,
    output logic                    o_refab_ok,
    output logic                    o_refsb_ok,
    output logic                    o_sre_ok,
    output logic                    o_srx_ok,
    output logic                    o_pdx_ok,
    output logic                    o_ready_next,
    output logic       [NUM_BG-1:0] o_act_next,
    output logic       [NUM_BG-1:0] o_rd_next,
    output logic       [NUM_BG-1:0] o_wr_next
);

  localparam int FAW_DEPTH = 4;

  typedef logic [TIMING_W-1:0] wait_t;

  function automatic wait_t next_wait(input wait_t current, input logic load, input wait_t value);
    wait_t down;
    down = (current == '0) ? '0 : current - 1'b1;
    return (load && (value > down)) ? value : down;
  endfunction

  // Zero in this cycle, from last cycle's count and last cycle's load
  function automatic logic idle_now(input wait_t previous, input logic load, input logic over0);
    return (previous <= wait_t'(1)) && !(load && over0);
  endfunction

  // At most one in this cycle, so zero in the next one
  function automatic logic idle_next(input wait_t previous, input logic load, input logic over1);
    return (previous <= wait_t'(2)) && !(load && over1);
  endfunction

  // Settle how each timing less one compares with the idle limits
  // Bit 0 is set when the value passes zero, bit 1 when it passes one. The
  // self-refresh and power-down entry waits have no look-ahead.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] cksre_over_r;
  logic [1:0] cpded_over_r;
  logic [1:0] pd_over_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] ccd_l_over_r;
  logic [1:0] ccd_l_wr_over_r;
  logic [1:0] ccd_s_over_r;
  logic [1:0] refsbrd_over_r;
  logic [1:0] rfc_over_r;
  logic [1:0] rrd_l_over_r;
  logic [1:0] rrd_s_over_r;
  logic [1:0] rtrs_over_r;
  logic [1:0] rtw_over_r;
  logic [1:0] wtr_l_over_r;
  logic [1:0] wtr_s_over_r;
  logic [1:0] xp_over_r;
  logic [1:0] xs_over_r;

  always_ff @(posedge i_clk) begin
    ccd_l_over_r <= {(i_timing_m1.ccd_l > wait_t'(1)), (i_timing_m1.ccd_l != '0)};
    ccd_l_wr_over_r <= {(i_timing_m1.ccd_l_wr > wait_t'(1)), (i_timing_m1.ccd_l_wr != '0)};
    ccd_s_over_r <= {(i_timing_m1.ccd_s > wait_t'(1)), (i_timing_m1.ccd_s != '0)};
    cksre_over_r <= {(i_timing_m1.cksre > wait_t'(1)), (i_timing_m1.cksre != '0)};
    cpded_over_r <= {(i_timing_m1.cpded > wait_t'(1)), (i_timing_m1.cpded != '0)};
    pd_over_r <= {(i_timing_m1.pd > wait_t'(1)), (i_timing_m1.pd != '0)};
    refsbrd_over_r <= {(i_timing_m1.refsbrd > wait_t'(1)), (i_timing_m1.refsbrd != '0)};
    rfc_over_r <= {(i_timing_m1.rfc > wait_t'(1)), (i_timing_m1.rfc != '0)};
    rrd_l_over_r <= {(i_timing_m1.rrd_l > wait_t'(1)), (i_timing_m1.rrd_l != '0)};
    rrd_s_over_r <= {(i_timing_m1.rrd_s > wait_t'(1)), (i_timing_m1.rrd_s != '0)};
    rtrs_over_r <= {(i_timing_m1.rtrs > wait_t'(1)), (i_timing_m1.rtrs != '0)};
    rtw_over_r <= {(i_timing_m1.rtw > wait_t'(1)), (i_timing_m1.rtw != '0)};
    wtr_l_over_r <= {(i_timing_m1.wtr_l > wait_t'(1)), (i_timing_m1.wtr_l != '0)};
    wtr_s_over_r <= {(i_timing_m1.wtr_s > wait_t'(1)), (i_timing_m1.wtr_s != '0)};
    xp_over_r <= {(i_timing_m1.xp > wait_t'(1)), (i_timing_m1.xp != '0)};
    xs_over_r <= {(i_timing_m1.xs > wait_t'(1)), (i_timing_m1.xs != '0)};
  end

  // Every counter register holds last cycle's count. The commands picked last
  // cycle, the row command from row_issue_r and the registered column command,
  // are applied on top of it combinationally.
  wait_t [NUM_BG-1:0] act_wait_r;
  wait_t [NUM_BG-1:0] act_wait;
  wait_t [NUM_BG-1:0] rd_wait_r;
  wait_t [NUM_BG-1:0] rd_wait;
  wait_t [NUM_BG-1:0] wr_wait_r;
  wait_t [NUM_BG-1:0] wr_wait;
  wait_t [FAW_DEPTH-1:0] faw_r;
  wait_t [FAW_DEPTH-1:0] faw;
  wait_t rfc_wait_r;
  wait_t rfc_wait;
  wait_t refsb_wait_r;
  wait_t refsb_wait;
  wait_t xs_wait_r;
  wait_t xs_wait;
  wait_t cksre_wait_r;
  wait_t cksre_wait;
  wait_t cksre_wait_nxt;
  logic in_sr_r;
  logic in_sr_nxt;
  wait_t xp_wait_r;
  wait_t xp_wait;
  wait_t cpded_wait_r;
  wait_t cpded_wait;
  wait_t pd_wait_r;
  wait_t pd_wait;
  logic in_pd_r;
  logic in_pd_nxt;

  // Decode last cycle's picks
  logic row_prev_here;
  logic act_prev;
  logic refab_prev;
  logic refsb_prev;
  logic srx_prev;
  logic sre_prev;
  logic pde_prev;
  logic pdx_prev;
  logic col_prev_here;
  logic col_prev_other;
  logic rd_prev_here;
  logic wr_prev_here;
  logic rd_prev_other;
  logic wr_prev_other;

  assign row_prev_here  = (i_row_issue.rank == RANK);
  assign act_prev       = row_prev_here && (i_row_issue.cmd == ROW_ACT);
  assign refab_prev     = row_prev_here && (i_row_issue.cmd == ROW_REFAB);
  assign refsb_prev     = row_prev_here && (i_row_issue.cmd == ROW_REFSB);
  assign srx_prev       = row_prev_here && (i_row_issue.cmd == ROW_SRX);
  assign sre_prev       = row_prev_here && (i_row_issue.cmd == ROW_SRE);
  assign pde_prev       = row_prev_here && (i_row_issue.cmd == ROW_PDE);
  assign pdx_prev       = row_prev_here && (i_row_issue.cmd == ROW_PDX);
  assign col_prev_here  = i_col_prev.valid && (i_col_prev.rank == RANK);
  assign col_prev_other = i_col_prev.valid && (i_col_prev.rank != RANK);
  assign rd_prev_here   = col_prev_here && (i_col_prev.cmd == COL_RD);
  assign wr_prev_here   = col_prev_here && (i_col_prev.cmd == COL_WR);
  assign rd_prev_other  = col_prev_other && (i_col_prev.cmd == COL_RD);
  assign wr_prev_other  = col_prev_other && (i_col_prev.cmd == COL_WR);

  // Apply last cycle's commands to the bank-group counters
  wait_t [NUM_BG-1:0] act_load;
  wait_t [NUM_BG-1:0] rd_load;
  wait_t [NUM_BG-1:0] wr_load;

  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      logic same_bg_act;
      logic same_bg_col;
      same_bg_act = (i_row_issue.bg == BG_W'(g));
      same_bg_col = (i_col_prev.bg == BG_W'(g));
      act_load[g] = same_bg_act ? i_timing_m1.rrd_l : i_timing_m1.rrd_s;
      act_wait[g] = next_wait(act_wait_r[g], act_prev, act_load[g]);

      // Reads wait on reads and writes of this rank and on other-rank traffic
      rd_load[g]  = '0;
      if (rd_prev_here) begin
        rd_load[g] = same_bg_col ? i_timing_m1.ccd_l : i_timing_m1.ccd_s;
      end else if (wr_prev_here) begin
        rd_load[g] = same_bg_col ? i_timing_m1.wtr_l : i_timing_m1.wtr_s;
      end else if (rd_prev_other || wr_prev_other) begin
        rd_load[g] = i_timing_m1.rtrs;
      end
      rd_wait[g] = next_wait(rd_wait_r[g], i_col_prev.valid, rd_load[g]);

      // Writes wait on reads of any rank and on writes
      wr_load[g] = '0;
      if (wr_prev_here) begin
        wr_load[g] = same_bg_col ? i_timing_m1.ccd_l_wr : i_timing_m1.ccd_s;
      end else if (wr_prev_other) begin
        wr_load[g] = i_timing_m1.rtrs;
      end else if (rd_prev_here || rd_prev_other) begin
        wr_load[g] = i_timing_m1.rtw;
      end
      wr_wait[g] = next_wait(wr_wait_r[g], i_col_prev.valid, wr_load[g]);
    end
  end

  // Compare each timing with the idle limits before the command picks one
  // The eligibility checks only ask whether a load passes zero or one. Doing
  // the compares on the timings, in parallel with decoding last cycle's
  // command, keeps them off the issue path.
  logic [NUM_BG-1:0] act_over0;
  logic [NUM_BG-1:0] act_over1;
  logic [NUM_BG-1:0] rd_over0;
  logic [NUM_BG-1:0] rd_over1;
  logic [NUM_BG-1:0] wr_over0;
  logic [NUM_BG-1:0] wr_over1;

  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      logic same_bg_act;
      logic same_bg_col;
      same_bg_act  = (i_row_issue.bg == BG_W'(g));
      same_bg_col  = (i_col_prev.bg == BG_W'(g));
      act_over0[g] = same_bg_act ? rrd_l_over_r[0] : rrd_s_over_r[0];
      act_over1[g] = same_bg_act ? rrd_l_over_r[1] : rrd_s_over_r[1];

      rd_over0[g]  = 1'b0;
      rd_over1[g]  = 1'b0;
      if (rd_prev_here) begin
        rd_over0[g] = same_bg_col ? ccd_l_over_r[0] : ccd_s_over_r[0];
        rd_over1[g] = same_bg_col ? ccd_l_over_r[1] : ccd_s_over_r[1];
      end else if (wr_prev_here) begin
        rd_over0[g] = same_bg_col ? wtr_l_over_r[0] : wtr_s_over_r[0];
        rd_over1[g] = same_bg_col ? wtr_l_over_r[1] : wtr_s_over_r[1];
      end else if (rd_prev_other || wr_prev_other) begin
        rd_over0[g] = rtrs_over_r[0];
        rd_over1[g] = rtrs_over_r[1];
      end

      wr_over0[g] = 1'b0;
      wr_over1[g] = 1'b0;
      if (wr_prev_here) begin
        wr_over0[g] = same_bg_col ? ccd_l_wr_over_r[0] : ccd_s_over_r[0];
        wr_over1[g] = same_bg_col ? ccd_l_wr_over_r[1] : ccd_s_over_r[1];
      end else if (wr_prev_other) begin
        wr_over0[g] = rtrs_over_r[0];
        wr_over1[g] = rtrs_over_r[1];
      end else if (rd_prev_here || rd_prev_other) begin
        wr_over0[g] = rtw_over_r[0];
        wr_over1[g] = rtw_over_r[1];
      end
    end
  end

  // Shift the four-activate window
  always_comb begin
    for (int k = 0; k < FAW_DEPTH; k++) begin
      faw[k] = next_wait(faw_r[k], 1'b0, '0);
    end
    if (act_prev) begin
      faw[0] = i_timing_m1.faw;
      for (int k = 1; k < FAW_DEPTH; k++) begin
        faw[k] = next_wait(faw_r[k-1], 1'b0, '0);
      end
    end
  end

  // Apply last cycle's commands to the refresh and self-refresh counters
  always_comb begin
    rfc_wait = next_wait(rfc_wait_r, refab_prev, i_timing_m1.rfc);
    refsb_wait = next_wait(refsb_wait_r, refsb_prev, i_timing_m1.refsbrd);
    xs_wait = next_wait(xs_wait_r, srx_prev, i_timing_m1.xs);
    cksre_wait = next_wait(cksre_wait_r, sre_prev, i_timing_m1.cksre);
    cksre_wait_nxt = cksre_wait;
    xp_wait = next_wait(xp_wait_r, pdx_prev, i_timing_m1.xp);
    cpded_wait = next_wait(cpded_wait_r, pde_prev, i_timing_m1.cpded);
    pd_wait = next_wait(pd_wait_r, pde_prev, i_timing_m1.pd);

    // Track power-down
    in_pd_nxt = in_pd_r;
    if ((i_row_issue.rank == RANK) && (i_row_issue.cmd == ROW_PDE)) begin
      in_pd_nxt = 1'b1;
    end else if ((i_row_issue.rank == RANK) && (i_row_issue.cmd == ROW_PDX)) begin
      in_pd_nxt = 1'b0;
    end

    // Track self-refresh, as the bank table tracks open rows
    in_sr_nxt = in_sr_r;
    if ((i_row_issue.rank == RANK) && (i_row_issue.cmd == ROW_SRE)) begin
      in_sr_nxt = 1'b1;
    end else if ((i_row_issue.rank == RANK) && (i_row_issue.cmd == ROW_SRX)) begin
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
      xp_wait_r    <= '0;
      cpded_wait_r <= '0;
      pd_wait_r    <= '0;
      in_pd_r      <= 1'b0;
    end else begin
      act_wait_r   <= act_wait;
      rd_wait_r    <= rd_wait;
      wr_wait_r    <= wr_wait;
      faw_r        <= faw;
      rfc_wait_r   <= rfc_wait;
      refsb_wait_r <= refsb_wait;
      xs_wait_r    <= xs_wait;
      cksre_wait_r <= cksre_wait_nxt;
      in_sr_r      <= in_sr_nxt;
      xp_wait_r    <= xp_wait;
      cpded_wait_r <= cpded_wait;
      pd_wait_r    <= pd_wait;
      in_pd_r      <= in_pd_nxt;
    end
  end

  // Rank readiness in this cycle
  logic act_rank_ok;
  logic refresh_idle;
  logic faw_idle;

  assign o_ready = !in_sr_r && !in_pd_r && idle_now(
      xs_wait_r, srx_prev, xs_over_r[0]
  ) && idle_now(
      xp_wait_r, pdx_prev, xp_over_r[0]
  );
  assign refresh_idle = idle_now(
      rfc_wait_r, refab_prev, rfc_over_r[0]
  ) && idle_now(
      refsb_wait_r, refsb_prev, refsbrd_over_r[0]
  );
  assign faw_idle = act_prev ? (faw_r[FAW_DEPTH-2] <= wait_t'(1)) :
      (faw_r[FAW_DEPTH-1] <= wait_t'(1));
  assign act_rank_ok = o_ready && refresh_idle && faw_idle;

  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      o_act_ok[g] = act_rank_ok && (act_wait_r[g] <= wait_t'(1)) && !(act_prev && act_over0[g]);
      o_rd_ok[g]  = o_ready && (rd_wait_r[g] <= wait_t'(1)) && !(i_col_prev.valid && rd_over0[g]);
      o_wr_ok[g]  = o_ready && (wr_wait_r[g] <= wait_t'(1)) && !(i_col_prev.valid && wr_over0[g]);
    end
  end

  assign o_refab_ok = o_ready && idle_now(rfc_wait_r, refab_prev, rfc_over_r[0]);
  assign o_refsb_ok = o_ready && refresh_idle;
  assign o_sre_ok = o_ready && refresh_idle;
  assign o_srx_ok = in_sr_r && idle_now(cksre_wait_r, sre_prev, cksre_over_r[0]);
  assign o_pdx_ok = in_pd_r && idle_now(
      cpded_wait_r, pde_prev, cpded_over_r[0]
  ) && idle_now(
      pd_wait_r, pde_prev, pd_over_r[0]
  );

  // Rank readiness in the next cycle, before this cycle's commands
  logic act_rank_next;
  logic refresh_idle_next;
  logic faw_idle_next;

  assign o_ready_next = !in_sr_r && !in_pd_r && idle_next(
      xs_wait_r, srx_prev, xs_over_r[1]
  ) && idle_next(
      xp_wait_r, pdx_prev, xp_over_r[1]
  );
  assign refresh_idle_next = idle_next(
      rfc_wait_r, refab_prev, rfc_over_r[1]
  ) && idle_next(
      refsb_wait_r, refsb_prev, refsbrd_over_r[1]
  );
  assign faw_idle_next = act_prev ? (faw_r[FAW_DEPTH-2] <= wait_t'(2)) :
      (faw_r[FAW_DEPTH-1] <= wait_t'(2));
  assign act_rank_next = o_ready_next && refresh_idle_next && faw_idle_next;

  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      o_act_next[g] = act_rank_next && (act_wait_r[g] <= wait_t'(2)) && !(act_prev && act_over1[g]);
      o_rd_next[g] = o_ready_next && (rd_wait_r[g] <= wait_t'(2)) &&
          !(i_col_prev.valid && rd_over1[g]);
      o_wr_next[g] = o_ready_next && (wr_wait_r[g] <= wait_t'(2)) &&
          !(i_col_prev.valid && wr_over1[g]);
    end
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  logic row_here;
  logic row_cmd_here;
  logic act_here;
  logic col_here;
  logic rd_here;
  logic wr_here;

  assign row_here = (i_row_issue.rank == RANK);
  assign row_cmd_here = row_here && (i_row_issue.cmd != ROW_NOP);
  assign act_here = row_here && (i_row_issue.cmd == ROW_ACT);
  assign col_here = i_col_issue.valid && (i_col_issue.rank == RANK);
  assign rd_here = col_here && (i_col_issue.cmd == COL_RD);
  assign wr_here = col_here && (i_col_issue.cmd == COL_WR);

  // Keep the eligibility of the pick cycle for the registered row command
  logic [NUM_BG-1:0] act_ok_r;
  logic srx_ok_r;
  logic pdx_ok_r;
  logic sre_ok_r;
  wait_t xs_wait_prev_r;
  wait_t xp_wait_prev_r;

  always_ff @(posedge i_clk) begin
    act_ok_r       <= o_act_ok;
    srx_ok_r       <= o_srx_ok;
    pdx_ok_r       <= o_pdx_ok;
    sre_ok_r       <= o_sre_ok;
    xs_wait_prev_r <= xs_wait;
    xp_wait_prev_r <= xp_wait;
  end

  a_act_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_here |-> act_ok_r[i_row_issue.bg])
  else $error("ACT picked against rank timing");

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
      row_here && (i_row_issue.cmd == ROW_SRX) |-> srx_ok_r)
  else $error("SRX picked early or outside self-refresh");

  a_xs_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((xs_wait != '0) |-> !col_here) and (row_cmd_here |-> (xs_wait_prev_r == '0)))
  else $error("command to a rank inside its exit time");

  a_power_down_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_pd_r && (row_cmd_here || col_here) |-> row_cmd_here && (i_row_issue.cmd == ROW_PDX))
  else $error("command other than PDX to a rank in power-down");

  a_pdx_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_here && (i_row_issue.cmd == ROW_PDX) |-> pdx_ok_r)
  else $error("PDX picked early or outside power-down");

  a_pde_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_here && (i_row_issue.cmd == ROW_PDE) |-> sre_ok_r)
  else $error("PDE picked against rank timing");

  a_xp_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((xp_wait != '0) |-> !col_here) and (row_cmd_here |-> (xp_wait_prev_r == '0)))
  else $error("command to a rank inside its power-down exit time");

  // Without a command, this cycle's look-ahead is the next cycle's eligibility
  logic quiet_r;
  logic ready_next_r;
  logic [NUM_BG-1:0] act_next_r;
  logic [NUM_BG-1:0] rd_next_r;
  logic [NUM_BG-1:0] wr_next_r;

  always_ff @(posedge i_clk) begin
    quiet_r <= i_rst_n && (i_row_issue.cmd == ROW_NOP) && !i_col_issue.valid && !i_sr_load;
    ready_next_r <= o_ready_next;
    act_next_r <= o_act_next;
    rd_next_r <= o_rd_next;
    wr_next_r <= o_wr_next;
  end

  a_look_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet_r && (i_row_issue.cmd == ROW_NOP) |-> (o_ready == ready_next_r) && (o_act_ok == act_next_r) &&
      (o_rd_ok == rd_next_r) && (o_wr_ok == wr_next_r))
  else $error("look-ahead differs from the eligibility that followed");
`endif
`endif

endmodule
