// DDR5 subchannel device model
#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace qz {

// Geometry of one rank, as seen on the PHY command fields
constexpr int kDdr5Devices = 5;
constexpr int kDdr5BankGroups = 8;
constexpr int kDdr5BanksPerGroup = 4;
constexpr int kDdr5BanksPerRank = kDdr5BankGroups * kDdr5BanksPerGroup;
constexpr int kDdr5Rows = 65536;
constexpr int kDdr5Columns = 64;
constexpr int kDdr5BeatsPerBurst = 16;
constexpr int kDdr5BeatsPerCycle = 8;
constexpr int kDdr5BeatBits = 40;
constexpr uint64_t kDdr5BeatMask = (uint64_t(1) << kDdr5BeatBits) - 1;

// Rows refreshed in each bank by one REF of a JEDEC device (8192 REFs per tREFW)
constexpr int kDdr5RowsPerRef = kDdr5Rows / 8192;

// 320-bit PHY data bus. Beat j of the cycle is in bits [40j+39:40j], and bit i
// of the bus is bit (i % 64) of word[i / 64].
struct Bus320 {
  uint64_t word[5] = {0, 0, 0, 0, 0};

  uint64_t beat(int j) const;
  void set_beat(int j, uint64_t value);
  bool operator==(const Bus320& other) const;
};

// Row command codes of the PHY interface
enum class RowCmd : uint8_t {
  kNop = 0,
  kAct = 1,
  kPre = 2,
  kPreSb = 3,
  kPreAb = 4,
  kRefAb = 5,
  kRefSb = 6,
  kSre = 7,
  kSrx = 8,
  kPde = 9,
  kPdx = 10,
};

// Controller outputs of one subchannel in one cycle
struct PhyOut {
  bool row_valid = false;
  uint8_t row_cmd = 0;
  uint8_t row_rank = 0;
  uint8_t row_bg = 0;
  uint8_t row_bank = 0;
  uint16_t row_row = 0;

  bool col_valid = false;
  bool col_wr = false;
  bool col_ap = false;
  uint8_t col_rank = 0;
  uint8_t col_bg = 0;
  uint8_t col_bank = 0;
  uint8_t col_col = 0;

  bool wrdata_valid = false;
  Bus320 wrdata;
};

// Controller inputs of one subchannel in one cycle
struct PhyIn {
  bool rddata_valid = false;
  Bus320 rddata;
};

// One burst location of a subchannel
struct Ddr5Loc {
  int rank = 0;
  int bg = 0;
  int bank = 0;
  int row = 0;
  int col = 0;
};

// JEDEC minimums in DRAM clocks (nCK). The defaults are the reference timing
// set of the interface specification. Composite rules are derived from these
// fields where the model checks them, for example WR to PRE of one bank is
// cwl + 8 + twr and WR to RD in one bank group is cwl + 8 + twtr_l.
struct Ddr5Timing {
  int trcd = 21;
  int trp = 21;
  int tras = 41;
  int trc = 62;
  int trtp = 12;
  int cwl = 20;
  int cl = 22;
  int twr = 39;
  int trrd_s = 8;
  int trrd_l = 8;
  int tfaw = 32;
  int tccd_s = 8;
  int tccd_l = 8;
  int tccd_l_wr = 32;
  int twtr_s = 4;
  int twtr_l = 16;
  int trtrs = 2;
  int trfc1 = 378;
  int trfcsb = 167;
  int trefsbrd = 39;
  int txp = 10;
  int txs = 391;
  int tcksre = 20;
  int tcpded = 8;
  int tpd = 10;
  int trefi = 4992;

  // Data burst length of BL16 in nCK
  int burst = 8;

  // RD to WR, any rank (CL - CWL + 8 + 2)
  int rd_to_wr() const { return cl - cwl + burst + 2; }

  // RD to RD, WR to WR and WR to RD of different ranks (8 + tRTRS)
  int rank_to_rank() const { return burst + trtrs; }

  // WR to PRE of one bank
  int wr_to_pre() const { return cwl + burst + twr; }

  // WR to RD, same rank, other or same bank group
  int wr_to_rd_s() const { return cwl + burst + twtr_s; }
  int wr_to_rd_l() const { return cwl + burst + twtr_l; }

  // RD and WR to PDE. These two are JEDEC rules (tRDPDEN, tWRPDEN) that the
  // timing table of the specification does not list. Set them to 0 to
  // switch the checks off.
  int rd_to_pde = 22 + 8 + 1;
  int wr_to_pde = 20 + 8 + 39;
};

// Model options that the harness sets before the first cycle
struct Ddr5Config {
  int subchannel = 0;
  int num_ranks = 1;

  // Controller cycles from the RD to the first of its two data cycles, at least 1
  int read_latency = 8;

  // Extra random read latency of 0 to read_jitter cycles, order kept
  int read_jitter = 0;

  // Controller cycles from the WR to the first write-data cycle (T_WL)
  int write_latency = 5;

  // Refresh debt limit is postpone + 1 intervals. A pulled-in refresh that
  // leaves the debt below -(pullin + 1) is flagged, and pullin < 0 disables it.
  int postpone = 4;
  int pullin = 4;

  // Row-hammer victim check
  bool rh_check = true;
  int rh_threshold = 4096;

  // Rows that one REF refreshes in every bank it covers, walking a refresh
  // pointer per bank. This is a property of the modeled device: a JEDEC
  // device refreshes 8 rows per REF, so every row once in 8192 REFs (tREFW).
  // A larger value models a device with a shorter refresh window of
  // 65536 / rows_per_ref REFs, for example 4096 for a window of 16 REFs.
  int rows_per_ref = kDdr5RowsPerRef;

  // Contents of never-written locations: the documented pattern or zero
  bool zero_fill = false;
  uint64_t pattern_seed = 0x5155455A4F4E3544ull;

  // Seed of the random bytes that a WR stores when a controller reset has
  // cut off its data. Give each run its own seed, so that no test can come
  // to rely on these bytes.
  uint64_t undefined_seed = 0;

  // Controller cycles that every command to a bank keeps after a row command
  // that acts on the bank, and an ACT after an ACT or REFsb of its rank and a
  // REFsb after a REFsb of its rank. The timing values 0 and 1 of the row
  // timings act as this floor. 0 switches the rule off.
  int row_gap = 2;

  // Controller cycles past the write latency that a RD of the rank and a PRE
  // of the bank keep after a WR, whatever the timing, so that the write data
  // is in the array first. A negative value switches the rule off.
  int write_floor = 3;

  // Print each violation to stderr as it is found
  bool print_violations = true;

  // Messages kept in violations(), the count goes on past it
  size_t max_kept_violations = 10000;
};

// One broken rule. The rule tag is the JEDEC name of a timing (tRCD, tRP,
// tRAS, tRC, tRTP, tWR, tRRD_S, tRRD_L, tFAW, tCCD_S, tCCD_L, tCCD_L_WR,
// tWTR_S, tWTR_L, tRTW, tRTRS, tRFC, tRFCsb, tREFSBRD, tXP, tXS, tCKSRE,
// tCPDED, tPD, tRDPDEN, tWRPDEN) or one of ROWGAP (the row_gap floor), WRFLOOR
// (the write_floor rule), STATE (bank or rank state), CMD
// (unknown code or field), WRDATA (write data cycle), REFDEBT, REFPULLIN,
// REFSB_ORDER (a bank index refreshed twice in one REFsb set), PDE (power-down
// entry with a read of the rank in flight or its write data not sent), SRE
// (self-refresh entry with write data of the rank not sent) and RH (victim row
// past the threshold).
struct Ddr5Violation {
  uint64_t cycle = 0;
  int rank = -1;
  int bg = -1;
  int bank = -1;
  std::string rule;
  std::string message;
};

// Command and bus statistics of one subchannel
struct Ddr5Stats {
  uint64_t cycles = 0;
  uint64_t read_bus_cycles = 0;
  uint64_t write_bus_cycles = 0;
  uint64_t row_cmds[16] = {};
  uint64_t rd = 0;
  uint64_t rda = 0;
  uint64_t wr = 0;
  uint64_t wra = 0;
  uint64_t max_reads_in_flight = 0;
  uint64_t max_victim_count = 0;

  uint64_t bus_busy_cycles() const { return read_bus_cycles + write_bus_cycles; }
};

// What a dead device drives on every read
enum class DeadMode : uint8_t { kZeros, kOnes, kRandom };

class Ddr5Model {
 public:
  explicit Ddr5Model(const Ddr5Config& config, const Ddr5Timing& timing = Ddr5Timing());
  ~Ddr5Model();

  // Per-cycle interface
  //
  // Call once per controller cycle, reset cycles included, with the PHY outputs
  // of this subchannel. The return value is the read-data input of the same
  // cycle. The cycle number is the count of earlier calls.
  PhyIn tick(const PhyOut& out);
  uint64_t cycle() const { return cycle_; }

  // Controller reset
  //
  // Closes every bank and clears timers and the refresh clocks. Reads whose
  // data is scheduled still return when keep_scheduled_reads is set, as from
  // a PHY after a real reset. Ranks in self-refresh stay there and must see
  // SRX first. Stored data is kept, except where a WR has already reached
  // the DRAM: the reset holds o_phy_wrdata_valid low, so each data cycle of
  // such a WR that comes without data stores random bytes from
  // undefined_seed in its eight beats. These lost writes are not flagged,
  // and data that does come in their cycle is stored but flagged as data for
  // a WR from before the reset.
  void controller_reset(bool keep_scheduled_reads);

  // Locations that the last controller reset left undefined: lost writes
  // whose data cycles are still to come, and lines that held an isolation
  // pattern (pattern A or its complement in every beat) at the reset, because
  // the reset stopped their isolation
  std::vector<Ddr5Loc> lost_writes() const;

  // Data cycles of lost writes that stored random bytes
  uint64_t undefined_stores() const;

  // Starts the refresh-debt clock of every rank in this cycle (call it when
  // the controller is enabled). A rank in self-refresh starts counting at SRX.
  void start_refresh_clock();

  // Self-refresh
  //
  // A rank in self-refresh refreshes itself, rows_per_ref rows of every bank
  // per tREFI spent there, continuing at its refresh pointers. The model
  // applies these refreshes to the victim counts at SRX, and a stay of a
  // whole refresh window or more, or of unknown length, clears every victim
  // count of the rank. The refresh debt clock stops at SRE and restarts at 0
  // on SRX, and the REFsb set starts empty.
  //
  // force_self_refresh puts a rank into self-refresh without a command, as
  // after a power loss that followed an ADR.
  void force_self_refresh(int rank);
  bool in_self_refresh(int rank) const;
  bool in_power_down(int rank) const;
  bool bank_open(int rank, int bg, int bank) const;
  int open_row(int rank, int bg, int bank) const;

  // Options that the harness may change between cycles
  void set_timing(const Ddr5Timing& timing) { timing_ = timing; }
  const Ddr5Timing& timing() const { return timing_; }
  void set_read_latency(int cycles, int jitter = 0);
  void set_write_latency(int cycles) { config_.write_latency = cycles; }
  void set_refresh_limits(int postpone, int pullin);
  void set_rh_threshold(int threshold, bool enable = true);
  void set_rows_per_ref(int rows);
  void set_row_gap(int cycles) { config_.row_gap = cycles; }
  void set_write_floor(int cycles) { config_.write_floor = cycles; }
  const Ddr5Config& config() const { return config_; }

  // Row remap of the row-hammer check. Row address r on the PHY is the
  // physical row remap[r] when it has an entry and r otherwise. Adjacency is
  // taken between physical rows. Data is stored by PHY row address. A
  // physical row whose own address is remapped away and that no entry names
  // holds no data, so it is not checked as a victim.
  void set_row_remap(int logical_row, int physical_row);
  void clear_row_remap();
  int physical_row(int row) const;

  // Backdoor data access
  //
  // A burst is 16 beats of 40 bits. Device d holds bits [8d+7:8d] of every
  // beat. A location never written reads as default_beat() unless zero_fill
  // is set.
  void write_raw(const Ddr5Loc& loc, const uint64_t beats[kDdr5BeatsPerBurst]);
  void read_raw(const Ddr5Loc& loc, uint64_t beats[kDdr5BeatsPerBurst]) const;
  void write_device(const Ddr5Loc& loc, int device, const uint8_t bytes[kDdr5BeatsPerBurst]);
  bool written(const Ddr5Loc& loc) const;
  void erase_data();

  // RD commands that reached loc since the last clear_read_counts()
  uint32_t reads_of(const Ddr5Loc& loc) const;
  void clear_read_counts();

  // Pattern of a never-written location: the low 40 bits of
  // splitmix64(seed ^ (subchannel << 60) ^ (key << 4) ^ beat), with
  // key = rank << 27 | bg << 24 | bank << 22 | row << 6 | col.
  static uint64_t default_beat(uint64_t seed, int subchannel, const Ddr5Loc& loc, int beat);

  // Data that a read of loc would return now, with the persistent faults
  // applied. Transient flips and random dead devices are left out.
  void peek_read(const Ddr5Loc& loc, uint64_t beats[kDdr5BeatsPerBurst]) const;

  // Fault injection
  //
  // Faults act on the data returned by reads, never on stored data. A
  // transient flip XORs mask into one device byte of one beat on the next
  // read of loc (any location of the rank when loc is null) and is then
  // gone. A stuck cell forces the bits of mask to value on every read of
  // loc. A stuck lane forces DQ bit dq of a device on every read of the
  // rank. A dead device drives zeros, ones or random bytes on every RD issued
  // in or after cycle from_cycle, so a test can let it die mid-run.
  void inject_transient(int rank, int device, const Ddr5Loc* loc, int beat, uint8_t mask);
  void inject_stuck_cell(int rank, int device, const Ddr5Loc& loc, int beat, uint8_t mask, bool value);
  void inject_stuck_lane(int rank, int device, int dq, bool value);
  void inject_dead_device(int rank, int device, DeadMode mode, uint64_t from_cycle = 0);
  void clear_faults();
  size_t pending_transients() const;

  // Results
  uint64_t violation_count() const { return violation_count_; }
  const std::vector<Ddr5Violation>& violations() const { return violations_; }
  uint64_t count_rule(const std::string& rule) const;
  void clear_violations();
  const Ddr5Stats& stats() const { return stats_; }
  void clear_stats();
  size_t reads_in_flight() const { return reads_.size(); }

  // Refresh debt of a rank in intervals, worst bank index
  int refresh_debt(int rank) const;

  // ACTs of the aggressor at offset (-2, -1, 1 or 2 from the victim) since
  // the victim was last refreshed. Both rows are physical rows.
  uint32_t victim_count(int rank, int bg, int bank, int victim_row, int offset) const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;

  Ddr5Config config_;
  Ddr5Timing timing_;
  uint64_t cycle_ = 0;
  uint64_t violation_count_ = 0;
  std::vector<Ddr5Violation> violations_;
  Ddr5Stats stats_;

  struct ReadReturn {
    int rank = 0;
    uint64_t first_cycle = 0;
    uint64_t beats[kDdr5BeatsPerBurst] = {};
  };
  std::deque<ReadReturn> reads_;

  void flag(int rank, int bg, int bank, const std::string& rule, const std::string& message);
  void read_faulted(const Ddr5Loc& loc, bool consume, uint64_t beats[kDdr5BeatsPerBurst]);
};

}  // namespace qz
