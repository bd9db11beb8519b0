// Quezon-DMC top level

module qz_dmc
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH  = 2,
    parameter int NUM_RANKS  = 2,
    parameter int AXI_DATA_W = 512,
    parameter int AXI_ID_W   = 6,
    localparam int STRB_W    = AXI_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI write address
    input  logic                  i_axi_awvalid,
    output logic                  o_axi_awready,
    input  logic [  AXI_ID_W-1:0] i_axi_awid,
    input  logic [AXI_ADDR_W-1:0] i_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_axi_awlen,
    input  logic [           2:0] i_axi_awsize,
    input  logic [           1:0] i_axi_awburst,
    input  logic                  i_axi_awlock,
    input  logic [           3:0] i_axi_awcache,
    input  logic [           2:0] i_axi_awprot,
    input  logic [           3:0] i_axi_awqos,
    input  logic [           0:0] i_axi_awuser,

    // AXI write data
    input  logic                  i_axi_wvalid,
    output logic                  o_axi_wready,
    input  logic [AXI_DATA_W-1:0] i_axi_wdata,
    input  logic [    STRB_W-1:0] i_axi_wstrb,
    input  logic                  i_axi_wlast,

    // AXI write response
    output logic                o_axi_bvalid,
    input  logic                i_axi_bready,
    output logic [AXI_ID_W-1:0] o_axi_bid,
    output logic [         1:0] o_axi_bresp,

    // AXI read address
    input  logic                  i_axi_arvalid,
    output logic                  o_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_arid,
    input  logic [AXI_ADDR_W-1:0] i_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] i_axi_arlen,
    input  logic [           2:0] i_axi_arsize,
    input  logic [           1:0] i_axi_arburst,
    input  logic                  i_axi_arlock,
    input  logic [           3:0] i_axi_arcache,
    input  logic [           2:0] i_axi_arprot,
    input  logic [           3:0] i_axi_arqos,

    // AXI read data
    output logic                  o_axi_rvalid,
    input  logic                  i_axi_rready,
    output logic [  AXI_ID_W-1:0] o_axi_rid,
    output logic [AXI_DATA_W-1:0] o_axi_rdata,
    output logic [           1:0] o_axi_rresp,
    output logic                  o_axi_rlast,
    output logic [           0:0] o_axi_ruser,

    // APB
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    output logic o_irq,

    // ADR
    input  logic i_adr_req,
    output logic o_adr_done,

    // PHY
    input  logic                                 i_phy_init_done,
    output logic [NUM_SUBCH-1:0]                 o_phy_row_valid,
    output logic [NUM_SUBCH-1:0][           3:0] o_phy_row_cmd,
    output logic [NUM_SUBCH-1:0][    RANK_W-1:0] o_phy_row_rank,
    output logic [NUM_SUBCH-1:0][      BG_W-1:0] o_phy_row_bg,
    output logic [NUM_SUBCH-1:0][    BANK_W-1:0] o_phy_row_bank,
    output logic [NUM_SUBCH-1:0][     ROW_W-1:0] o_phy_row_row,
    output logic [NUM_SUBCH-1:0]                 o_phy_col_valid,
    output logic [NUM_SUBCH-1:0]                 o_phy_col_wr,
    output logic [NUM_SUBCH-1:0]                 o_phy_col_ap,
    output logic [NUM_SUBCH-1:0][    RANK_W-1:0] o_phy_col_rank,
    output logic [NUM_SUBCH-1:0][      BG_W-1:0] o_phy_col_bg,
    output logic [NUM_SUBCH-1:0][    BANK_W-1:0] o_phy_col_bank,
    output logic [NUM_SUBCH-1:0][     COL_W-1:0] o_phy_col_col,
    output logic [NUM_SUBCH-1:0]                 o_phy_wrdata_valid,
    output logic [NUM_SUBCH-1:0][PHY_DATA_W-1:0] o_phy_wrdata,
    input  logic [NUM_SUBCH-1:0]                 i_phy_rddata_valid,
    input  logic [NUM_SUBCH-1:0][PHY_DATA_W-1:0] i_phy_rddata
);

  // Configuration
  timing_t timing;
  sched_cfg_t sched_cfg;
  map_cfg_t map_cfg;
  logic enable;
  start_mode_e start_mode;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] awake_ranks;
  dev_mark_t [NUM_SUBCH-1:0][NUM_RANKS-1:0] dev_mark;
  status_t status;

  // Front end to subchannels
  logic [NUM_SUBCH-1:0] wr_valid;
  logic [NUM_SUBCH-1:0] wr_ready;
  wr_line_t [NUM_SUBCH-1:0] wr_line;
  logic [NUM_SUBCH-1:0] rd_valid;
  logic [NUM_SUBCH-1:0] rd_ready;
  rd_line_t [NUM_SUBCH-1:0] rd_line;
  logic [NUM_SUBCH-1:0] ret_valid;
  rd_ret_t [NUM_SUBCH-1:0] ret;

  // Power-down, scrub and row-hammer settings
  logic [PD_IDLE_W-1:0] pd_idle;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  rh_cfg_t rh_cfg;

  // Subchannel status
  logic [NUM_SUBCH-1:0] subch_running;
  logic [NUM_SUBCH-1:0] subch_idle;
  logic [NUM_SUBCH-1:0] subch_isolating;
  logic [NUM_SUBCH-1:0] subch_rh_sweep;
  power_state_t [NUM_SUBCH-1:0] power_state;
  mark_set_t [NUM_SUBCH-1:0] mark_set;
  subch_events_t [NUM_SUBCH-1:0] events;
  logic [NUM_SUBCH-1:0][1:0] subch_log_valid;
  log_rec_t [NUM_SUBCH-1:0][1:0] subch_log_rec;
  logic [NUM_SUBCH-1:0][1:0] log_merge_lost;
  logic [2*NUM_SUBCH-1:0] log_valid;
  log_rec_t [2*NUM_SUBCH-1:0] log_rec;

  // ADR drain
  logic adr_req;
  logic adr_stop_accept;
  logic adr_drain;
  logic subch_enable;
  logic [NUM_SUBCH-1:0] drain_idle;
  logic [NUM_SUBCH-1:0] sr_done;
  logic [NUM_SUBCH-1:0] subch_awake;
  logic [NUM_SUBCH-1:0] wq_empty;
  logic [NUM_SUBCH-1:0] phy_idle;
  logic [NUM_SUBCH-1:0] rec_idle;
  logic [NUM_SUBCH-1:0] rh_idle;

  logic fe_accept;
  logic fe_wr_idle;
  logic fe_rd_idle;
  logic persist_line;
  logic [NUM_SUBCH-1:0] persist_lines;

  // Synchronize the ADR request
  qz_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_adr_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_adr_req),
      .o_sync (adr_req)
  );

  // Registers
  qz_regs #(
      .NUM_SUBCH (NUM_SUBCH),
      .NUM_RANKS (NUM_RANKS),
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_psel      (i_apb_psel),
      .i_apb_penable   (i_apb_penable),
      .i_apb_pwrite    (i_apb_pwrite),
      .i_apb_paddr     (i_apb_paddr),
      .i_apb_pwdata    (i_apb_pwdata),
      .o_apb_pready    (o_apb_pready),
      .o_apb_prdata    (o_apb_prdata),
      .o_apb_pslverr   (o_apb_pslverr),
      .o_timing        (timing),
      .o_sched_cfg     (sched_cfg),
      .o_map_cfg       (map_cfg),
      .o_enable        (enable),
      .o_start_mode    (start_mode),
      .o_awake_ranks   (awake_ranks),
      .o_dev_mark      (dev_mark),
      .o_pd_idle       (pd_idle),
      .o_scrub_interval(scrub_interval),
      .o_rh_cfg        (rh_cfg),
      .i_status        (status),
      .i_isolating     (|subch_isolating),
      .i_rh_sweep      (|subch_rh_sweep),
      .i_power_state   (power_state),
      .i_mark_set      (mark_set),
      .i_events        (events),
      .i_log_valid     (log_valid),
      .i_log_rec       (log_rec),
      .i_log_merge_lost(log_merge_lost),
      .i_persist_line  (persist_lines),
      .i_adr_done      (o_adr_done),
      .o_irq           (o_irq)
  );

  // Count persistent lines once, on the first subchannel's input
  always_comb begin
    persist_lines = '0;
    persist_lines[0] = persist_line;
  end

  // Lay out the records in subchannel order, the PHY interface's first
  always_comb begin
    for (int s = 0; s < NUM_SUBCH; s++) begin
      log_valid[2*s]   = subch_log_valid[s][0];
      log_valid[2*s+1] = subch_log_valid[s][1];
      log_rec[2*s]     = subch_log_rec[s][0];
      log_rec[2*s+1]   = subch_log_rec[s][1];
    end
  end

  // ADR drain
  qz_adr #(
      .NUM_SUBCH(NUM_SUBCH)
  ) u_adr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_adr_req    (adr_req),
      .i_enable     (enable),
      .i_cmd_sent   ((|o_phy_row_valid) || (|o_phy_col_valid)),
      .o_enable     (subch_enable),
      .o_stop_accept(adr_stop_accept),
      .i_fe_wr_idle (fe_wr_idle),
      .i_wq_empty   (wq_empty),
      .i_phy_idle   (phy_idle),
      .i_rec_idle   (rec_idle),
      .i_rh_idle    (rh_idle),
      .i_sr_done    (sr_done),
      .i_awake      (subch_awake),
      .o_drain      (adr_drain),
      .o_drain_idle (drain_idle),
      .o_adr_active (status.adr_active),
      .o_adr_done   (o_adr_done)
  );

  // Accept host requests only while every subchannel runs and no ADR is pending
  assign fe_accept = enable && (&subch_running) && !adr_stop_accept;

  assign status.running = &subch_running;
  assign status.init_done = i_phy_init_done;
  assign status.idle = fe_wr_idle && fe_rd_idle && (&subch_idle);
  assign status.adr_done = o_adr_done;

  // AXI front end
  qz_fe #(
      .NUM_SUBCH (NUM_SUBCH),
      .NUM_RANKS (NUM_RANKS),
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_fe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_accept      (fe_accept),
      .i_map_cfg     (map_cfg),
      .o_wr_idle     (fe_wr_idle),
      .o_rd_idle     (fe_rd_idle),
      .o_persist_line(persist_line),
      .i_axi_awvalid (i_axi_awvalid),
      .o_axi_awready (o_axi_awready),
      .i_axi_awid    (i_axi_awid),
      .i_axi_awaddr  (i_axi_awaddr),
      .i_axi_awlen   (i_axi_awlen),
      .i_axi_awsize  (i_axi_awsize),
      .i_axi_awburst (i_axi_awburst),
      .i_axi_awlock  (i_axi_awlock),
      .i_axi_awcache (i_axi_awcache),
      .i_axi_awprot  (i_axi_awprot),
      .i_axi_awqos   (i_axi_awqos),
      .i_axi_awuser  (i_axi_awuser),
      .i_axi_wvalid  (i_axi_wvalid),
      .o_axi_wready  (o_axi_wready),
      .i_axi_wdata   (i_axi_wdata),
      .i_axi_wstrb   (i_axi_wstrb),
      .i_axi_wlast   (i_axi_wlast),
      .o_axi_bvalid  (o_axi_bvalid),
      .i_axi_bready  (i_axi_bready),
      .o_axi_bid     (o_axi_bid),
      .o_axi_bresp   (o_axi_bresp),
      .i_axi_arvalid (i_axi_arvalid),
      .o_axi_arready (o_axi_arready),
      .i_axi_arid    (i_axi_arid),
      .i_axi_araddr  (i_axi_araddr),
      .i_axi_arlen   (i_axi_arlen),
      .i_axi_arsize  (i_axi_arsize),
      .i_axi_arburst (i_axi_arburst),
      .i_axi_arlock  (i_axi_arlock),
      .i_axi_arcache (i_axi_arcache),
      .i_axi_arprot  (i_axi_arprot),
      .i_axi_arqos   (i_axi_arqos),
      .o_axi_rvalid  (o_axi_rvalid),
      .i_axi_rready  (i_axi_rready),
      .o_axi_rid     (o_axi_rid),
      .o_axi_rdata   (o_axi_rdata),
      .o_axi_rresp   (o_axi_rresp),
      .o_axi_rlast   (o_axi_rlast),
      .o_axi_ruser   (o_axi_ruser),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (wr_ready),
      .o_wr_line     (wr_line),
      .o_rd_valid    (rd_valid),
      .i_rd_ready    (rd_ready),
      .o_rd_line     (rd_line),
      .i_ret_valid   (ret_valid),
      .i_ret         (ret)
  );

  // Subchannels
  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_subch
    qz_subch #(
        .NUM_SUBCH(NUM_SUBCH),
        .NUM_RANKS(NUM_RANKS)
    ) u_subch (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_timing          (timing),
        .i_sched_cfg       (sched_cfg),
        .i_enable          (subch_enable),
        .i_start_mode      (start_mode),
        .i_awake_ranks     (awake_ranks[subch]),
        .i_phy_init_done   (i_phy_init_done),
        .i_dev_mark        (dev_mark[subch]),
        .i_rh_cfg          (rh_cfg),
        .i_pd_idle         (pd_idle),
        .i_scrub_interval  (scrub_interval),
        .i_capacity_mib    (map_cfg.capacity_mib),
        .i_drain           (adr_drain),
        .i_drain_idle      (drain_idle[subch]),
        .i_adr_hold        (adr_stop_accept),
        .o_sr_done         (sr_done[subch]),
        .o_awake           (subch_awake[subch]),
        .o_wq_empty        (wq_empty[subch]),
        .o_phy_idle        (phy_idle[subch]),
        .o_rec_idle        (rec_idle[subch]),
        .o_rh_idle         (rh_idle[subch]),
        .o_running         (subch_running[subch]),
        .o_idle            (subch_idle[subch]),
        .o_isolating       (subch_isolating[subch]),
        .o_rh_sweep        (subch_rh_sweep[subch]),
        .o_power_state     (power_state[subch]),
        .o_mark_set        (mark_set[subch]),
        .o_events          (events[subch]),
        .o_log_valid       (subch_log_valid[subch]),
        .o_log_rec         (subch_log_rec[subch]),
        .o_log_lost        (log_merge_lost[subch]),
        .i_wr_valid        (wr_valid[subch]),
        .o_wr_ready        (wr_ready[subch]),
        .i_wr_line         (wr_line[subch]),
        .i_rd_valid        (rd_valid[subch]),
        .o_rd_ready        (rd_ready[subch]),
        .i_rd_line         (rd_line[subch]),
        .o_ret_valid       (ret_valid[subch]),
        .o_ret             (ret[subch]),
        .o_phy_row_valid   (o_phy_row_valid[subch]),
        .o_phy_row_cmd     (o_phy_row_cmd[subch]),
        .o_phy_row_rank    (o_phy_row_rank[subch]),
        .o_phy_row_bg      (o_phy_row_bg[subch]),
        .o_phy_row_bank    (o_phy_row_bank[subch]),
        .o_phy_row_row     (o_phy_row_row[subch]),
        .o_phy_col_valid   (o_phy_col_valid[subch]),
        .o_phy_col_wr      (o_phy_col_wr[subch]),
        .o_phy_col_ap      (o_phy_col_ap[subch]),
        .o_phy_col_rank    (o_phy_col_rank[subch]),
        .o_phy_col_bg      (o_phy_col_bg[subch]),
        .o_phy_col_bank    (o_phy_col_bank[subch]),
        .o_phy_col_col     (o_phy_col_col[subch]),
        .o_phy_wrdata_valid(o_phy_wrdata_valid[subch]),
        .o_phy_wrdata      (o_phy_wrdata[subch]),
        .i_phy_rddata_valid(i_phy_rddata_valid[subch]),
        .i_phy_rddata      (i_phy_rddata[subch])
    );
  end

`ifndef SYNTHESIS
  // Count accepted write bursts against those whose last line has left the
  // front end, and WRs on the PHY ports against their data cycles
  logic [31:0] aw_taken_r;
  logic [31:0] aw_passed_r;
  logic [31:0] ar_taken_r;
  logic [31:0] r_last_r;
  logic [NUM_SUBCH-1:0][31:0] wr_sent_r;
  logic [NUM_SUBCH-1:0][31:0] wr_data_r;
  logic fe_write_pending;
  logic [NUM_SUBCH-1:0] write_pending;
  logic [NUM_SUBCH-1:0] iso_pending;
  logic [NUM_SUBCH-1:0] mitig_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_taken_r  <= '0;
      aw_passed_r <= '0;
      ar_taken_r  <= '0;
      r_last_r    <= '0;
      wr_sent_r   <= '0;
      wr_data_r   <= '0;
    end else begin
      aw_taken_r  <= aw_taken_r + 32'(i_axi_awvalid && o_axi_awready);
      aw_passed_r <= aw_passed_r + 32'(u_fe.u_wr.tok_pop && u_fe.u_wr.tok_head.last);
      ar_taken_r  <= ar_taken_r + 32'(i_axi_arvalid && o_axi_arready);
      r_last_r    <= r_last_r + 32'(o_axi_rvalid && i_axi_rready && o_axi_rlast);
      for (int s = 0; s < NUM_SUBCH; s++) begin
        wr_sent_r[s] <= wr_sent_r[s] + 32'(o_phy_col_valid[s] && o_phy_col_wr[s]);
        wr_data_r[s] <= wr_data_r[s] + 32'(o_phy_wrdata_valid[s]);
      end
    end
  end

  // A write not yet split into lines may go to any subchannel
  assign fe_write_pending = aw_taken_r != aw_passed_r;

  // Work of each subchannel, seen in the state of the units that hold it: a
  // line offered by the front end, a write-queue entry, a WR taken or on the
  // port with its data still due, a queued or running isolation or one still
  // in a queue's request register, and a held bank, a tracker request or a sweep
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_work
    assign write_pending[s] = fe_write_pending || wr_valid[s] ||
        g_subch[s].u_subch.u_wq.valid_r != '0 ||
        (g_subch[s].u_subch.col_issue.valid && g_subch[s].u_subch.col_issue.cmd == COL_WR) ||
        (o_phy_col_valid[s] && o_phy_col_wr[s]) || 2 * wr_sent_r[s] != wr_data_r[s];
    assign iso_pending[s] = subch_isolating[s] || g_subch[s].u_subch.host_iso_valid ||
        g_subch[s].u_subch.rmw_iso_valid || (g_subch[s].u_subch.scrub_iso_valid && !adr_drain);
    assign mitig_pending[s] = subch_rh_sweep[s] || g_subch[s].u_subch.rh_row.valid ||
        g_subch[s].u_subch.rh_act_block != '0;

    a_drain_idle_without_work :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $rose(
        drain_idle[s]
    ) |-> !write_pending[s] && !iso_pending[s] && !mitig_pending[s])
    else
      $error(
          "drain-idle of subchannel %0d rose with work left: write %0b, isolation %0b, mitigation %0b",
          s,
          write_pending[s],
          iso_pending[s],
          mitig_pending[s]
      );
  end

  // ADR done after a drain means every rank sleeps and no work is left
  a_done_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adr_done && adr_drain |-> write_pending == '0 && iso_pending == '0 && mitig_pending == '0)
  else $error("ADR done with work left in a subchannel");

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_done_check
    a_done_ranks_asleep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adr_done && adr_drain |-> power_state[s].self_refresh[NUM_RANKS-1:0] == '1)
    else $error("ADR done with a rank of subchannel %0d out of self-refresh", s);

    // No command is on its way to a rank while done is high
    a_done_phy_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adr_done && adr_drain |-> !o_phy_row_valid[s] && !o_phy_col_valid[s])
    else $error("ADR done with a command on the PHY port of subchannel %0d", s);

    // A request is accepted only once every rank has left self-refresh
    a_accept_awake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awready || o_axi_arready |-> power_state[s].self_refresh[NUM_RANKS-1:0] == '0)
    else $error("AXI ready with a rank of subchannel %0d in self-refresh", s);
  end

  // No burst enters the front end while acceptance is off or in ADR
  a_no_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(enable && (&subch_running)) || adr_req
    |=> u_fe.u_wr.u_aw_fifo.count_r <= $past(
      u_fe.u_wr.u_aw_fifo.count_r
  ) && u_fe.u_rd.u_ar_fifo.count_r <= $past(
      u_fe.u_rd.u_ar_fifo.count_r
  ))
  else $error("AW or AR accepted while the controller does not accept requests");

  // Idle status only when every accepted read has been answered and no host
  // write is left in the front end, a write queue or on its way to the PHY
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_idle_check
    a_idle_nothing_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status.idle |-> ar_taken_r == r_last_r && !fe_write_pending && !wr_valid[s] &&
        g_subch[s].u_subch.u_wq.valid_r == '0 && 2 * wr_sent_r[s] == wr_data_r[s])
    else $error("idle status with a read or a write of subchannel %0d in flight", s);
  end
`endif

endmodule
