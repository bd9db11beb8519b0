// Scheduler command timing checker

module qz_sched_check
  import qz_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    // Only the fields that the checks read are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       i_clk,
    input logic       i_rst_n,
    input timing_t    i_timing,
    input start_mode_e i_start_mode,
    input logic [NUM_RANKS-1:0] i_awake_ranks,
    input row_issue_t i_row_issue,
    input col_issue_t i_col_issue
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int WAIT_W = TIMING_W + 2;

  typedef logic [WAIT_W-1:0] wait_t;

  typedef enum logic [1:0] {
    RANK_AWAKE,
    RANK_PD,
    RANK_SR
  } rank_mode_e;

  // Countdowns to the first legal cycle, per bank
  wait_t [NUM_BANK_IDX-1:0] rcd_r, ras_r, rc_r, rp_r, col_pre_r;
  logic [NUM_BANK_IDX-1:0] open_r;

  // Countdowns per rank and bank group
  wait_t [MAX_RANKS-1:0][NUM_BG-1:0] rrd_s_r, rrd_l_r, rd_s_r, rd_l_r, wr_s_r, wr_l_r, wtr_s_r, wtr_l_r;

  // Countdowns per rank
  wait_t [MAX_RANKS-1:0][3:0] faw_r;
  wait_t [MAX_RANKS-1:0] rfc_r, refsbrd_r, xp_r, xs_r, cksre_r, cpded_r, rtrs_rd_r, rtrs_wr_r;
  wait_t [MAX_RANKS-1:0][BANKS_PER_BG-1:0] rfcsb_r;
  logic [MAX_RANKS-1:0][BANK_W-1:0] sb_last_r;
  rank_mode_e [MAX_RANKS-1:0] mode_r;
  wait_t rtw_r;

  logic checking_r;

  // Decoded commands
  logic row_valid;
  bank_idx_t row_bank, col_bank;
  logic [RANK_W-1:0] row_rank, col_rank;
  logic is_act, is_pre, is_presb, is_preab, is_refab, is_refsb, is_sre, is_srx, is_pde, is_pdx;
  logic is_rd, is_wr;

  // Violations found in this cycle
  logic bad_act, bad_pre, bad_ref, bad_power, bad_asleep, bad_rd, bad_wr, bad_same_cycle;
  wait_t ap_pre;
  logic started_r;

  function automatic wait_t cd(input wait_t value);
    return (value == '0) ? '0 : value - 1'b1;
  endfunction

  function automatic wait_t late(input wait_t value, input int unsigned limit);
    wait_t next;
    next = (limit == 0) ? '0 : WAIT_W'(limit - 1);
    return (next > value) ? next : value;
  endfunction

  function automatic wait_t max2(input wait_t a, input wait_t b);
    return (a > b) ? a : b;
  endfunction

  // Decode the issued commands
  always_comb begin
    row_valid = i_row_issue.cmd != ROW_NOP;
    row_rank = i_row_issue.rank;
    row_bank = {i_row_issue.rank, i_row_issue.bg, i_row_issue.bank};
    col_rank = i_col_issue.rank;
    col_bank = {i_col_issue.rank, i_col_issue.bg, i_col_issue.bank};
    is_act = i_row_issue.cmd == ROW_ACT;
    is_pre = i_row_issue.cmd == ROW_PRE;
    is_presb = i_row_issue.cmd == ROW_PRESB;
    is_preab = i_row_issue.cmd == ROW_PREAB;
    is_refab = i_row_issue.cmd == ROW_REFAB;
    is_refsb = i_row_issue.cmd == ROW_REFSB;
    is_sre = i_row_issue.cmd == ROW_SRE;
    is_srx = i_row_issue.cmd == ROW_SRX;
    is_pde = i_row_issue.cmd == ROW_PDE;
    is_pdx = i_row_issue.cmd == ROW_PDX;
    is_rd = i_col_issue.valid && i_col_issue.cmd == COL_RD;
    is_wr = i_col_issue.valid && i_col_issue.cmd == COL_WR;
    ap_pre = max2(max2(ras_r[col_bank], col_pre_r[col_bank]),
                  WAIT_W'(is_rd ? i_timing.rtp : i_timing.wr));
  end

  // Check each command against the countdowns of earlier commands
  always_comb begin
    bad_act = 1'b0;
    bad_pre = 1'b0;
    bad_ref = 1'b0;
    bad_power = 1'b0;
    bad_asleep = 1'b0;
    bad_rd = 1'b0;
    bad_wr = 1'b0;
    bad_same_cycle = 1'b0;

    if (is_act) begin
      bad_act = open_r[row_bank] || rp_r[row_bank] != '0 || rc_r[row_bank] != '0 ||
          rrd_l_r[row_rank][i_row_issue.bg] != '0 || faw_r[row_rank][3] != '0 ||
          rfc_r[row_rank] != '0 || rfcsb_r[row_rank][i_row_issue.bank] != '0 ||
          (sb_last_r[row_rank] != i_row_issue.bank && refsbrd_r[row_rank] != '0);
      for (int g = 0; g < NUM_BG; g++) begin
        if (g != int'(i_row_issue.bg) && rrd_s_r[row_rank][g] != '0) bad_act = 1'b1;
      end
    end

    // A precharge is checked for the open banks it closes
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      if (open_r[b] && b / BANKS_PER_RANK == int'(row_rank) &&
          ((is_pre && b == int'(row_bank)) ||
           (is_presb && b % BANKS_PER_BG == int'(i_row_issue.bank)) || is_preab) &&
          (ras_r[b] != '0 || col_pre_r[b] != '0)) begin
        bad_pre = 1'b1;
      end
    end

    // A refresh or SRE needs its banks closed and precharged
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      if (b / BANKS_PER_RANK == int'(row_rank) && (open_r[b] || rp_r[b] != '0)) begin
        if (is_refab || is_sre) bad_ref = 1'b1;
        if (is_refsb && b % BANKS_PER_BG == int'(i_row_issue.bank)) bad_ref = 1'b1;
      end
    end
    if ((is_refab || is_refsb || is_sre) && rfc_r[row_rank] != '0) bad_ref = 1'b1;
    if ((is_refab || is_sre) && rfcsb_r[row_rank] != '0) bad_ref = 1'b1;
    if (is_refsb && (refsbrd_r[row_rank] != '0 || rfcsb_r[row_rank][i_row_issue.bank] != '0)) begin
      bad_ref = 1'b1;
    end

    // Power states of the rank
    if (row_valid) begin
      if (is_srx) bad_power = mode_r[row_rank] != RANK_SR || cksre_r[row_rank] != '0;
      else if (is_pdx) bad_power = mode_r[row_rank] != RANK_PD || cpded_r[row_rank] != '0;
      else bad_asleep = mode_r[row_rank] != RANK_AWAKE || xp_r[row_rank] != '0 || xs_r[row_rank] != '0;
    end
    if (i_col_issue.valid && (mode_r[col_rank] != RANK_AWAKE || xp_r[col_rank] != '0 ||
                              xs_r[col_rank] != '0)) begin
      bad_asleep = 1'b1;
    end

    if (is_rd) begin
      bad_rd = !open_r[col_bank] || rcd_r[col_bank] != '0 ||
          rd_l_r[col_rank][i_col_issue.bg] != '0 || wtr_l_r[col_rank][i_col_issue.bg] != '0;
      for (int g = 0; g < NUM_BG; g++) begin
        if (g != int'(i_col_issue.bg) && (rd_s_r[col_rank][g] != '0 || wtr_s_r[col_rank][g] != '0)) begin
          bad_rd = 1'b1;
        end
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (r != int'(col_rank) && (rtrs_rd_r[r] != '0 || rtrs_wr_r[r] != '0)) bad_rd = 1'b1;
      end
    end

    if (is_wr) begin
      bad_wr = !open_r[col_bank] || rcd_r[col_bank] != '0 || rtw_r != '0 ||
          wr_l_r[col_rank][i_col_issue.bg] != '0;
      for (int g = 0; g < NUM_BG; g++) begin
        if (g != int'(i_col_issue.bg) && wr_s_r[col_rank][g] != '0) bad_wr = 1'b1;
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (r != int'(col_rank) && rtrs_wr_r[r] != '0) bad_wr = 1'b1;
      end
    end

    // One cycle's row and column commands
    if (i_col_issue.valid && row_valid) begin
      if ((is_act || is_pre) && row_bank == col_bank) bad_same_cycle = 1'b1;
      if (is_presb && row_rank == col_rank && i_row_issue.bank == i_col_issue.bank) bad_same_cycle = 1'b1;
      if ((is_preab || is_refab || is_sre || is_pde) && row_rank == col_rank) bad_same_cycle = 1'b1;
    end
  end

  // Track the countdowns and the bank and rank states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcd_r <= '0;
      ras_r <= '0;
      rc_r <= '0;
      rp_r <= '0;
      col_pre_r <= '0;
      open_r <= '0;
      rrd_s_r <= '0;
      rrd_l_r <= '0;
      rd_s_r <= '0;
      rd_l_r <= '0;
      wr_s_r <= '0;
      wr_l_r <= '0;
      wtr_s_r <= '0;
      wtr_l_r <= '0;
      faw_r <= '0;
      rfc_r <= '0;
      refsbrd_r <= '0;
      xp_r <= '0;
      xs_r <= '0;
      cksre_r <= '0;
      cpded_r <= '0;
      rtrs_rd_r <= '0;
      rtrs_wr_r <= '0;
      rfcsb_r <= '0;
      sb_last_r <= '0;
      mode_r <= {MAX_RANKS{RANK_AWAKE}};
      rtw_r <= '0;
      checking_r <= 1'b0;
      started_r <= 1'b0;
    end else begin
      checking_r <= 1'b1;
      if (row_valid || i_col_issue.valid) started_r <= 1'b1;

      // Ranks left in self-refresh by an earlier ADR, before the first command
      if (!started_r) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          mode_r[r] <= (i_start_mode == START_RESUME && !i_awake_ranks[r]) ? RANK_SR : RANK_AWAKE;
        end
      end

      // Count down
      for (int b = 0; b < NUM_BANK_IDX; b++) begin
        rcd_r[b] <= cd(rcd_r[b]);
        ras_r[b] <= cd(ras_r[b]);
        rc_r[b] <= cd(rc_r[b]);
        rp_r[b] <= cd(rp_r[b]);
        col_pre_r[b] <= cd(col_pre_r[b]);
      end
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int g = 0; g < NUM_BG; g++) begin
          rrd_s_r[r][g] <= cd(rrd_s_r[r][g]);
          rrd_l_r[r][g] <= cd(rrd_l_r[r][g]);
          rd_s_r[r][g] <= cd(rd_s_r[r][g]);
          rd_l_r[r][g] <= cd(rd_l_r[r][g]);
          wr_s_r[r][g] <= cd(wr_s_r[r][g]);
          wr_l_r[r][g] <= cd(wr_l_r[r][g]);
          wtr_s_r[r][g] <= cd(wtr_s_r[r][g]);
          wtr_l_r[r][g] <= cd(wtr_l_r[r][g]);
        end
        for (int k = 0; k < 4; k++) faw_r[r][k] <= cd(faw_r[r][k]);
        for (int k = 0; k < BANKS_PER_BG; k++) rfcsb_r[r][k] <= cd(rfcsb_r[r][k]);
        rfc_r[r] <= cd(rfc_r[r]);
        refsbrd_r[r] <= cd(refsbrd_r[r]);
        xp_r[r] <= cd(xp_r[r]);
        xs_r[r] <= cd(xs_r[r]);
        cksre_r[r] <= cd(cksre_r[r]);
        cpded_r[r] <= cd(cpded_r[r]);
        rtrs_rd_r[r] <= cd(rtrs_rd_r[r]);
        rtrs_wr_r[r] <= cd(rtrs_wr_r[r]);
      end
      rtw_r <= cd(rtw_r);

      // Row commands
      if (is_act) begin
        open_r[row_bank] <= 1'b1;
        rcd_r[row_bank] <= late(cd(rcd_r[row_bank]), int'(i_timing.rcd));
        ras_r[row_bank] <= late(cd(ras_r[row_bank]), int'(i_timing.ras));
        rc_r[row_bank] <= late(cd(rc_r[row_bank]), int'(i_timing.rc));
        rrd_s_r[row_rank][i_row_issue.bg] <= late(cd(rrd_s_r[row_rank][i_row_issue.bg]), int'(i_timing.rrd_s));
        rrd_l_r[row_rank][i_row_issue.bg] <= late(cd(rrd_l_r[row_rank][i_row_issue.bg]), int'(i_timing.rrd_l));
        faw_r[row_rank][0] <= late('0, int'(i_timing.faw));
        for (int k = 1; k < 4; k++) faw_r[row_rank][k] <= cd(faw_r[row_rank][k-1]);
      end
      for (int b = 0; b < NUM_BANK_IDX; b++) begin
        if (b / BANKS_PER_RANK == int'(row_rank) &&
            ((is_pre && b == int'(row_bank)) ||
             (is_presb && b % BANKS_PER_BG == int'(i_row_issue.bank)) || is_preab)) begin
          open_r[b] <= 1'b0;
          if (open_r[b]) rp_r[b] <= late(cd(rp_r[b]), int'(i_timing.rp));
        end
      end
      if (is_refab) rfc_r[row_rank] <= late(cd(rfc_r[row_rank]), int'(i_timing.rfc));
      if (is_refsb) begin
        rfcsb_r[row_rank][i_row_issue.bank] <= late(cd(rfcsb_r[row_rank][i_row_issue.bank]), int'(i_timing.rfcsb));
        refsbrd_r[row_rank] <= late(cd(refsbrd_r[row_rank]), int'(i_timing.refsbrd));
        sb_last_r[row_rank] <= i_row_issue.bank;
      end
      if (is_sre) begin
        mode_r[row_rank] <= RANK_SR;
        cksre_r[row_rank] <= late('0, int'(i_timing.cksre));
      end
      if (is_srx) begin
        mode_r[row_rank] <= RANK_AWAKE;
        xs_r[row_rank] <= late('0, int'(i_timing.xs));
      end
      if (is_pde) begin
        mode_r[row_rank] <= RANK_PD;
        cpded_r[row_rank] <= late('0, int'(i_timing.cpded));
      end
      if (is_pdx) begin
        mode_r[row_rank] <= RANK_AWAKE;
        xp_r[row_rank] <= late('0, int'(i_timing.xp));
      end

      // Column commands; auto-precharge closes the bank at the first cycle
      // that T_RTP or T_WR and T_RAS allow, and T_RP counts from there
      if (is_rd) begin
        col_pre_r[col_bank] <= late(cd(col_pre_r[col_bank]), int'(i_timing.rtp));
        rd_s_r[col_rank][i_col_issue.bg] <= late(cd(rd_s_r[col_rank][i_col_issue.bg]), int'(i_timing.ccd_s));
        rd_l_r[col_rank][i_col_issue.bg] <= late(cd(rd_l_r[col_rank][i_col_issue.bg]), int'(i_timing.ccd_l));
        rtw_r <= late(cd(rtw_r), int'(i_timing.rtw));
        rtrs_rd_r[col_rank] <= late(cd(rtrs_rd_r[col_rank]), int'(i_timing.rtrs));
      end
      if (is_wr) begin
        col_pre_r[col_bank] <= late(cd(col_pre_r[col_bank]), int'(i_timing.wr));
        wr_s_r[col_rank][i_col_issue.bg] <= late(cd(wr_s_r[col_rank][i_col_issue.bg]), int'(i_timing.ccd_s));
        wr_l_r[col_rank][i_col_issue.bg] <= late(cd(wr_l_r[col_rank][i_col_issue.bg]), int'(i_timing.ccd_l_wr));
        wtr_s_r[col_rank][i_col_issue.bg] <= late(cd(wtr_s_r[col_rank][i_col_issue.bg]), int'(i_timing.wtr_s));
        wtr_l_r[col_rank][i_col_issue.bg] <= late(cd(wtr_l_r[col_rank][i_col_issue.bg]), int'(i_timing.wtr_l));
        rtrs_wr_r[col_rank] <= late(cd(rtrs_wr_r[col_rank]), int'(i_timing.rtrs));
      end
      if (i_col_issue.valid && i_col_issue.ap) begin
        open_r[col_bank] <= 1'b0;
        rp_r[col_bank] <= late(cd(rp_r[col_bank]), int'(ap_pre) + int'(i_timing.rp));
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && checking_r) begin
      assert (!bad_act);
      assert (!bad_pre);
      assert (!bad_ref);
      assert (!bad_power);
      assert (!bad_asleep);
      assert (!bad_rd);
      assert (!bad_wr);
      assert (!bad_same_cycle);
      cover (is_rd || is_wr);
    end
  end
`else
  a_act_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_act)
  else $error("ACT to bank %0d breaks a bank or rank timing", row_bank);

  a_pre_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_pre)
  else $error("precharge %0d of rank %0d before T_RAS, T_RTP or T_WR", i_row_issue.cmd, row_rank);

  a_ref_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_ref)
  else $error("refresh or SRE %0d of rank %0d before its banks are closed and timed", i_row_issue.cmd, row_rank);

  a_power_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_power)
  else $error("SRX or PDX of rank %0d out of state or before T_CKSRE or T_CPDED", row_rank);

  a_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_asleep)
  else $error("command to a rank asleep or within T_XP or T_XS");

  a_rd_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_rd)
  else $error("RD to bank %0d breaks a bank or rank timing", col_bank);

  a_wr_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_wr)
  else $error("WR to bank %0d breaks a bank or rank timing", col_bank);

  a_same_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking_r |-> !bad_same_cycle)
  else $error("row and column commands collide in one cycle");
`endif

endmodule
