// Power-down expectation per rank

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "adr_bound.h"
#include "ref_model.h"

namespace qz {

// One command at the PHY, in the fields that the power rules need. code is
// the row command code, or 0 for a column command.
struct PowerCommand {
  int subch = 0;
  int rank = 0;
  int code = 0;
  bool write = false;
  int bg = 0;
  int bank = 0;
  int row = 0;
  int col = 0;
};

// When each rank may and must be in power-down, from the host lines accepted
// for it and the commands it receives. A rank may enter power-down only when
// none of its own host lines waits and it has had no command for PD_IDLE
// cycles. It must leave power-down once a host line of its own waits, and a
// PDX without such a line or an ADR must be followed by a refresh command
// before the next PDE. A rank with nothing of its own to do must be in
// power-down within PD_IDLE cycles plus the recovery of its last command and
// a slack. Scrub, recovery and neighbor-refresh requesters are taken as idle,
// so a test that uses this keeps them quiet.
class PowerExpect {
 public:
  // Cycles a request may spend in the front end before the queues see it,
  // and the slack of the wake and sleep deadlines
  static constexpr uint64_t kFrontEnd = 8;
  static constexpr uint64_t kSlack = 16;

  PowerExpect(const Build& build, const DmcSettings& settings, int pd_idle, int read_latency, uint64_t now);

  // A host line accepted at the port, and a read line answered (which covers
  // a read served from the write queue)
  void accepted(const DramAddr& where, bool write, uint64_t cycle);
  void answered(const DramAddr& where, uint64_t cycle);

  // A command seen at the PHY, in command order within the cycle
  void command(const PowerCommand& command, uint64_t cycle);

  // Deadline checks at the end of each cycle, with the synchronized ADR request
  void end_cycle(uint64_t cycle, bool adr);

  // Broken expectations since the last call
  std::vector<std::string> take_errors();

  struct RankStats {
    uint64_t pde = 0;
    uint64_t pdx = 0;
    uint64_t refresh_wakes = 0;
    uint64_t request_wakes = 0;
    uint64_t asleep_cycles = 0;
    uint64_t first_pde = kNever;
  };
  const RankStats& stats(int subch, int rank) const { return ranks_[index(subch, rank)].stats; }
  bool asleep(int subch, int rank) const { return ranks_[index(subch, rank)].asleep; }
  size_t waiting(int subch, int rank) const { return ranks_[index(subch, rank)].pending.size(); }

 private:
  struct Pending {
    uint64_t key;
    bool write;
    uint64_t cycle;
  };
  struct Rank {
    bool asleep = false;
    bool self_refresh = false;
    uint64_t pde = kNever;
    uint64_t last_command = 0;
    uint64_t quiet_from = 0;      // cycle from which the last command asks nothing more
    bool wake_unexplained = false;
    uint64_t wake_cycle = 0;
    bool late_reported = false;
    bool awake_reported = false;
    std::vector<Pending> pending;
    std::map<int, int> open_rows;  // bank index to row
    RankStats stats;
  };

  int index(int subch, int rank) const { return subch * build_.num_ranks + rank; }
  static uint64_t key(int bg, int bank, int row, int col);
  uint64_t recovery(const PowerCommand& command) const;
  void error(uint64_t cycle, int subch, int rank, const std::string& text);
  bool waits(const Rank& rank, uint64_t cycle, uint64_t age) const;

  Build build_;
  DmcSettings settings_;
  int pd_idle_;
  int read_latency_;
  bool adr_ = false;
  std::vector<Rank> ranks_;
  std::vector<std::string> errors_;
};

}  // namespace qz
