// Quezon-DMC shared types

package qz_pkg;

  // Build limits
  localparam int MAX_SUBCH = 2;
  localparam int MAX_RANKS = 2;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Line and beat geometry
  localparam int LINE_BYTES = 64;
  localparam int LINE_BITS = LINE_BYTES * 8;
  localparam int LINE_OFFSET_W = 6;
  localparam int BEAT_DATA_BITS = 32;
  localparam int BEAT_CHECK_BITS = 8;
  localparam int BEAT_BITS = BEAT_DATA_BITS + BEAT_CHECK_BITS;
  localparam int BEATS_PER_LINE = LINE_BITS / BEAT_DATA_BITS;
  localparam int BEATS_PER_CYCLE = 8;
  localparam int PHASES_PER_CYCLE = 4;
  localparam int PHY_DATA_W = BEATS_PER_CYCLE * BEAT_BITS;
  localparam int HALF_LINE_BITS = BEATS_PER_CYCLE * BEAT_DATA_BITS;
  localparam int NUM_DEVICES = 5;
  localparam int DEVICE_BITS = 8;
  localparam int DEVICE_W = 3;
  localparam int BEAT_IDX_W = 4;
  localparam int SYNDROME_W = BEAT_CHECK_BITS;

  // DRAM address fields of one subchannel
  localparam int RANK_W = 1;
  localparam int BG_W = 3;
  localparam int BANK_W = 2;
  localparam int ROW_W = 16;
  localparam int COL_W = 6;
  localparam int BANK_IDX_W = RANK_W + BG_W + BANK_W;
  localparam int NUM_BANK_IDX = 1 << BANK_IDX_W;
  localparam int BANKS_PER_RANK = 1 << (BG_W + BANK_W);
  localparam int NUM_BG = 1 << BG_W;
  localparam int BANKS_PER_BG = 1 << BANK_W;

  // Queues and tags
  localparam int RQ_DEPTH = 64;
  localparam int WQ_DEPTH = 64;
  localparam int RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam int WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int TAG_W = RQ_IDX_W;
  localparam int QUEUE_CNT_W = WQ_IDX_W + 1;

  // Timing register widths
  localparam int TIMING_W = 8;
  localparam int REFI_W = 16;
  localparam int CAP_W = 16;
  localparam int POSTPONE_W = 4;

  // Capacity in MiB units
  localparam int CAPACITY_UNIT_W = 20;

  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_strb_t;
  typedef logic [BANK_IDX_W-1:0] bank_idx_t;
  typedef logic [ROW_W-1:0] row_t;

  // Address of one line inside a subchannel
  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [ROW_W-1:0]  row;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [COL_W-1:0]  col;
  } dram_addr_t;

  // Line write from the front end to a write queue
  typedef struct packed {
    dram_addr_t addr;
    logic       persistent;
    line_strb_t strb;
    line_data_t data;
  } wr_line_t;

  // Line read from the front end to a read queue; the tag is the read-queue slot
  typedef struct packed {
    dram_addr_t       addr;
    logic [TAG_W-1:0] tag;
  } rd_line_t;

  // Line returned to the reorder buffer of one subchannel
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             poison;
    line_data_t       data;
  } rd_ret_t;

  // Row commands, placed in phase 0
  typedef enum logic [3:0] {
    ROW_NOP   = 4'd0,
    ROW_ACT   = 4'd1,
    ROW_PRE   = 4'd2,
    ROW_PRESB = 4'd3,
    ROW_PREAB = 4'd4,
    ROW_REFAB = 4'd5,
    ROW_REFSB = 4'd6,
    ROW_SRE   = 4'd7,
    ROW_SRX   = 4'd8,
    ROW_PDE   = 4'd9,
    ROW_PDX   = 4'd10
  } row_cmd_e;

  // Column commands, placed in phase 2
  typedef enum logic {
    COL_RD = 1'b0,
    COL_WR = 1'b1
  } col_cmd_e;

  // Owner of a column command and of the data it moves
  typedef enum logic [1:0] {
    SRC_HOST     = 2'd0,
    SRC_RMW      = 2'd1,
    SRC_SCRUB    = 2'd2,
    SRC_RECOVERY = 2'd3
  } src_e;

  typedef struct packed {
    row_cmd_e          cmd;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } row_issue_t;

  typedef struct packed {
    logic                valid;
    col_cmd_e            cmd;
    logic                ap;
    logic                raw;
    logic [RANK_W-1:0]   rank;
    logic [BG_W-1:0]     bg;
    logic [BANK_W-1:0]   bank;
    logic [COL_W-1:0]    col;
    src_e                src;
    logic [WQ_IDX_W-1:0] idx;
  } col_issue_t;

  // Per-bank state seen by the queues
  typedef struct packed {
    logic             open;
    logic [ROW_W-1:0] row;
  } bank_state_t;

  // Column candidate from a queue
  typedef struct packed {
    logic                valid;
    logic [WQ_IDX_W-1:0] idx;
    dram_addr_t          addr;
    logic                urgent;
  } col_cand_t;

  // Row candidate from a queue (ACT or PRE)
  typedef struct packed {
    logic                valid;
    row_cmd_e            cmd;
    logic [WQ_IDX_W-1:0] idx;
    dram_addr_t          addr;
    logic                urgent;
  } row_cand_t;

  // Write data for one WR, read out of the write-data RAM
  typedef struct packed {
    logic       poison;
    line_data_t data;
  } wr_data_t;

  // ECC line verdict
  typedef enum logic [1:0] {
    VERDICT_CLEAN     = 2'd0,
    VERDICT_CORRECTED = 2'd1,
    VERDICT_UNCORR    = 2'd2,
    VERDICT_POISON    = 2'd3
  } verdict_e;

  // Decoded line from the ECC decoder, routed by its source. A corrected
  // verdict is provisional unless erasure is set.
  typedef struct packed {
    src_e                  src;
    logic [WQ_IDX_W-1:0]   idx;
    logic [RANK_W-1:0]     rank;
    logic                  erasure;
    verdict_e              verdict;
    logic [BEAT_IDX_W-1:0] err_beat;
    logic [SYNDROME_W-1:0] err_syndrome;
    logic [DEVICE_W-1:0]   err_device;
    line_data_t            data;
  } dec_line_t;

  // Device mark of one rank
  typedef struct packed {
    logic                valid;
    logic [DEVICE_W-1:0] device;
  } dev_mark_t;

  // DRAM timings in controller cycles
  typedef struct packed {
    logic [TIMING_W-1:0] rcd;
    logic [TIMING_W-1:0] rp;
    logic [TIMING_W-1:0] ras;
    logic [TIMING_W-1:0] rc;
    logic [TIMING_W-1:0] rtp;
    logic [TIMING_W-1:0] wr;
    logic [TIMING_W-1:0] rrd_s;
    logic [TIMING_W-1:0] rrd_l;
    logic [TIMING_W-1:0] faw;
    logic [TIMING_W-1:0] ccd_s;
    logic [TIMING_W-1:0] ccd_l;
    logic [TIMING_W-1:0] ccd_l_wr;
    logic [TIMING_W-1:0] wtr_s;
    logic [TIMING_W-1:0] wtr_l;
    logic [TIMING_W-1:0] rtw;
    logic [TIMING_W-1:0] rtrs;
    logic [TIMING_W-1:0] rfc;
    logic [TIMING_W-1:0] rfcsb;
    logic [TIMING_W-1:0] refsbrd;
    logic [TIMING_W-1:0] xp;
    logic [TIMING_W-1:0] xs;
    logic [TIMING_W-1:0] cksre;
    logic [TIMING_W-1:0] cpded;
    logic [TIMING_W-1:0] wl;
    logic [REFI_W-1:0]   refi;
    logic [TIMING_W-1:0] pd;
  } timing_t;

  // Scheduler and refresh settings
  typedef struct packed {
    logic [QUEUE_CNT_W-1:0] wm_high;
    logic [QUEUE_CNT_W-1:0] wm_low;
    logic [CAP_W-1:0]       starve_cap;
    logic [CAP_W-1:0]       write_age_cap;
    logic                   ref_samebank;
    logic [POSTPONE_W-1:0]  ref_postpone;
    logic [POSTPONE_W-1:0]  ref_pullin;
  } sched_cfg_t;

  // Address map and host-side settings
  typedef struct packed {
    logic                       bg_hash;
    logic [CAPACITY_UNIT_W-1:0] capacity_mib;
    logic [AXI_ADDR_W-13:0]     persist_base;
    logic [AXI_ADDR_W-13:0]     persist_limit;
  } map_cfg_t;

  // Error-log record types
  localparam int LOG_TYPE_W = 4;

  typedef enum logic [LOG_TYPE_W-1:0] {
    LOG_NONE         = 4'd0,
    LOG_CORRECTED    = 4'd1,
    LOG_UNCORR       = 4'd2,
    LOG_POISON_READ  = 4'd3,
    LOG_POISON_SET   = 4'd4,
    LOG_STRAY_DATA   = 4'd5,
    LOG_ISO_START    = 4'd6,
    LOG_ISO_RESULT   = 4'd7,
    LOG_DEV_MARKED   = 4'd8,
    LOG_HARD_BIT     = 4'd9,
    LOG_SCRUB_FIX    = 4'd10,
    LOG_SCRUB_POISON = 4'd11,
    LOG_RH_SWEEP     = 4'd12
  } log_type_e;

  // Outcome of one isolation
  localparam int ISO_RESULT_W = 3;

  typedef enum logic [ISO_RESULT_W-1:0] {
    ISO_CLEAN     = 3'd0,
    ISO_TRANSIENT = 3'd1,
    ISO_HARD_BIT  = 3'd2,
    ISO_MARKED    = 3'd3,
    ISO_MULTI     = 3'd4,
    ISO_SKIPPED   = 3'd5
  } iso_result_e;

  // Error-log record of one subchannel
  typedef struct packed {
    log_type_e             kind;
    iso_result_e           result;
    logic [RANK_W-1:0]     rank;
    logic [DEVICE_W-1:0]   device;
    logic [BEAT_IDX_W-1:0] beat;
    logic [SYNDROME_W-1:0] syndrome;
    logic [ROW_W-1:0]      row;
    logic [BG_W-1:0]       bg;
    logic [BANK_W-1:0]     bank;
    logic [COL_W-1:0]      col;
  } log_rec_t;

  // Requester of an isolation
  typedef enum logic [1:0] {
    ISO_SRC_HOST  = 2'd0,
    ISO_SRC_RMW   = 2'd1,
    ISO_SRC_SCRUB = 2'd2
  } iso_src_e;

  // Isolation request from a queue or the scrubber; uncorr marks a line read
  // uncorrectable twice, which may take the last free entry of the queue
  typedef struct packed {
    dram_addr_t addr;
    iso_src_e   src;
    logic       uncorr;
  } iso_req_t;

  // Hard single-bit fault found by an ending isolation; column 0 names none
  typedef struct packed {
    logic [BEAT_IDX_W-1:0] beat;
    logic [SYNDROME_W-1:0] column;
  } hard_bit_t;

  // Line blocked by an isolation, and the end-of-isolation broadcast
  typedef struct packed {
    logic       valid;
    dram_addr_t addr;
  } line_bcast_t;

  // Column request of the recovery engine or the scrubber
  typedef struct packed {
    logic       valid;
    col_cmd_e   cmd;
    logic       raw;
    dram_addr_t addr;
  } aux_col_t;

  // Row request of the tracker, the recovery engine, the scrubber or the
  // power control. Only the fields the command uses are read.
  typedef struct packed {
    logic       valid;
    row_cmd_e   cmd;
    dram_addr_t addr;
  } aux_row_t;

  // Write data of a recovery WR, raw beats or data to encode
  localparam int LINE_RAW_BITS = BEATS_PER_LINE * BEAT_BITS;

  typedef logic [LINE_RAW_BITS-1:0] line_raw_t;

  typedef struct packed {
    logic      raw;
    line_raw_t beats;
  } rec_wr_data_t;

  // Hardware device mark of one rank
  typedef struct packed {
    logic                valid;
    logic [RANK_W-1:0]   rank;
    logic [DEVICE_W-1:0] device;
  } mark_set_t;

  // Row-hammer settings
  localparam int RH_REMAP_ENTRIES = 16;
  localparam int RH_THRESHOLD_W = 16;
  localparam int RH_WINDOW_W = 32;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] logical;
    logic [ROW_W-1:0] physical;
  } rh_remap_t;

  typedef struct packed {
    logic [RH_THRESHOLD_W-1:0] threshold;
    logic [RH_WINDOW_W-1:0]    window;
    rh_remap_t [RH_REMAP_ENTRIES-1:0] remap;
  } rh_cfg_t;

  // Power-down and scrub settings
  localparam int PD_IDLE_W = 16;
  localparam int SCRUB_INTERVAL_W = 32;

  // Event counts of one subchannel for the counter registers
  typedef struct packed {
    logic iso_done;
    logic hard_bit;
    logic scrub_pass;
    logic scrub_fix;
    logic rh_mitigation;
    logic rh_sweep;
  } subch_events_t;

  // Power state of the ranks of one subchannel
  typedef struct packed {
    logic [MAX_RANKS-1:0] power_down;
    logic [MAX_RANKS-1:0] self_refresh;
  } power_state_t;

  // Status bits gathered for the registers
  typedef struct packed {
    logic running;
    logic init_done;
    logic idle;
    logic adr_active;
    logic adr_done;
  } status_t;

  // Start modes
  typedef enum logic {
    START_INIT   = 1'b0,
    START_RESUME = 1'b1
  } start_mode_e;

  // AXI encodings
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

endpackage
