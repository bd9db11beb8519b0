// APB registers

module qz_regs
  import qz_pkg::*;
#(
    parameter int NUM_SUBCH = 2,
    parameter int NUM_RANKS = 2,
    parameter int AXI_DATA_W = 512,
    parameter int AXI_ID_W = 6,
    localparam int LOG_INPUTS = 2 * NUM_SUBCH,
    localparam int LOG_MERGE_LOST_W = 2
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    // APB
    input  logic                                                       i_apb_psel,
    input  logic                                                       i_apb_penable,
    input  logic                                                       i_apb_pwrite,
    input  logic          [      APB_ADDR_W-1:0]                       i_apb_paddr,
    input  logic          [      APB_DATA_W-1:0]                       i_apb_pwdata,
    output logic                                                       o_apb_pready,
    output logic          [      APB_DATA_W-1:0]                       o_apb_prdata,
    output logic                                                       o_apb_pslverr,
    // Settings
    output timing_t                                                    o_timing,
    output sched_cfg_t                                                 o_sched_cfg,
    output map_cfg_t                                                   o_map_cfg,
    output logic                                                       o_enable,
    output start_mode_e                                                o_start_mode,
    output logic          [       NUM_SUBCH-1:0][       NUM_RANKS-1:0] o_awake_ranks,
    output dev_mark_t     [       NUM_SUBCH-1:0][       NUM_RANKS-1:0] o_dev_mark,
    output logic          [       PD_IDLE_W-1:0]                       o_pd_idle,
    output logic          [SCRUB_INTERVAL_W-1:0]                       o_scrub_interval,
    output rh_cfg_t                                                    o_rh_cfg,
    output logic                                                       o_irq,
    // Status and events
    input  status_t                                                    i_status,
    input  logic                                                       i_isolating,
    input  logic                                                       i_rh_sweep,
    input  power_state_t  [       NUM_SUBCH-1:0]                       i_power_state,
    input  mark_set_t     [       NUM_SUBCH-1:0]                       i_mark_set,
    input  subch_events_t [       NUM_SUBCH-1:0]                       i_events,
    // Two records per subchannel, the PHY interface's first
    input  logic          [      LOG_INPUTS-1:0]                       i_log_valid,
    input  log_rec_t      [      LOG_INPUTS-1:0]                       i_log_rec,
    input  logic          [       NUM_SUBCH-1:0][LOG_MERGE_LOST_W-1:0] i_log_merge_lost,
    input  logic          [       NUM_SUBCH-1:0]                       i_persist_line,
    input  logic                                                       i_adr_done
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_MAP = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CAPACITY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PERSIST_BASE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_PERSIST_LIMIT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_REF = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED_WM = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED_CAP = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_PD_IDLE = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RH_THRESHOLD = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_RH_WINDOW = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_PERSIST_COUNT = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_T_FIRST = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_T_REFI = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_T_PD = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_MARK = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_POP = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA0 = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA1 = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] REG_CE_COUNT = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] REG_UE_COUNT = 12'h0F0;
  localparam logic [APB_ADDR_W-1:0] REG_RH_REMAP = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_ISO_COUNT = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_COUNT = 12'h188;
  localparam logic [APB_ADDR_W-1:0] REG_RH_MITIG_COUNT = 12'h190;
  localparam logic [APB_ADDR_W-1:0] REG_RH_SWEEP_COUNT = 12'h198;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h515A_0001;
  localparam int MAX_MARKS = MAX_SUBCH * MAX_RANKS;
  localparam int MARK_BYTE_W = 8;
  localparam int CTRL_AWAKE_LSB = 4;
  localparam int STATUS_ISOLATING = 5;
  localparam int STATUS_RH_SWEEP = 6;
  localparam int STATUS_DEGRADED_LSB = 8;
  localparam int STATUS_POWER_DOWN_LSB = 12;
  localparam int STATUS_SELF_REFRESH_LSB = 16;
  localparam int INT_W = 7;
  localparam int NUM_T8 = 24;
  localparam int T_INDEX_W = 5;

  // Interrupt bits
  localparam int INT_CE = 0;
  localparam int INT_UE = 1;
  localparam int INT_DEGRADED = 2;
  localparam int INT_LOG_OVERFLOW = 3;
  localparam int INT_ADR_DONE = 4;
  localparam int INT_ISOLATION = 5;
  localparam int INT_RH_SWEEP = 6;

  // Index of each 8-bit timing register, in address order
  localparam int T_RCD = 0;
  localparam int T_RP = 1;
  localparam int T_RAS = 2;
  localparam int T_RC = 3;
  localparam int T_RTP = 4;
  localparam int T_WR = 5;
  localparam int T_RRD_S = 6;
  localparam int T_RRD_L = 7;
  localparam int T_FAW = 8;
  localparam int T_CCD_S = 9;
  localparam int T_CCD_L = 10;
  localparam int T_CCD_L_WR = 11;
  localparam int T_WTR_S = 12;
  localparam int T_WTR_L = 13;
  localparam int T_RTW = 14;
  localparam int T_RTRS = 15;
  localparam int T_RFC = 16;
  localparam int T_RFCSB = 17;
  localparam int T_REFSBRD = 18;
  localparam int T_XP = 19;
  localparam int T_XS = 20;
  localparam int T_CKSRE = 21;
  localparam int T_CPDED = 22;
  localparam int T_WL = 23;

  // Reference timing set
  localparam logic [TIMING_W-1:0] T_RESET[NUM_T8] = '{
      8'd5,
      8'd6,
      8'd11,
      8'd16,
      8'd4,
      8'd18,
      8'd2,
      8'd2,
      8'd8,
      8'd2,
      8'd2,
      8'd8,
      8'd8,
      8'd11,
      8'd3,
      8'd3,
      8'd95,
      8'd42,
      8'd10,
      8'd3,
      8'd98,
      8'd5,
      8'd2,
      8'd5
  };
  localparam logic [REFI_W-1:0] T_REFI_RESET = 16'd1248;
  localparam logic [TIMING_W-1:0] T_PD_RESET = 8'd3;

  // Other reset values
  localparam logic [CAPACITY_UNIT_W-1:0] CAPACITY_MAX = CAPACITY_UNIT_W'(NUM_SUBCH * NUM_RANKS * 8192);
  localparam logic [POSTPONE_W-1:0] REF_POSTPONE_RESET = 4'd4;
  localparam logic [POSTPONE_W-1:0] REF_PULLIN_RESET = 4'd4;
  localparam logic [QUEUE_CNT_W-1:0] WM_HIGH_RESET = 7'd48;
  localparam logic [QUEUE_CNT_W-1:0] WM_LOW_RESET = 7'd16;
  localparam logic [CAP_W-1:0] STARVE_CAP_RESET = 16'd256;
  localparam logic [CAP_W-1:0] WRITE_AGE_CAP_RESET = 16'd1024;
  localparam logic [RH_THRESHOLD_W-1:0] RH_THRESHOLD_RESET = 16'd4096;
  localparam logic [RH_WINDOW_W-1:0] RH_WINDOW_RESET = 32'h009C_4000;

  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    8'd0, 8'(AXI_ID_W), 8'(AXI_DATA_W / 8), 4'(NUM_RANKS), 4'(NUM_SUBCH)
  };

  // Register state
  logic                                                    live_r;
  logic        [      APB_DATA_W-1:0]                      prdata_r;
  logic        [      APB_DATA_W-1:0]                      prdata_nxt;
  logic                                                    pslverr_r;
  logic                                                    pslverr_nxt;
  logic                                                    enable_req_r;
  logic                                                    enable_req_nxt;
  logic                                                    timings_ok_r;
  logic                                                    refused;
  logic        [                 1:0]                      log_read_r;
  logic        [                 1:0]                      log_read_nxt;
  logic                                                    enable_r;
  logic                                                    ctrl_start_mode_r;
  start_mode_e                                             start_mode_r;
  logic        [       MAX_MARKS-1:0]                      ctrl_awake_r;
  logic        [       MAX_MARKS-1:0]                      awake_r;
  logic                                                    bg_hash_r;
  logic        [ CAPACITY_UNIT_W-1:0]                      capacity_r;
  logic        [     AXI_ADDR_W-13:0]                      persist_base_r;
  logic        [     AXI_ADDR_W-13:0]                      persist_limit_r;
  logic                                                    ref_samebank_r;
  logic        [      POSTPONE_W-1:0]                      ref_postpone_r;
  logic        [      POSTPONE_W-1:0]                      ref_pullin_r;
  logic        [     QUEUE_CNT_W-1:0]                      wm_high_r;
  logic        [     QUEUE_CNT_W-1:0]                      wm_low_r;
  logic        [           CAP_W-1:0]                      starve_cap_r;
  logic        [           CAP_W-1:0]                      write_age_cap_r;
  logic        [       PD_IDLE_W-1:0]                      pd_idle_r;
  logic        [SCRUB_INTERVAL_W-1:0]                      scrub_interval_r;
  logic        [  RH_THRESHOLD_W-1:0]                      rh_threshold_r;
  logic        [     RH_WINDOW_W-1:0]                      rh_window_r;
  logic        [                31:0]                      persist_count_r;
  logic        [        TIMING_W-1:0]                      t_r               [NUM_T8];
  logic        [          REFI_W-1:0]                      t_refi_r;
  logic        [        TIMING_W-1:0]                      t_pd_r;
  dev_mark_t   [       MAX_MARKS-1:0]                      mark_r;
  dev_mark_t   [       MAX_MARKS-1:0]                      mark_nxt;
  logic        [           INT_W-1:0]                      int_status_r;
  logic        [           INT_W-1:0]                      int_status_nxt;
  logic        [           INT_W-1:0]                      int_enable_r;
  logic                                                    adr_done_r;
  logic        [RH_REMAP_ENTRIES-1:0]                      remap_valid_r;
  logic        [RH_REMAP_ENTRIES-1:0][    ROW_W-1:0]       remap_logical_r;
  logic        [RH_REMAP_ENTRIES-1:0][    ROW_W-1:0]       remap_physical_r;

  // Access decode
  logic                                                    setup;
  logic                                                    wr_commit;
  logic        [      APB_ADDR_W-1:0]                      addr;
  logic        [      APB_DATA_W-1:0]                      wdata;
  logic                                                    addr_hit;
  logic                                                    addr_locked;
  logic                                                    mark_bad;
  logic        [      APB_DATA_W-1:0]                      rd_value;
  logic        [       T_INDEX_W-1:0]                      t_index;
  logic        [       MAX_MARKS-1:0]                      mark_built;
  logic        [       MAX_MARKS-1:0][         31:0]       ce_count_flat;
  logic        [       MAX_MARKS-1:0][         31:0]       ue_count_flat;
  logic        [       MAX_MARKS-1:0]                      degraded;
  logic        [       MAX_MARKS-1:0]                      power_down;
  logic        [       MAX_MARKS-1:0]                      self_refresh;
  logic                                                    mark_rise;

  // Error log
  logic                                                    log_pop;
  logic                                                    log_pop_r;
  logic        [                 4:0]                      log_count;
  logic        [                 7:0]                      log_lost;
  logic        [                31:0]                      log_head_data0;
  logic        [                31:0]                      log_head_data1;
  logic        [       NUM_SUBCH-1:0][NUM_RANKS-1:0][31:0] ce_count;
  logic        [       NUM_SUBCH-1:0][NUM_RANKS-1:0][31:0] ue_count;
  logic                                                    ce_event;
  logic                                                    ue_event;
  logic                                                    overflow_event;
  logic                                                    isolation_event;
  logic                                                    sweep_event;

  // Event counters
  logic        [       MAX_SUBCH-1:0][         31:0]       iso_count;
  logic        [       MAX_SUBCH-1:0][         31:0]       scrub_count;
  logic        [       MAX_SUBCH-1:0][         31:0]       rh_mitig_count;
  logic        [                31:0]                      rh_sweep_count;

  assign addr = {i_apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign wdata = i_apb_pwdata;
  // Take a setup phase also in the first cycle after reset
  assign setup = i_apb_psel && !i_apb_penable;

  // Commit a write at the end of its access phase unless it was refused
  assign wr_commit = live_r && i_apb_psel && i_apb_penable && i_apb_pwrite && !refused;

  // Spread the per-rank views over the four byte positions
  always_comb begin
    ce_count_flat = '0;
    ue_count_flat = '0;
    mark_built    = '0;
    power_down    = '0;
    self_refresh  = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        mark_built[2*s+r]    = 1'b1;
        ce_count_flat[2*s+r] = ce_count[s][r];
        ue_count_flat[2*s+r] = ue_count[s][r];
        power_down[2*s+r]    = i_power_state[s].power_down[r];
        self_refresh[2*s+r]  = i_power_state[s].self_refresh[r];
      end
    end
    for (int m = 0; m < MAX_MARKS; m++) begin
      degraded[m] = mark_r[m].valid;
    end
  end

  // Decode the address and form the read value
  always_comb begin
    rd_value    = '0;
    addr_hit    = 1'b1;
    addr_locked = 1'b0;
    t_index     = T_INDEX_W'((addr - REG_T_FIRST) >> 2);
    if (addr >= REG_T_FIRST && addr < REG_T_REFI) begin
      addr_locked = 1'b1;
      for (int t = 0; t < NUM_T8; t++) begin
        if (t_index == T_INDEX_W'(t)) begin
          rd_value[TIMING_W-1:0] = t_r[t];
        end
      end
    end else if (addr >= REG_CE_COUNT && addr < REG_UE_COUNT) begin
      rd_value = ce_count_flat[addr[3:2]];
    end else if (addr >= REG_UE_COUNT && addr < REG_RH_REMAP) begin
      rd_value = ue_count_flat[addr[3:2]];
    end else if (addr >= REG_ISO_COUNT && addr < REG_SCRUB_COUNT) begin
      rd_value = iso_count[addr[2]];
    end else if (addr >= REG_SCRUB_COUNT && addr < REG_RH_MITIG_COUNT) begin
      rd_value = scrub_count[addr[2]];
    end else if (addr >= REG_RH_MITIG_COUNT && addr < REG_RH_SWEEP_COUNT) begin
      rd_value = rh_mitig_count[addr[2]];
    end else if (addr >= REG_RH_REMAP && addr < REG_RH_REMAP + 12'h080) begin
      addr_locked = 1'b1;
      if (addr[2]) begin
        rd_value[ROW_W-1:0] = remap_physical_r[addr[6:3]];
      end else begin
        rd_value[31] = remap_valid_r[addr[6:3]];
        rd_value[ROW_W-1:0] = remap_logical_r[addr[6:3]];
      end
    end else begin
      case (addr)
        REG_ID: rd_value = ID_VALUE;
        REG_BUILD: rd_value = BUILD_VALUE;
        REG_CTRL: begin
          rd_value[1:0] = {ctrl_start_mode_r, enable_r};
          rd_value[CTRL_AWAKE_LSB+:MAX_MARKS] = ctrl_awake_r;
        end
        REG_STATUS: begin
          rd_value[0] = i_status.running;
          rd_value[1] = i_status.init_done;
          rd_value[2] = i_status.idle;
          rd_value[3] = i_status.adr_active;
          rd_value[4] = i_status.adr_done;
          rd_value[STATUS_ISOLATING] = i_isolating;
          rd_value[STATUS_RH_SWEEP] = i_rh_sweep;
          rd_value[STATUS_DEGRADED_LSB+:MAX_MARKS] = degraded;
          rd_value[STATUS_POWER_DOWN_LSB+:MAX_MARKS] = power_down;
          rd_value[STATUS_SELF_REFRESH_LSB+:MAX_MARKS] = self_refresh;
        end
        REG_MAP: begin
          addr_locked = 1'b1;
          rd_value[0] = bg_hash_r;
        end
        REG_CAPACITY: begin
          addr_locked = 1'b1;
          rd_value[CAPACITY_UNIT_W-1:0] = capacity_r;
        end
        REG_PERSIST_BASE: begin
          addr_locked = 1'b1;
          rd_value[AXI_ADDR_W-13:0] = persist_base_r;
        end
        REG_PERSIST_LIMIT: begin
          addr_locked = 1'b1;
          rd_value[AXI_ADDR_W-13:0] = persist_limit_r;
        end
        REG_REF: begin
          addr_locked = 1'b1;
          rd_value[0] = ref_samebank_r;
          rd_value[7:4] = ref_postpone_r;
          rd_value[11:8] = ref_pullin_r;
        end
        REG_SCHED_WM: begin
          addr_locked = 1'b1;
          rd_value[6:0] = wm_high_r;
          rd_value[14:8] = wm_low_r;
        end
        REG_SCHED_CAP: begin
          addr_locked = 1'b1;
          rd_value = {write_age_cap_r, starve_cap_r};
        end
        REG_PD_IDLE: begin
          addr_locked = 1'b1;
          rd_value[PD_IDLE_W-1:0] = pd_idle_r;
        end
        REG_SCRUB_INTERVAL: begin
          addr_locked = 1'b1;
          rd_value = scrub_interval_r;
        end
        REG_RH_THRESHOLD: begin
          addr_locked = 1'b1;
          rd_value[RH_THRESHOLD_W-1:0] = rh_threshold_r;
        end
        REG_RH_WINDOW: begin
          addr_locked = 1'b1;
          rd_value = rh_window_r;
        end
        REG_PERSIST_COUNT: rd_value = persist_count_r;
        REG_T_REFI: begin
          addr_locked = 1'b1;
          rd_value[REFI_W-1:0] = t_refi_r;
        end
        REG_T_PD: begin
          addr_locked = 1'b1;
          rd_value[TIMING_W-1:0] = t_pd_r;
        end
        REG_DEV_MARK: begin
          for (int m = 0; m < MAX_MARKS; m++) begin
            rd_value[m*MARK_BYTE_W+:4] = mark_r[m];
          end
        end
        REG_INT_STATUS: rd_value[INT_W-1:0] = int_status_r;
        REG_INT_ENABLE: rd_value[INT_W-1:0] = int_enable_r;
        REG_LOG_STATUS: begin
          rd_value[4:0]   = log_count;
          rd_value[23:16] = log_lost;
        end
        REG_LOG_POP: rd_value = '0;
        REG_LOG_DATA0, REG_LOG_DATA1: ;
        REG_RH_SWEEP_COUNT: rd_value = rh_sweep_count;
        default: addr_hit = 1'b0;
      endcase
    end
  end

  // Refuse a mark of a device that does not exist
  always_comb begin
    mark_bad = 1'b0;
    for (int m = 0; m < MAX_MARKS; m++) begin
      if (mark_built[m] && wdata[m*MARK_BYTE_W+3] &&
          32'(wdata[m*MARK_BYTE_W+:DEVICE_W]) >= NUM_DEVICES) begin
        mark_bad = 1'b1;
      end
    end
  end

  // Sample read data and the error in the setup phase. The log data is
  // selected in the access phase instead, from a decode registered here, so
  // that the address never reaches the log entries in one cycle.
  always_comb begin
    prdata_nxt   = prdata_r;
    pslverr_nxt  = pslverr_r;
    log_read_nxt = log_read_r;
    if (setup) begin
      prdata_nxt = (addr_hit && !i_apb_pwrite) ? rd_value : '0;
      log_read_nxt = {
        !i_apb_pwrite && addr == REG_LOG_DATA1, !i_apb_pwrite && addr == REG_LOG_DATA0
      };
      pslverr_nxt = !addr_hit ||
          (i_apb_pwrite && addr_locked && enable_r) ||
          (i_apb_pwrite && addr == REG_DEV_MARK && mark_bad);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r    <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      live_r    <= 1'b1;
      prdata_r  <= prdata_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  // Mark in the setup phase a write that sets CTRL.ENABLE
  assign enable_req_nxt = setup ? (i_apb_pwrite && (addr == REG_CTRL) && wdata[0] && !enable_r) :
      enable_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_req_r <= 1'b0;
    end else begin
      enable_req_r <= enable_req_nxt;
    end
  end

  // Compare the write timings with the write latency
  // A write that sets CTRL.ENABLE is refused while T_WTR_S, T_WTR_L or T_WR
  // ends before the JEDEC minimum after the write burst. The compare is a
  // register, so it lags the timing registers by a cycle. It is read in the
  // access phase, a cycle after a setup phase that can directly follow the
  // commit of a timing write, so it always holds the values being enabled.
  logic [TIMING_W:0] write_latency;

  assign write_latency = (TIMING_W + 1)'(t_r[T_WL]);

  always_ff @(posedge i_clk) begin
    timings_ok_r <= ((TIMING_W + 1)'(t_r[T_WTR_S]) >= write_latency + 3) &&
        ((TIMING_W + 1)'(t_r[T_WTR_L]) >= write_latency + 6) &&
        ((TIMING_W + 1)'(t_r[T_WR]) >= write_latency + 13);
  end

  assign refused = pslverr_r || (enable_req_r && !timings_ok_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_read_r <= '0;
    end else begin
      log_read_r <= log_read_nxt;
    end
  end

  assign o_apb_pready = live_r;
  assign o_apb_prdata  = prdata_r | (log_read_r[0] ? log_head_data0 : '0) |
      (log_read_r[1] ? log_head_data1 : '0);
  assign o_apb_pslverr = refused;

  // Control and configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r          <= 1'b0;
      ctrl_start_mode_r <= 1'b0;
      start_mode_r      <= START_INIT;
      ctrl_awake_r      <= '0;
      awake_r           <= '0;
      bg_hash_r         <= 1'b0;
      capacity_r        <= CAPACITY_MAX;
      persist_base_r    <= '0;
      persist_limit_r   <= '0;
      ref_samebank_r    <= 1'b0;
      ref_postpone_r    <= REF_POSTPONE_RESET;
      ref_pullin_r      <= REF_PULLIN_RESET;
      wm_high_r         <= WM_HIGH_RESET;
      wm_low_r          <= WM_LOW_RESET;
      starve_cap_r      <= STARVE_CAP_RESET;
      write_age_cap_r   <= WRITE_AGE_CAP_RESET;
      pd_idle_r         <= '0;
      scrub_interval_r  <= '0;
      rh_threshold_r    <= RH_THRESHOLD_RESET;
      rh_window_r       <= RH_WINDOW_RESET;
      int_enable_r      <= '0;
    end else if (wr_commit) begin
      case (addr)
        REG_CTRL: begin
          enable_r          <= wdata[0];
          ctrl_start_mode_r <= wdata[1];
          ctrl_awake_r      <= wdata[CTRL_AWAKE_LSB+:MAX_MARKS] & mark_built;
          if (!enable_r && wdata[0]) begin
            start_mode_r <= start_mode_e'(wdata[1]);
            awake_r      <= wdata[CTRL_AWAKE_LSB+:MAX_MARKS] & mark_built;
          end
        end
        REG_MAP: bg_hash_r <= wdata[0];
        REG_CAPACITY: capacity_r <= wdata[CAPACITY_UNIT_W-1:0];
        REG_PERSIST_BASE: persist_base_r <= wdata[AXI_ADDR_W-13:0];
        REG_PERSIST_LIMIT: persist_limit_r <= wdata[AXI_ADDR_W-13:0];
        REG_REF: begin
          ref_samebank_r <= wdata[0];
          ref_postpone_r <= wdata[7:4];
          ref_pullin_r   <= wdata[11:8];
        end
        REG_SCHED_WM: begin
          wm_high_r <= wdata[6:0];
          wm_low_r  <= wdata[14:8];
        end
        REG_SCHED_CAP: begin
          starve_cap_r    <= wdata[15:0];
          write_age_cap_r <= wdata[31:16];
        end
        REG_PD_IDLE: pd_idle_r <= wdata[PD_IDLE_W-1:0];
        REG_SCRUB_INTERVAL: scrub_interval_r <= wdata;
        REG_RH_THRESHOLD: rh_threshold_r <= wdata[RH_THRESHOLD_W-1:0];
        REG_RH_WINDOW: rh_window_r <= wdata;
        REG_INT_ENABLE: int_enable_r <= wdata[INT_W-1:0];
        default: ;
      endcase
    end
  end

  // Timing registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_T8; t++) begin
        t_r[t] <= T_RESET[t];
      end
      t_refi_r <= T_REFI_RESET;
      t_pd_r   <= T_PD_RESET;
    end else if (wr_commit) begin
      for (int t = 0; t < NUM_T8; t++) begin
        if (addr == REG_T_FIRST + APB_ADDR_W'(4 * t)) begin
          t_r[t] <= wdata[TIMING_W-1:0];
        end
      end
      if (addr == REG_T_REFI) begin
        t_refi_r <= wdata[REFI_W-1:0];
      end
      if (addr == REG_T_PD) begin
        t_pd_r <= wdata[TIMING_W-1:0];
      end
    end
  end

  // Remap table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remap_valid_r    <= '0;
      remap_logical_r  <= '0;
      remap_physical_r <= '0;
    end else if (wr_commit) begin
      for (int e = 0; e < RH_REMAP_ENTRIES; e++) begin
        if (addr == REG_RH_REMAP + APB_ADDR_W'(8 * e)) begin
          remap_valid_r[e]   <= wdata[31];
          remap_logical_r[e] <= wdata[ROW_W-1:0];
        end
        if (addr == REG_RH_REMAP + APB_ADDR_W'(8 * e + 4)) begin
          remap_physical_r[e] <= wdata[ROW_W-1:0];
        end
      end
    end
  end

  // Device marks; positions of ranks that are not built stay clear
  always_comb begin
    mark_nxt  = mark_r;
    mark_rise = 1'b0;
    if (wr_commit && addr == REG_DEV_MARK) begin
      for (int m = 0; m < MAX_MARKS; m++) begin
        mark_nxt[m] = mark_built[m] ? dev_mark_t'(wdata[m*MARK_BYTE_W+:4]) : '0;
      end
    end

    // Let a mark of the recovery engine win over a write to its byte
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (i_mark_set[s].valid && 32'(i_mark_set[s].rank) == r) begin
          mark_nxt[2*s+r] = '{valid: 1'b1, device: i_mark_set[s].device};
        end
      end
    end

    for (int m = 0; m < MAX_MARKS; m++) begin
      if (mark_nxt[m].valid && !mark_r[m].valid) begin
        mark_rise = 1'b1;
      end
    end
  end

  // Interrupt status: an event in the cycle of a clear stays set
  always_comb begin
    int_status_nxt = int_status_r;
    if (wr_commit && addr == REG_INT_STATUS) begin
      int_status_nxt = int_status_r & ~wdata[INT_W-1:0];
    end
    int_status_nxt[INT_CE]           = int_status_nxt[INT_CE] | ce_event;
    int_status_nxt[INT_UE]           = int_status_nxt[INT_UE] | ue_event;
    int_status_nxt[INT_DEGRADED]     = int_status_nxt[INT_DEGRADED] | mark_rise;
    int_status_nxt[INT_LOG_OVERFLOW] = int_status_nxt[INT_LOG_OVERFLOW] | overflow_event;
    int_status_nxt[INT_ADR_DONE]     = int_status_nxt[INT_ADR_DONE] | (i_adr_done && !adr_done_r);
    int_status_nxt[INT_ISOLATION]    = int_status_nxt[INT_ISOLATION] | isolation_event;
    int_status_nxt[INT_RH_SWEEP]     = int_status_nxt[INT_RH_SWEEP] | sweep_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r          <= '0;
      int_status_r    <= '0;
      adr_done_r      <= 1'b0;
      persist_count_r <= '0;
    end else begin
      mark_r          <= mark_nxt;
      int_status_r    <= int_status_nxt;
      adr_done_r      <= i_adr_done;
      persist_count_r <= persist_count_r + 32'($countones(i_persist_line));
    end
  end

  // Error log
  // Decode a LOG_POP write in its setup phase and pop in the access phase
  // that always follows, so that no APB port reaches the log pointers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_pop_r <= 1'b0;
    end else begin
      log_pop_r <= setup && i_apb_pwrite && addr == REG_LOG_POP;
    end
  end

  assign log_pop = log_pop_r;

  qz_regs_log #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS),
      .LOST_IN_W(LOG_MERGE_LOST_W)
  ) u_log (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_log_valid      (i_log_valid),
      .i_log_rec        (i_log_rec),
      .i_merge_lost     (i_log_merge_lost),
      .i_pop            (log_pop),
      .o_count          (log_count),
      .o_lost           (log_lost),
      .o_head_data0     (log_head_data0),
      .o_head_data1     (log_head_data1),
      .o_ce_count       (ce_count),
      .o_ue_count       (ue_count),
      .o_ce_event       (ce_event),
      .o_ue_event       (ue_event),
      .o_overflow_event (overflow_event),
      .o_isolation_event(isolation_event),
      .o_sweep_event    (sweep_event)
  );

  // Event counters
  qz_regs_count #(
      .NUM_SUBCH(NUM_SUBCH)
  ) u_count (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_events        (i_events),
      .o_iso_count     (iso_count),
      .o_scrub_count   (scrub_count),
      .o_rh_mitig_count(rh_mitig_count),
      .o_rh_sweep_count(rh_sweep_count)
  );

  // Drive the settings
  always_comb begin
    o_timing.rcd              = t_r[T_RCD];
    o_timing.rp               = t_r[T_RP];
    o_timing.ras              = t_r[T_RAS];
    o_timing.rc               = t_r[T_RC];
    o_timing.rtp              = t_r[T_RTP];
    o_timing.wr               = t_r[T_WR];
    o_timing.rrd_s            = t_r[T_RRD_S];
    o_timing.rrd_l            = t_r[T_RRD_L];
    o_timing.faw              = t_r[T_FAW];
    o_timing.ccd_s            = t_r[T_CCD_S];
    o_timing.ccd_l            = t_r[T_CCD_L];
    o_timing.ccd_l_wr         = t_r[T_CCD_L_WR];
    o_timing.wtr_s            = t_r[T_WTR_S];
    o_timing.wtr_l            = t_r[T_WTR_L];
    o_timing.rtw              = t_r[T_RTW];
    o_timing.rtrs             = t_r[T_RTRS];
    o_timing.rfc              = t_r[T_RFC];
    o_timing.rfcsb            = t_r[T_RFCSB];
    o_timing.refsbrd          = t_r[T_REFSBRD];
    o_timing.xp               = t_r[T_XP];
    o_timing.xs               = t_r[T_XS];
    o_timing.cksre            = t_r[T_CKSRE];
    o_timing.cpded            = t_r[T_CPDED];
    o_timing.wl               = t_r[T_WL];
    o_timing.refi             = t_refi_r;
    o_timing.pd               = t_pd_r;

    o_sched_cfg.wm_high       = wm_high_r;
    o_sched_cfg.wm_low        = wm_low_r;
    o_sched_cfg.starve_cap    = starve_cap_r;
    o_sched_cfg.write_age_cap = write_age_cap_r;
    o_sched_cfg.ref_samebank  = ref_samebank_r;
    o_sched_cfg.ref_postpone  = ref_postpone_r;
    o_sched_cfg.ref_pullin    = ref_pullin_r;

    o_map_cfg.bg_hash         = bg_hash_r;
    o_map_cfg.capacity_mib    = (capacity_r > CAPACITY_MAX) ? CAPACITY_MAX : capacity_r;
    o_map_cfg.persist_base    = persist_base_r;
    o_map_cfg.persist_limit   = persist_limit_r;

    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        o_dev_mark[s][r]    = mark_r[2*s+r];
        o_awake_ranks[s][r] = awake_r[2*s+r];
      end
    end

    o_rh_cfg.threshold = rh_threshold_r;
    o_rh_cfg.window    = rh_window_r;
    for (int e = 0; e < RH_REMAP_ENTRIES; e++) begin
      o_rh_cfg.remap[e] = '{
          valid: remap_valid_r[e],
          logical: remap_logical_r[e],
          physical: remap_physical_r[e]
      };
    end
  end

  assign o_enable         = enable_r;
  assign o_start_mode     = start_mode_r;
  assign o_pd_idle        = pd_idle_r;
  assign o_scrub_interval = scrub_interval_r;
  assign o_irq            = |(int_status_r & int_enable_r);

`ifndef SYNTHESIS
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable |-> $past(
      i_apb_psel && !i_apb_penable
  ))
  else $error("APB access phase without a setup phase");

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable)
  else $error("APB setup phase not followed by its access phase");

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable |-> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && (!i_apb_pwrite || $stable(
      i_apb_pwdata
  )))
  else $error("APB address, direction or write data changed in the access phase");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_apb_psel
  ) && (!i_apb_psel || !$isunknown(
      {i_apb_penable, i_apb_pwrite, i_apb_paddr}
  )))
  else $error("APB control unknown");

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable |-> o_apb_pready)
  else $error("PREADY low in an access phase");

  a_locked_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && i_apb_pwrite && addr_locked && enable_r |=> o_apb_pslverr && !wr_commit)
  else $error("write to a locked register accepted while enabled");

  // An enable is refused, and nothing changes, while the write timings
  // written before it break their relations to T_WL
  logic write_timings_ok;

  assign write_timings_ok = (32'(t_r[T_WTR_S]) >= 32'(t_r[T_WL]) + 3) &&
      (32'(t_r[T_WTR_L]) >= 32'(t_r[T_WL]) + 6) && (32'(t_r[T_WR]) >= 32'(t_r[T_WL]) + 13);

  a_enable_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && i_apb_pwrite && (addr == REG_CTRL) && wdata[0] && !enable_r &&
      !write_timings_ok |-> o_apb_pslverr ##1 !enable_r)
  else $error("enable accepted with T_WTR_S, T_WTR_L or T_WR below its relation to T_WL");

  a_enabled_timings :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r |-> write_timings_ok)
  else $error("enabled with T_WTR_S, T_WTR_L or T_WR below its relation to T_WL");

  a_unmapped_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && !addr_hit |=> o_apb_pslverr && o_apb_prdata == '0)
  else $error("access to an unmapped address accepted");

  a_pop_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    log_pop == (wr_commit && addr == REG_LOG_POP))
  else $error("log pop outside the access phase of a LOG_POP write");

  // The interrupt rises only on an event or an enable, and falls only when
  // software clears or disables its cause
  a_irq_rises_on_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      o_irq
  ) |-> $past(
      ce_event || ue_event || mark_rise || overflow_event || (i_adr_done && !adr_done_r) ||
      isolation_event || sweep_event || (wr_commit && addr == REG_INT_ENABLE)
  ))
  else $error("interrupt raised without an event or an enable");

  a_irq_falls_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      o_irq
  ) |-> $past(
      wr_commit && (addr == REG_INT_STATUS || addr == REG_INT_ENABLE)
  ))
  else $error("interrupt dropped without a write to its status or enable");

  for (genvar m = 0; m < MAX_MARKS; m++) begin : g_mark_check
    a_mark_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_r[m].valid |-> mark_built[m] && 32'(mark_r[m].device) < NUM_DEVICES)
    else $error("device mark out of range or on a rank that is not built");
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_mark_set_check
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      a_mark_set_wins :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_mark_set[s].valid && 32'(i_mark_set[s].rank) == r |=>
          mark_r[2*s+r].valid && mark_r[2*s+r].device == $past(
          i_mark_set[s].device
      ))
      else $error("mark of the recovery engine not taken");
    end
  end

  a_degraded_on_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_rise |=> int_status_r[INT_DEGRADED])
  else $error("new device mark without the degraded interrupt");

  a_status_rank_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (power_down & ~mark_built) == '0 && (self_refresh & ~mark_built) == '0)
  else $error("power state of a rank that is not built");
`endif

endmodule
