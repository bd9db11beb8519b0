// Failing ranks and their device marks

#pragma once

#include <array>
#include <cstdint>

#include "tb.h"

namespace tb {

// Tracks the ranks whose device fails without a mark yet. A read of such a rank
// may return poison; once the mark is seen, reads accepted later must be clean.
class FaultWatch {
 public:
  explicit FaultWatch(Tb& tb) : tb_(tb) {
    tb_.axi.poison_allowed = [this](const qz::ReadTxn& txn, uint64_t line) {
      const qz::DramAddr dram = qz::map_line(tb_.build, line, tb_.ref.bg_hash());
      const Rank& rank = ranks_[2 * dram.subch + dram.rank];
      return rank.failing && (rank.marked_cycle == qz::kNever || txn.ar_cycle < rank.marked_cycle);
    };
  }

  ~FaultWatch() { tb_.axi.poison_allowed = nullptr; }

  // Device of a rank that fails from now on
  void failing(int subch, int rank, int device) {
    Rank& entry = ranks_[2 * subch + rank];
    entry.failing = true;
    entry.device = device;
    entry.marked_cycle = qz::kNever;
  }

  void healed(int subch, int rank) { ranks_[2 * subch + rank] = Rank(); }

  // Read DEV_MARK and note the first cycle each failing rank shows its device
  uint32_t poll() {
    const uint32_t value = tb_.reg_read(reg::kDevMark);
    for (int s = 0; s < tb_.build.num_subch; ++s)
      for (int r = 0; r < tb_.build.num_ranks; ++r) {
        Rank& entry = ranks_[2 * s + r];
        const int device = Tb::mark_in(value, s, r);
        if (!entry.failing || entry.marked_cycle != qz::kNever || device < 0) continue;
        entry.marked_cycle = tb_.cycle;
        tb_.check(device == entry.device, "subchannel %d rank %d marked device %d, device %d failed", s, r, device,
                  entry.device);
        tb_.progress("subchannel %d rank %d marked device %d", s, r, device);
      }
    last_ = value;
    return value;
  }

  // Poll until the rank shows a mark, running traffic that is already queued
  bool wait_mark(int subch, int rank, uint64_t limit) {
    const uint64_t start = tb_.cycle;
    while (!marked(subch, rank)) {
      if (tb_.stop_requested()) return false;
      if (tb_.cycle - start > limit) {
        tb_.error("subchannel %d rank %d not marked within %llu cycles", subch, rank,
                  static_cast<unsigned long long>(limit));
        return false;
      }
      tb_.run(32);
      poll();
    }
    return true;
  }

  // DEV_MARK, STATUS.DEGRADED, INT_STATUS.DEGRADED and the log show the mark of a rank
  void check_marked(int subch, int rank) {
    const int device = ranks_[2 * subch + rank].device;
    const uint32_t value = tb_.reg_read(reg::kDevMark);
    tb_.check(Tb::mark_in(value, subch, rank) == device, "DEV_MARK 0x%08x does not mark device %d of subchannel %d rank %d",
              value, device, subch, rank);
    const uint32_t status = tb_.reg_read(reg::kStatus);
    tb_.check((status >> (reg::kStatusDegradedShift + 2 * subch + rank)) & 1,
              "STATUS 0x%08x: DEGRADED clear for subchannel %d rank %d", status, subch, rank);
    const uint32_t flags = tb_.reg_read(reg::kIntStatus);
    tb_.check(flags & reg::kIntDegraded, "INT_STATUS 0x%08x: DEGRADED clear after a device mark", flags);
    tb_.collect_log();
    bool found = false;
    for (const LogRecord& record : tb_.log_records)
      if (record.type == reg::kLogDeviceMarked && record.subch == subch && record.rank == rank &&
          record.device == device)
        found = true;
    if (!found && tb_.log_lost() > 0) {
      tb_.progress("no device-marked record seen, %u records lost to overflow", tb_.log_lost());
    } else {
      tb_.check(found, "no device-marked record for device %d of subchannel %d rank %d", device, subch, rank);
    }
  }

  bool marked(int subch, int rank) const { return ranks_[2 * subch + rank].marked_cycle != qz::kNever; }
  bool failing(int subch, int rank) const { return ranks_[2 * subch + rank].failing; }
  int device(int subch, int rank) const { return ranks_[2 * subch + rank].device; }
  uint32_t last() const { return last_; }

  // A reset clears every mark, so failing ranks wait for a new one
  void after_reset() {
    for (Rank& entry : ranks_) entry.marked_cycle = qz::kNever;
  }

 private:
  struct Rank {
    bool failing = false;
    int device = -1;
    uint64_t marked_cycle = qz::kNever;
  };

  Tb& tb_;
  std::array<Rank, 4> ranks_{};
  uint32_t last_ = 0;
};

}  // namespace tb
