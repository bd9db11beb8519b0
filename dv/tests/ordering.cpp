// Ordering tests where requests meet

#include "test_util.h"

using namespace tests;

namespace {

// Fill lines with known data and wait until every write has reached DRAM
void preload(tb::Tb& tb, uint64_t first_line, int lines) {
  for (int i = 0; i < lines; ++i) tb.axi.write_line(0, first_line + i, tb::random_line(tb.rng));
  tb.drain();
  tb.wait_idle_status();
}

}  // namespace

// Byte writes and reads of one line at every spacing, with RMW fills in between
TB_TEST(same_line_spacing) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const uint64_t base_line = 0x10000;
  preload(tb, base_line, 64);
  for (int spacing = 0; spacing <= 4; ++spacing) {
    for (int trial = 0; trial < 12; ++trial) {
      const uint64_t line = base_line + static_cast<uint64_t>(spacing * 12 + trial) % 64;
      for (int op = 0; op < 6; ++op) {
        const int kind = static_cast<int>(tb.rng() % 4);
        const uint64_t addr = line * 64 + tb.rng() % 64;
        if (kind == 0) {
          read_line(tb, static_cast<int>(tb.rng() % 4), line);
        } else if (kind == 1) {
          tb.axi.write_line(static_cast<int>(tb.rng() % 4), line, tb::random_line(tb.rng));
        } else {
          tb.axi.write_bytes(static_cast<int>(tb.rng() % 4), addr, tb::random_bytes(tb.rng, 1 + tb.rng() % 3));
        }
        tb.run(spacing);
      }
      tb.drain();
      read_line(tb, 7, line);
      tb.drain();
      // Let the line drain to DRAM so the next trial needs an RMW read again
      if (trial % 3 == 2) tb.wait_idle_status();
    }
    tb.progress("same_line_spacing: spacing %d done", spacing);
  }
}

// A partial write and a read of its line finish under a read stream on other IDs
TB_TEST(r2_partial_under_reads) {
  if (!tb.start()) return;
  const uint64_t target = 0x20040;
  preload(tb, target, 1);
  bool target_done = false;
  tb.axi.on_read_done = [&](const tb::ReadPtr& read) {
    if (read->id == 9) target_done = true;
  };
  tb.axi.write_bytes(0, target * 64 + 5, {0x5a, 0xa5});
  tb.axi.read_lines(9, target, 1);
  const uint64_t started = tb.cycle;
  const uint64_t bound = 4000;
  uint64_t stream_line = 0x30000;
  while (!target_done && !tb.stop_requested() && tb.cycle - started < bound) {
    if (tb.axi.queued_ar() < 4) tb.axi.read_lines(1 + static_cast<int>(tb.rng() % 7), stream_line++, 1);
    tb.tick();
  }
  tb.check(target_done, "read of the partially written line not done within %llu cycles", static_cast<unsigned long long>(bound));
  tb.progress("r2: target read done after %llu cycles", static_cast<unsigned long long>(tb.cycle - started));
  tb.axi.on_read_done = nullptr;
  tb.drain();
}

// A write queue holding only partial writes drains within its bound
TB_TEST(r2_partial_only_queue) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const int lines = 160;
  // Every second line of one subchannel, so both queues fill in the large build
  for (int i = 0; i < lines; ++i) tb.axi.write_bytes(i % 8, (0x40000ull + 2 * i) * 64 + i % 64, {static_cast<uint8_t>(i)});
  const uint64_t started = tb.cycle;
  const uint64_t bound = 20000;
  tb.wait_for([&] { return tb.axi.idle(); }, bound, "partial-only write queue to drain");
  tb.progress("r2: %d partial writes done in %llu cycles", lines, static_cast<unsigned long long>(tb.cycle - started));
  for (int i = 0; i < lines; ++i) read_line(tb, i % 8, 0x40000ull + 2 * i);
  tb.drain();
}

// Reads of lines just written while the write drain keeps the data RAM busy
TB_TEST(r5_forward_reuse) {
  if (!tb.start()) return;
  no_backpressure(tb);
  tb.axi.rready_low = 30;
  const uint64_t base = 0x50000;
  std::vector<uint64_t> acked;
  tb.axi.on_write_done = [&](const tb::WritePtr& write) { acked.push_back(write->addr / 64); };
  for (int round = 0; round < 12; ++round) {
    for (int i = 0; i < 48; ++i) {
      const uint64_t line = base + tb.rng() % 96;
      if (tb.rng() % 3 == 0) {
        tb.axi.write_bytes(static_cast<int>(tb.rng() % 4), line * 64 + tb.rng() % 60, tb::random_bytes(tb.rng, 4));
      } else {
        tb.axi.write_line(static_cast<int>(tb.rng() % 4), line, tb::random_line(tb.rng));
      }
    }
    // Read back each line as soon as its B has been seen
    while (!tb.axi.idle() && !tb.stop_requested()) {
      for (uint64_t line : acked) read_line(tb, 4 + static_cast<int>(tb.rng() % 4), line);
      acked.clear();
      tb.tick();
    }
    tb.progress("r5: round %d done", round);
  }
  tb.axi.on_write_done = nullptr;
}

// Fences between persistent writes keep their place in the B order and write nothing
TB_TEST(fences) {
  tb::StartConfig config;
  config.persist_base = 0x100;
  config.persist_limit = 0x110;
  if (!tb.start(config)) return;
  const uint64_t guard_line = 0x100000 / 64 + 3;
  preload(tb, guard_line, 1);
  for (int round = 0; round < 20; ++round) {
    for (int i = 0; i < 6; ++i) {
      const uint64_t page = 0xf8 + tb.rng() % 32;
      tb.axi.write_bytes(static_cast<int>(tb.rng() % 8), (page << 12) + tb.rng() % 4000, tb::random_bytes(tb.rng, 1 + tb.rng() % 96));
    }
    tb.axi.fence(static_cast<int>(tb.rng() % 8), static_cast<int>(tb.rng() % 4), guard_line * 64);
    if (round % 4 == 0) tb.drain();
  }
  tb.drain();
  read_line(tb, 1, guard_line);
  tb.drain();
  const uint32_t count = tb.reg_read(tb::reg::kPersistCount);
  tb.check(count == static_cast<uint32_t>(tb.ref.persistent_lines_written()), "PERSIST_COUNT %u, expected %llu", count,
           static_cast<unsigned long long>(tb.ref.persistent_lines_written()));
  tb.progress("fences: %u persistent lines", count);
}

// Random mixed traffic on a small region, so reads and writes meet often
TB_TEST(random_mix) {
  if (!tb.start()) return;
  const uint64_t base = 0x7000000;
  const int total = 1500;
  for (int issued = 0; issued < total && !tb.stop_requested();) {
    if (tb.axi.writes_outstanding() + tb.axi.reads_outstanding() < 24) {
      const BurstShape shape = random_shape(tb, base, 8192, 15);
      if (tb.rng() % 2) {
        random_write(tb, static_cast<int>(tb.rng() % 64), shape, tb.rng() % 4 ? 100 : 60);
      } else {
        shape_read(tb, static_cast<int>(tb.rng() % 64), shape);
      }
      ++issued;
    }
    tb.tick();
  }
  tb.drain();
  tb.progress("random_mix: %llu writes, %llu reads", static_cast<unsigned long long>(tb.axi.writes_done),
              static_cast<unsigned long long>(tb.axi.reads_done));
}
