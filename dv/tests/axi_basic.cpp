// Host protocol tests

#include "test_util.h"

using namespace tests;

// Write lines and read them back
TB_TEST(smoke) {
  if (!tb.start()) return;
  no_backpressure(tb);
  for (uint64_t line = 0; line < 32; ++line) tb.axi.write_line(static_cast<int>(line % 4), 0x100 + line, tb::random_line(tb.rng));
  tb.drain();
  for (uint64_t line = 0; line < 32; ++line) read_line(tb, static_cast<int>(line % 4), 0x100 + line);
  tb.drain();
  tb.progress("smoke: %llu writes and %llu reads checked", static_cast<unsigned long long>(tb.axi.writes_done),
              static_cast<unsigned long long>(tb.axi.reads_done));
}

// Every burst type, size and a spread of lengths, each in its own 4 KiB page
TB_TEST(bursts_all) {
  if (!tb.start()) return;
  std::vector<BurstShape> shapes;
  const int max_size = full_size(tb);
  for (int size = 0; size <= max_size; ++size) {
    const uint64_t bytes = 1ull << size;
    for (int len : {0, 1, 2, 3, 7, 15, 16, 31, 63, 127, 255}) {
      if (bytes * (len + 1) > 4096) continue;
      BurstShape shape;
      shape.type = qz::Burst::Incr;
      shape.size = size;
      shape.len = len;
      const uint64_t room = 4096 - bytes * (len + 1);
      shape.addr = (tb.rng() % (room + 1)) & ~(bytes - 1);
      if (tb.rng() % 2) shape.addr += tb.rng() % bytes;  // unaligned start
      shapes.push_back(shape);
    }
    for (int len : {1, 3, 7, 15}) {
      BurstShape shape;
      shape.type = qz::Burst::Wrap;
      shape.size = size;
      shape.len = len;
      shape.addr = (tb.rng() % 4096) & ~(bytes - 1);
      shapes.push_back(shape);
    }
    for (int len : {0, 1, 3, 15}) {
      BurstShape shape;
      shape.type = qz::Burst::Fixed;
      shape.size = size;
      shape.len = len;
      shape.addr = tb.rng() % (4096 - bytes);
      shapes.push_back(shape);
    }
  }
  tb.progress("bursts_all: %zu burst shapes", shapes.size());

  // Write each shape into its own page, then read it back with the same shape and as lines
  uint64_t page = 0x40000;
  for (auto& shape : shapes) {
    shape.addr += page << 12;
    ++page;
    random_write(tb, static_cast<int>(tb.rng() % 64), shape);
    if (tb.axi.writes_outstanding() > 24) tb.wait_for([&] { return tb.axi.writes_outstanding() < 8; }, 100000, "writes");
  }
  tb.drain();
  tb.progress("bursts_all: writes done");
  for (const auto& shape : shapes) {
    shape_read(tb, static_cast<int>(tb.rng() % 64), shape);
    tb.axi.read_lines(static_cast<int>(tb.rng() % 64), (shape.addr & ~0xfffull) / 64, 64);
    if (tb.axi.reads_outstanding() > 24) tb.wait_for([&] { return tb.axi.reads_outstanding() < 8; }, 100000, "reads");
  }
  tb.drain();
  tb.progress("bursts_all: %llu reads checked", static_cast<unsigned long long>(tb.axi.reads_done));
}

// Random strobes, narrow beats and partial lines, read back as whole lines
TB_TEST(strobes) {
  if (!tb.start()) return;
  const uint64_t base = 0x200000;
  for (int round = 0; round < 6; ++round) {
    for (int i = 0; i < 40; ++i) {
      const BurstShape shape = random_shape(tb, base, 16384, 15);
      random_write(tb, static_cast<int>(tb.rng() % 8), shape, static_cast<int>(tb.rng() % 100));
    }
    tb.drain();
    for (uint64_t line = base / 64; line < (base + 16384 + 4096) / 64; line += 4) tb.axi.read_lines(static_cast<int>(tb.rng() % 8), line, 4);
    tb.drain();
    tb.progress("strobes: round %d done", round);
  }
}

// Bursts at and above the capacity get DECERR and write nothing
TB_TEST(decerr) {
  tb::StartConfig config;
  config.capacity_mib = 64;
  if (!tb.start(config)) return;
  const uint64_t capacity = 64ull << 20;
  const int size = full_size(tb);

  // Fill the last page below the capacity, then try to overwrite it from bursts that cross the end
  for (uint64_t line = (capacity - 4096) / 64; line < capacity / 64; ++line) tb.axi.write_line(1, line, tb::random_line(tb.rng));
  tb.drain();
  for (int i = 0; i < 30; ++i) {
    BurstShape shape;
    shape.size = size;
    shape.type = qz::Burst::Incr;
    shape.len = static_cast<int>(tb.rng() % 8);
    // Some bursts start below the capacity and cross it
    const uint64_t choices[] = {capacity, capacity + 64 * (tb.rng() % 64), capacity + (1ull << 30),
                                (1ull << 40) - 4096, capacity + (tb.rng() % 4000), capacity - 128};
    shape.addr = choices[tb.rng() % 6] & ~63ull;
    if (shape.addr < capacity) shape.len = 7;
    if (!qz::burst_legal(shape.addr, shape.len, shape.size, shape.type, tb.build.data_bytes)) continue;
    random_write(tb, 2, shape);
    shape_read(tb, 3, shape);
  }

  tb.drain();
  tb.axi.read_lines(5, (capacity - 4096) / 64, 64);
  tb.drain();
  tb.check(tb.axi.decerr_seen > 0, "no DECERR beat was seen");
  tb.progress("decerr: %llu DECERR beats", static_cast<unsigned long long>(tb.axi.decerr_seen));
}

// Exclusive accesses are ordinary accesses answered OKAY
TB_TEST(exclusive) {
  if (!tb.start()) return;
  const int size = full_size(tb);
  for (int i = 0; i < 16; ++i) {
    std::vector<std::vector<uint8_t>> data(1, tb::random_bytes(tb.rng, tb.build.data_bytes));
    tb.axi.write(i, 0x3000000 + 64 * i, 0, size, qz::Burst::Incr, data, {~0ull}, true);
  }
  tb.drain();
  for (int i = 0; i < 16; ++i) tb.axi.read(i, 0x3000000 + 64 * i, 0, size, qz::Burst::Incr, true);
  tb.drain();
}

// Heavy backpressure on B and R with random valid gaps
TB_TEST(backpressure) {
  if (!tb.start()) return;
  tb.axi.bready_low = 80;
  tb.axi.rready_low = 80;
  tb.axi.aw_gap = tb.axi.w_gap = tb.axi.ar_gap = 40;
  const uint64_t base = 0x5000000;
  for (int round = 0; round < 8; ++round) {
    for (int i = 0; i < 24; ++i) random_write(tb, static_cast<int>(tb.rng() % 64), random_shape(tb, base, 65536));
    for (int i = 0; i < 24; ++i) shape_read(tb, static_cast<int>(tb.rng() % 64), random_shape(tb, base, 65536));
    tb.drain();
  }
  tb.progress("backpressure: %llu writes, %llu reads", static_cast<unsigned long long>(tb.axi.writes_done),
              static_cast<unsigned long long>(tb.axi.reads_done));
}

// Beats of a FIXED write to one byte are combined, so a read that meets the write sees the old or the last value
TB_TEST(fixed_write_combine) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const uint64_t base_line = 0x1c0000;
  for (int trial = 0; trial < 32 && !tb.stop_requested(); ++trial) {
    const uint64_t line = base_line + static_cast<uint64_t>(trial) * 3;
    tb.axi.write_line(0, line, tb::random_line(tb.rng));
    tb.drain();
    tb.wait_idle_status();

    // A partial write makes the line wait for its RMW read, and a read waits on the entry
    for (auto& model : tb.ddr) model->set_read_latency(trial % 2 ? 24 : 8, 2);
    tb.axi.write_bytes(4, line * 64 + 62, {static_cast<uint8_t>(tb.rng())});
    read_line(tb, 1, line);
    tb.run(static_cast<uint64_t>(trial % 16));

    // Sixteen beats to one byte, each with its own value, every beat strobed
    const int size = trial % 3;
    const uint64_t addr = line * 64 + ((tb.rng() % 48) & ~((1ull << size) - 1)) + (trial % 2 ? (1ull << size) - 1 : 0);
    std::vector<std::vector<uint8_t>> data(16, std::vector<uint8_t>(tb.build.data_bytes));
    std::vector<uint64_t> strobes(16, ~0ull);
    for (auto& beat : data)
      for (auto& byte : beat) byte = static_cast<uint8_t>(tb.rng());
    tb.axi.write(5, addr, 15, size, qz::Burst::Fixed, data, strobes);
    for (int i = 0; i < 8; ++i) {
      read_line(tb, 1 + i % 4, line);
      tb.run(2);
    }
    tb.drain();
    read_line(tb, 6, line);
    tb.drain();
  }
  for (auto& model : tb.ddr) model->set_read_latency(8, 2);
  tb.progress("fixed_write_combine: 32 trials done");
}

// Bank-group hashing: lines land at the hashed bank group and read back
TB_TEST(map_hash) {
  tb::StartConfig config;
  config.bg_hash = true;
  if (!tb.start(config)) return;
  no_backpressure(tb);

  // Take lines on rows whose low bits are not zero, so the hash moves them
  std::vector<uint64_t> lines;
  std::vector<qz::LineData> data;
  const uint64_t row_lines = tb.build.num_subch == 2 ? 8192 : 2048;
  for (int i = 0; i < 48; ++i) {
    const uint64_t row = 1 + static_cast<uint64_t>(i % 7) + 8 * static_cast<uint64_t>(i / 7);
    const uint64_t line = row * row_lines + tb.rng() % row_lines;
    lines.push_back(line);
    data.push_back(tb::random_line(tb.rng));
    tb.axi.write_line(i % 4, line, data.back());
  }
  tb.drain();
  tb.wait_idle_status();

  // Find each line's data in the device model at the hashed bank group only
  int moved = 0;
  for (size_t i = 0; i < lines.size(); ++i) {
    const qz::DramAddr hashed = qz::map_line(tb.build, lines[i], true);
    const qz::DramAddr plain = qz::map_line(tb.build, lines[i], false);
    tb.check(hashed.bg == (plain.bg ^ (plain.row & 7)), "line 0x%llx: model map disagrees with the rule",
             static_cast<unsigned long long>(lines[i]));
    qz::Ddr5Loc loc = tb.loc_of(lines[i]);
    uint64_t beats[qz::kDdr5BeatsPerBurst];
    tb.ddr[hashed.subch]->read_raw(loc, beats);
    for (int beat = 0; beat < qz::kDdr5BeatsPerBurst; ++beat) {
      uint32_t word = 0;
      for (int byte = 0; byte < 4; ++byte) word |= static_cast<uint32_t>(data[i][beat * 4 + byte]) << (8 * byte);
      tb.check(static_cast<uint32_t>(beats[beat]) == word, "line 0x%llx beat %d not at bank group %d",
               static_cast<unsigned long long>(lines[i]), beat, hashed.bg);
    }
    if (hashed.bg != plain.bg) {
      ++moved;
      loc.bg = plain.bg;
      tb.check(!tb.ddr[hashed.subch]->written(loc), "line 0x%llx also written at its unhashed bank group",
               static_cast<unsigned long long>(lines[i]));
    }
  }
  tb.check(moved > 0, "no line was moved by the hash");

  for (size_t i = 0; i < lines.size(); ++i) read_line(tb, static_cast<int>(i % 4), lines[i]);
  tb.drain();
  tb.progress("map_hash: %d of %zu lines moved by the hash, all found and read back", moved, lines.size());
}
