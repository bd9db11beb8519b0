// Shared test stimulus

#pragma once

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

}  // namespace tests
