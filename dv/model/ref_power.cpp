// Power-down expectation per rank

#include "ref_power.h"

#include <algorithm>
#include <cstdio>

namespace qz {

namespace {

enum Code { kColumn = 0, kAct = 1, kPre = 2, kPreSb = 3, kPreAb = 4, kRefAb = 5, kRefSb = 6, kSre = 7, kSrx = 8,
            kPde = 9, kPdx = 10 };

const char* code_name(int code) {
  static const char* const kNames[] = {"RD/WR", "ACT", "PRE", "PREsb", "PREab", "REFab",
                                       "REFsb", "SRE", "SRX", "PDE",   "PDX"};
  return code >= 0 && code <= 10 ? kNames[code] : "?";
}

std::string format(const char* pattern, unsigned long long a = 0, unsigned long long b = 0,
                   unsigned long long c = 0) {
  char text[256];
  std::snprintf(text, sizeof text, pattern, a, b, c);
  return text;
}

}  // namespace

PowerExpect::PowerExpect(const Build& build, const DmcSettings& settings, int pd_idle, int read_latency, uint64_t now)
    : build_(build), settings_(settings), pd_idle_(pd_idle), read_latency_(read_latency) {
  ranks_.resize(static_cast<size_t>(build.num_subch * build.num_ranks));
  for (Rank& rank : ranks_) rank.quiet_from = rank.last_command = now;
}

uint64_t PowerExpect::key(int bg, int bank, int row, int col) {
  return (static_cast<uint64_t>(bg) << 30) | (static_cast<uint64_t>(bank) << 28) | (static_cast<uint64_t>(row) << 8) |
         static_cast<uint64_t>(col);
}

// Cycles after a command until the rank has nothing left of it
uint64_t PowerExpect::recovery(const PowerCommand& command) const {
  const DmcSettings& t = settings_;
  int cycles = 0;
  switch (command.code) {
    case kColumn:
      cycles = command.write ? std::max(t.t_wl + 2, t.t_wr + t.t_rp) : std::max(read_latency_ + 2, t.t_rtp + t.t_rp);
      break;
    case kAct:
      cycles = std::max(t.t_ras, t.t_rcd) + t.t_rp;
      break;
    case kPre:
    case kPreSb:
    case kPreAb:
      cycles = t.t_rp;
      break;
    case kRefAb:
      cycles = t.t_rfc;
      break;
    case kRefSb:
      cycles = t.t_rfcsb;
      break;
    case kPdx:
      cycles = t.t_xp;
      break;
    case kSrx:
      cycles = t.t_xs;
      break;
    default:
      break;
  }
  return static_cast<uint64_t>(cycles);
}

void PowerExpect::error(uint64_t cycle, int subch, int rank, const std::string& text) {
  char head[96];
  std::snprintf(head, sizeof head, "power model, cycle %llu, subchannel %d rank %d: ",
                static_cast<unsigned long long>(cycle), subch, rank);
  errors_.push_back(head + text);
}

// A host line of the rank waits that the queues have seen by now
bool PowerExpect::waits(const Rank& rank, uint64_t cycle, uint64_t age) const {
  for (const Pending& line : rank.pending)
    if (line.cycle + age <= cycle) return true;
  return false;
}

void PowerExpect::accepted(const DramAddr& where, bool write, uint64_t cycle) {
  Rank& rank = ranks_[index(where.subch, where.rank)];
  rank.pending.push_back(Pending{key(where.bg, where.bank, where.row, where.col), write, cycle});
  rank.quiet_from = std::max(rank.quiet_from, cycle);
}

void PowerExpect::answered(const DramAddr& where, uint64_t cycle) {
  Rank& rank = ranks_[index(where.subch, where.rank)];
  const uint64_t line = key(where.bg, where.bank, where.row, where.col);
  auto served = std::find_if(rank.pending.begin(), rank.pending.end(),
                             [&](const Pending& p) { return !p.write && p.key == line && p.cycle <= cycle; });
  if (served == rank.pending.end()) return;
  rank.pending.erase(served);
  rank.quiet_from = std::max(rank.quiet_from, cycle);
}

void PowerExpect::command(const PowerCommand& cmd, uint64_t cycle) {
  Rank& rank = ranks_[index(cmd.subch, cmd.rank)];
  const int bank_index = cmd.bg * 4 + cmd.bank;

  // A PDX that no request or ADR explains must be for a refresh
  if (rank.wake_unexplained && cmd.code != kPdx) {
    rank.wake_unexplained = false;
    const bool refresh = cmd.code == kRefAb || cmd.code == kRefSb || cmd.code == kPreSb || cmd.code == kPreAb ||
                         cmd.code == kSre;
    if (refresh) {
      ++rank.stats.refresh_wakes;
    } else {
      error(cycle, cmd.subch, cmd.rank,
            format("PDX in cycle %llu with no request of the rank waiting, followed by ", rank.wake_cycle) +
                code_name(cmd.code) + (cmd.code == kPde ? " with no command between" : ""));
    }
  }

  switch (cmd.code) {
    case kPde:
      if (pd_idle_ == 0) error(cycle, cmd.subch, cmd.rank, "PDE with PD_IDLE 0");
      if (adr_) error(cycle, cmd.subch, cmd.rank, "PDE during ADR");
      if (waits(rank, cycle, kFrontEnd))
        error(cycle, cmd.subch, cmd.rank, format("PDE while %llu host line(s) of the rank wait", rank.pending.size()));
      if (cycle < rank.last_command + static_cast<uint64_t>(pd_idle_))
        error(cycle, cmd.subch, cmd.rank,
              format("PDE %llu cycles after the last command, PD_IDLE %llu", cycle - rank.last_command,
                     static_cast<unsigned long long>(pd_idle_)));
      rank.asleep = true;
      rank.pde = cycle;
      rank.late_reported = false;
      ++rank.stats.pde;
      if (rank.stats.first_pde == kNever) rank.stats.first_pde = cycle;
      return;
    case kPdx:
      rank.asleep = false;
      ++rank.stats.pdx;
      if (waits(rank, cycle, 0)) {
        ++rank.stats.request_wakes;
      } else if (!adr_) {
        rank.wake_unexplained = true;
        rank.wake_cycle = cycle;
      }
      break;
    case kSre:
      rank.self_refresh = true;
      break;
    case kSrx:
      rank.self_refresh = false;
      break;
    case kAct:
      rank.open_rows[bank_index] = cmd.row;
      break;
    case kColumn: {
      auto open = rank.open_rows.find(bank_index);
      const int row = open == rank.open_rows.end() ? cmd.row : open->second;
      const uint64_t line = key(cmd.bg, cmd.bank, row, cmd.col);

      // A RD serves the reads of its line, a WR the writes and the reads it drained
      rank.pending.erase(std::remove_if(rank.pending.begin(), rank.pending.end(),
                                        [&](const Pending& p) {
                                          return p.key == line && p.cycle <= cycle && (cmd.write || !p.write);
                                        }),
                         rank.pending.end());
      break;
    }
    default:
      break;
  }
  rank.last_command = cycle;
  rank.quiet_from = std::max(rank.quiet_from, cycle + recovery(cmd));
  rank.awake_reported = false;
}

void PowerExpect::end_cycle(uint64_t cycle, bool adr) {
  adr_ = adr;
  const uint64_t stay = static_cast<uint64_t>(std::max(settings_.t_cpded, settings_.t_pd));
  for (int s = 0; s < build_.num_subch; ++s)
    for (int r = 0; r < build_.num_ranks; ++r) {
      Rank& rank = ranks_[index(s, r)];
      if (rank.asleep) {
        ++rank.stats.asleep_cycles;

        // A host line of the rank wakes it
        uint64_t oldest = kNever;
        for (const Pending& line : rank.pending) oldest = std::min(oldest, line.cycle);
        if (oldest != kNever && !rank.late_reported &&
            cycle > std::max(oldest + kFrontEnd + kSlack, rank.pde + stay + kSlack)) {
          rank.late_reported = true;
          error(cycle, s, r, format("still in power-down %llu cycles after a host line of the rank arrived",
                                    cycle - oldest));
        }
        continue;
      }

      // A rank with nothing of its own to do goes to sleep
      if (pd_idle_ == 0 || adr || rank.self_refresh || !rank.pending.empty() || rank.awake_reported) continue;
      if (cycle > rank.quiet_from + static_cast<uint64_t>(pd_idle_) + kSlack) {
        rank.awake_reported = true;
        error(cycle, s, r,
              format("awake with nothing of its own to do since cycle %llu, PD_IDLE %llu", rank.quiet_from,
                     static_cast<unsigned long long>(pd_idle_)));
      }
    }
}

std::vector<std::string> PowerExpect::take_errors() {
  std::vector<std::string> taken;
  taken.swap(errors_);
  return taken;
}

}  // namespace qz
