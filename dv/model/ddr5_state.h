// DDR5 model internal state
#pragma once

#include <array>
#include <deque>
#include <cstdint>
#include <limits>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "ddr5_model.h"

namespace qz {

// Position of a command that never happened, far enough back that any gap passes
constexpr int64_t kDdr5Never = std::numeric_limits<int64_t>::min() / 4;

struct Ddr5Bank {
  bool open = false;
  int row = 0;
  int64_t act = kDdr5Never;
  int64_t pre = kDdr5Never;
  int64_t rd = kDdr5Never;
  int64_t wr = kDdr5Never;
  int64_t row_cmd = kDdr5Never;
  uint32_t refresh_pointer = 0;
};

enum class Ddr5RankMode : uint8_t { kActive, kSelfRefresh, kPowerDown };

struct Ddr5Rank {
  Ddr5RankMode mode = Ddr5RankMode::kActive;
  std::array<Ddr5Bank, kDdr5BanksPerRank> bank;

  std::array<int64_t, kDdr5BankGroups> act_bg;
  std::array<int64_t, kDdr5BankGroups> rd_bg;
  std::array<int64_t, kDdr5BankGroups> wr_bg;
  std::array<int64_t, 4> faw;
  int faw_next = 0;
  int64_t rd = kDdr5Never;
  int64_t wr = kDdr5Never;

  // Controller cycle of the last write-data cycle owed to the rank
  int64_t wrdata_last = kDdr5Never;

  int64_t refab = kDdr5Never;
  std::array<int64_t, kDdr5BanksPerGroup> refsb;
  unsigned refsb_set = 0;
  int64_t sre = kDdr5Never;
  int64_t srx = kDdr5Never;
  int64_t pde = kDdr5Never;
  int64_t pdx = kDdr5Never;

  // Refresh debt clock, in nCK spent outside self-refresh
  bool clock_running = false;
  int64_t elapsed = 0;
  int64_t intervals = 0;
  std::array<int64_t, kDdr5BanksPerGroup> refreshes;

  Ddr5Rank() { clear_timers(); }

  void clear_timers() {
    for (auto& b : bank) {
      b.open = false;
      b.act = b.pre = b.rd = b.wr = b.row_cmd = kDdr5Never;
    }
    act_bg.fill(kDdr5Never);
    rd_bg.fill(kDdr5Never);
    wr_bg.fill(kDdr5Never);
    faw.fill(kDdr5Never);
    faw_next = 0;
    rd = wr = kDdr5Never;
    wrdata_last = kDdr5Never;
    refab = kDdr5Never;
    refsb.fill(kDdr5Never);
    refsb_set = 0;
    sre = srx = pde = pdx = kDdr5Never;
  }
};

struct Ddr5Burst {
  uint8_t device[kDdr5Devices][kDdr5BeatsPerBurst];
};

struct Ddr5Transient {
  int rank;
  int device;
  bool any_location;
  uint32_t key;
  int beat;
  uint8_t mask;
};

struct Ddr5StuckCell {
  int device;
  int beat;
  uint8_t mask;
  bool value;
};

struct Ddr5DeviceFault {
  uint8_t stuck_zero = 0;
  uint8_t stuck_one = 0;
  bool dead = false;
  DeadMode dead_mode = DeadMode::kZeros;
  uint64_t dead_from = 0;
};

struct Ddr5WriteDue {
  uint64_t cycle;
  int half;
  Ddr5Loc loc;
  bool lost = false;
};

struct Ddr5Model::Impl {
  std::vector<Ddr5Rank> ranks;

  // Stored bursts by location key
  std::unordered_map<uint32_t, Ddr5Burst> data;
  std::unordered_map<uint32_t, uint32_t> read_counts;

  // Faults
  std::vector<Ddr5Transient> transients;
  std::unordered_multimap<uint32_t, Ddr5StuckCell> stuck_cells;
  std::vector<std::array<Ddr5DeviceFault, kDdr5Devices>> device_faults;

  // Write data owed to the PHY
  std::deque<Ddr5WriteDue> writes_due;

  // Victim counts by victim key, one counter per aggressor offset -2, -1, 1, 2
  // and a mask of the counters already flagged
  std::unordered_map<uint32_t, std::array<uint32_t, 5>> victims;
  std::unordered_map<int, int> remap;

  std::map<std::string, uint64_t> rule_counts;
  std::mt19937_64 random;

  // Lines holding an isolation pattern at the last controller reset
  std::vector<Ddr5Loc> pattern_lines;

  // Bytes stored for a WR whose data a controller reset cut off
  std::mt19937_64 undefined_random;
  uint64_t undefined_stores = 0;

  // Command checks and state updates
  void row_command(Ddr5Model& model, const PhyOut& out, int64_t pos);
  void column_command(Ddr5Model& model, const PhyOut& out, int64_t pos);
  void write_data(Ddr5Model& model, const PhyOut& out);
  void advance_refresh_clocks(Ddr5Model& model);
  void close_bank(Ddr5Model& model, int rank, int index, int64_t pos);
  void check_closed(Ddr5Model& model, int rank, int index, int64_t pos, const char* command);
  void count_refresh(Ddr5Model& model, int rank, int bank_index);
  void refresh_rows(Ddr5Model& model, int rank, int index, int rows);
  void refresh_rank(int rank);
  void check_quiet(Ddr5Model& model, int rank, int64_t pos, const char* command);
  void check_row_gap(Ddr5Model& model, int rank, int bg, int bank, RowCmd cmd, int64_t pos);
  void check_write_floor(Ddr5Model& model, int rank, int bg, int bank, int64_t write, int64_t later,
                         bool row_later, const char* what);
  void check_refresh_done(Ddr5Model& model, int rank, int64_t pos, const char* command);
  void activate_row(Ddr5Model& model, int rank, int index, int row);
  bool orphan(int physical) const;
  void gap(Ddr5Model& model, int rank, int bg, int bank, const char* rule, int64_t earlier,
           int64_t later, int minimum, const char* what);

  static uint32_t key(const Ddr5Loc& loc) {
    return (uint32_t(loc.rank) << 27) | (uint32_t(loc.bg) << 24) | (uint32_t(loc.bank) << 22) |
           (uint32_t(loc.row) << 6) | uint32_t(loc.col);
  }

  static uint32_t victim_key(int rank, int bank_index, int row) {
    return (uint32_t(rank) << 21) | (uint32_t(bank_index) << 16) | uint32_t(row);
  }
};

}  // namespace qz
