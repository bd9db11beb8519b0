// Shared test stimulus

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <random>
#include <vector>

#include "registry.h"
#include "tb.h"

namespace tests {

struct BurstShape {
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  qz::Burst type = qz::Burst::Incr;
};

inline int full_size(const tb::Tb& tb) {
  int size = 0;
  while ((1 << size) < tb.build.data_bytes) ++size;
  return size;
}

// Legal random burst whose bytes start inside [base, base + window)
inline BurstShape random_shape(tb::Tb& tb, uint64_t base, uint64_t window, int max_len = 31) {
  BurstShape shape;
  const int max_size = full_size(tb);
  for (;;) {
    shape.size = static_cast<int>(tb.rng() % (max_size + 1));
    shape.type = static_cast<qz::Burst>(tb.rng() % 3);
    if (shape.type == qz::Burst::Wrap) {
      const int lens[] = {1, 3, 7, 15};
      shape.len = lens[tb.rng() % 4];
      shape.addr = (base + tb.rng() % window) & ~((1ull << shape.size) - 1);
    } else if (shape.type == qz::Burst::Fixed) {
      shape.len = static_cast<int>(tb.rng() % 16);
      shape.addr = base + tb.rng() % window;
    } else {
      shape.len = static_cast<int>(tb.rng() % (max_len + 1));
      shape.addr = base + tb.rng() % window;
    }
    if (qz::burst_legal(shape.addr, shape.len, shape.size, shape.type, tb.build.data_bytes)) return shape;
  }
}

// Write with random data; strobe_percent sets the share of enabled byte lanes
inline tb::WritePtr random_write(tb::Tb& tb, int id, const BurstShape& shape, int strobe_percent = 100) {
  std::vector<std::vector<uint8_t>> data(shape.len + 1, std::vector<uint8_t>(tb.build.data_bytes));
  std::vector<uint64_t> strb(shape.len + 1, 0);
  for (int n = 0; n <= shape.len; ++n) {
    for (auto& byte : data[n]) byte = static_cast<uint8_t>(tb.rng());
    for (int lane = 0; lane < tb.build.data_bytes; ++lane)
      if (static_cast<int>(tb.rng() % 100) < strobe_percent) strb[n] |= 1ull << lane;
  }
  return tb.axi.write(id, shape.addr, shape.len, shape.size, shape.type, data, strb);
}

inline tb::ReadPtr shape_read(tb::Tb& tb, int id, const BurstShape& shape) {
  return tb.axi.read(id, shape.addr, shape.len, shape.size, shape.type);
}

// Full-width INCR read of whole lines
inline tb::ReadPtr read_line(tb::Tb& tb, int id, uint64_t line) { return tb.axi.read_lines(id, line, 1); }

inline void no_backpressure(tb::Tb& tb) {
  tb.axi.aw_gap = tb.axi.w_gap = tb.axi.ar_gap = 0;
  tb.axi.bready_low = tb.axi.rready_low = 0;
}

// Line address inside the large or small map with the given fields
inline uint64_t line_at(const tb::Tb& tb, int subch, int rank, int bg, int bank, int row, int col) {
  if (tb.build.num_subch == 2)
    return static_cast<uint64_t>(subch) | (static_cast<uint64_t>(bg) << 1) | (static_cast<uint64_t>(bank) << 4) |
           (static_cast<uint64_t>(col) << 6) | (static_cast<uint64_t>(rank) << 12) | (static_cast<uint64_t>(row) << 13);
  return static_cast<uint64_t>(bg) | (static_cast<uint64_t>(bank) << 3) | (static_cast<uint64_t>(col) << 5) |
         (static_cast<uint64_t>(row) << 11);
}

// Raw stored line equals the normal encoding of the poison signature
inline bool raw_poisoned(tb::Tb& tb, uint64_t line) {
  std::array<uint64_t, qz::kBeatsPerLine> encoded;
  tb.ref.ecc().encode_line(qz::Ecc::poison_signature(), encoded);
  uint64_t beats[qz::kDdr5BeatsPerBurst];
  tb.ddr[tb.subch_of(line)]->read_raw(tb.loc_of(line), beats);
  for (int k = 0; k < qz::kBeatsPerLine; ++k)
    if (beats[k] != encoded[k]) return false;
  return true;
}

// Every beat of a finished read is SLVERR with RUSER set. The AXI master
// checks the beats after an excused first beat itself and records none.
inline bool read_poisoned(const tb::ReadPtr& read) {
  if (!read->done || read->ruser.empty() || read->ruser[0] < 0) return false;
  for (size_t beat = 0; beat < read->ruser.size(); ++beat)
    if (read->ruser[beat] >= 0 && (read->rresp[beat] != qz::kSlvErr || read->ruser[beat] != 1)) return false;
  return true;
}

// Every beat of a finished read is OKAY without poison
inline bool read_okay(const tb::ReadPtr& read) {
  if (!read->done) return false;
  for (size_t beat = 0; beat < read->ruser.size(); ++beat)
    if (read->rresp[beat] != qz::kOkay || read->ruser[beat] != 0) return false;
  return true;
}

// Accept poison on the given lines, on top of the handler already installed
inline void allow_poison(tb::Tb& tb, const std::vector<uint64_t>& lines) {
  const auto watch_allows = tb.axi.poison_allowed;
  tb.axi.poison_allowed = [lines, watch_allows](const qz::ReadTxn& txn, uint64_t line) {
    return std::find(lines.begin(), lines.end(), line) != lines.end() || (watch_allows && watch_allows(txn, line));
  };
}

// Counters of one rank and its subchannel
struct Counters {
  uint32_t corrected = 0;
  uint32_t uncorrectable = 0;
  uint32_t isolations = 0;
};

inline Counters read_counters(tb::Tb& tb, const qz::DramAddr& dram) {
  Counters counters;
  const uint32_t index = 2 * dram.subch + dram.rank;
  counters.corrected = tb.reg_read(tb::reg::kCeCountBase + 4 * index);
  counters.uncorrectable = tb.reg_read(tb::reg::kUeCountBase + 4 * index);
  counters.isolations = tb.reg_read(tb::reg::iso_count(dram.subch));
  return counters;
}

// Compare counter growth with the specification's figures, skipping a negative one
inline void check_growth(tb::Tb& tb, const qz::DramAddr& dram, const Counters& before, int corrected, int uncorrectable,
                         int isolations, int hard) {
  const Counters now = read_counters(tb, dram);
  const uint32_t grown_all = ((now.isolations & 0xffff) - (before.isolations & 0xffff)) & 0xffff;
  const uint32_t grown_hard = ((now.isolations >> 16) - (before.isolations >> 16)) & 0xffff;
  tb.progress("CE_COUNT +%u, UE_COUNT +%u, ISO_COUNT 0x%08x (+%u isolations, +%u hard faults)",
              now.corrected - before.corrected, now.uncorrectable - before.uncorrectable, now.isolations, grown_all,
              grown_hard);
  if (corrected >= 0)
    tb.check(now.corrected - before.corrected == static_cast<uint32_t>(corrected), "CE_COUNT grew by %u, expected %d",
             now.corrected - before.corrected, corrected);
  if (uncorrectable >= 0)
    tb.check(now.uncorrectable - before.uncorrectable == static_cast<uint32_t>(uncorrectable),
             "UE_COUNT grew by %u, expected %d", now.uncorrectable - before.uncorrectable, uncorrectable);
  tb.check(grown_all == static_cast<uint32_t>(isolations) && grown_hard == static_cast<uint32_t>(hard),
           "ISO_COUNT went from 0x%08x to 0x%08x, expected %d more isolations and %d more hard faults",
           before.isolations, now.isolations, isolations, hard);
}

// Stored line equals the normal encoding of data
inline void check_stored(tb::Tb& tb, uint64_t line, const qz::LineData& data, const char* what) {
  std::array<uint64_t, qz::kBeatsPerLine> encoded;
  tb.ref.ecc().encode_line(data, encoded);
  uint64_t beats[qz::kDdr5BeatsPerBurst];
  tb.ddr[tb.subch_of(line)]->read_raw(tb.loc_of(line), beats);
  for (int k = 0; k < qz::kBeatsPerLine; ++k)
    if (beats[k] != encoded[k]) {
      tb.error("line 0x%llx beat %d is stored as 0x%010llx, %s encodes as 0x%010llx",
               static_cast<unsigned long long>(line), k, static_cast<unsigned long long>(beats[k]), what,
               static_cast<unsigned long long>(encoded[k]));
      return;
    }
}


}  // namespace tests
