// Ordering-model counterexamples at the top level

#include "test_util.h"

using namespace tests;

namespace {

// Lower and upper half of a line, as the cases name them
constexpr uint64_t kLo = 0x00000000ffffffffull;
constexpr uint64_t kHi = 0xffffffff00000000ull;

// Write the masked bytes of a line in one full-width burst
tb::WritePtr write_masked(tb::Tb& tb, int id, uint64_t line, const qz::LineData& data, uint64_t mask) {
  std::vector<std::vector<uint8_t>> beats;
  std::vector<uint64_t> strobes;
  const int per_beat = tb.build.data_bytes;
  for (int first = 0; first < qz::kLineBytes; first += per_beat) {
    std::vector<uint8_t> beat(per_beat);
    uint64_t strobe = 0;
    for (int lane = 0; lane < per_beat; ++lane) {
      beat[lane] = data[first + lane];
      if ((mask >> (first + lane)) & 1) strobe |= 1ull << lane;
    }
    beats.push_back(beat);
    strobes.push_back(strobe);
  }
  return tb.axi.write(id, line * qz::kLineBytes, static_cast<int>(beats.size()) - 1, full_size(tb), qz::Burst::Incr,
                      beats, strobes);
}

// True when the column port of the line's subchannel carries a RD or WR to the line
bool column_to(tb::Tb& tb, uint64_t line, bool write) {
  const qz::Ddr5Loc loc = tb.loc_of(line);
  const qz::PhyOut& out = tb.phy_pins.out[tb.subch_of(line)];
  return out.col_valid && out.col_wr == write && out.col_rank == loc.rank && out.col_bg == loc.bg &&
         out.col_bank == loc.bank && out.col_col == loc.col;
}

bool wait_column(tb::Tb& tb, uint64_t line, bool write, const char* what) {
  return tb.wait_for([&] { return column_to(tb, line, write); }, 40000, what);
}

// Drain, read the lines back from the write queue or DRAM, then again from DRAM
void read_back(tb::Tb& tb, const std::vector<uint64_t>& lines) {
  tb.drain();
  for (uint64_t line : lines) read_line(tb, 6, line);
  tb.drain();
  tb.wait_idle_status();
  for (uint64_t line : lines) read_line(tb, 7, line);
  tb.drain();
}

// Lines of subchannel 0, rank 0, each trial in rows of its own
uint64_t trial_line(tb::Tb& tb, int trial, int which) {
  return line_at(tb, 0, 0, (which * 3 + trial) % 8, which % 4, 0x800 + 16 * trial + which, (5 * which + trial) % 64);
}

}  // namespace

// Two merges into one slot at spacings of 0 to 4 cycles, with other slots busy in between
TB_TEST(order_bypass) {
  if (!tb.start()) return;
  no_backpressure(tb);
  int trial = 0;
  for (int spacing = 0; spacing <= 4; ++spacing) {
    for (int traffic = 0; traffic < 3 && !tb.stop_requested(); ++traffic, ++trial) {
      const uint64_t a = trial_line(tb, trial, 0);
      const uint64_t other = trial_line(tb, trial, 1);
      const uint64_t partial = trial_line(tb, trial, 2);
      tb.axi.write_line(0, a, tb::random_line(tb.rng));
      tb.run(static_cast<uint64_t>(spacing));

      // A WR take of another slot, or an RMW fill of another slot, between the two merges
      if (traffic == 1) tb.axi.write_line(1, other, tb::random_line(tb.rng));
      if (traffic == 2) write_masked(tb, 1, partial, tb::random_line(tb.rng), kHi);
      write_masked(tb, 2, a, tb::random_line(tb.rng), kLo);
      tb.run(3);
      read_line(tb, 3, a);
      read_back(tb, {a, other, partial});
    }
    tb.progress("order_bypass: spacing %d done", spacing);
  }
}

// A read that hits a slot as its WR is taken, while later writes may reuse the slot
TB_TEST(order_fwd_count) {
  if (!tb.start()) return;
  no_backpressure(tb);
  for (int trial = 0; trial < 16 && !tb.stop_requested(); ++trial) {
    const uint64_t a = trial_line(tb, trial, 0);
    const uint64_t b = trial_line(tb, trial, 1);
    tb.axi.write_line(0, a, tb::random_line(tb.rng));
    write_masked(tb, 0, b, tb::random_line(tb.rng), kLo);
    if (!wait_column(tb, a, true, "the WR of line A")) return;

    // Read A around its WR take, then give the queue new lines to put in freed slots
    const int read_offset = trial % 4;
    tb.run(static_cast<uint64_t>(read_offset));
    read_line(tb, 1, a);
    tb.run(static_cast<uint64_t>(1 + trial / 4));
    tb.axi.write_line(2, b, tb::random_line(tb.rng));
    for (int i = 2; i < 6; ++i) tb.axi.write_line(2, trial_line(tb, trial, i), tb::random_line(tb.rng));
    read_back(tb, {a, b});
  }
  tb.progress("order_fwd_count: 16 trials done");
}

// A read waits on a partial entry whose slot is freed by its WR while a persistent line arrives
TB_TEST(order_host_fwd_count) {
  tb::StartConfig config;
  config.persist_base = 0x400;
  config.persist_limit = 0x1400;
  if (!tb.start(config)) return;
  no_backpressure(tb);
  uint64_t persistent_lines = 0;
  for (int trial = 0; trial < 16 && !tb.stop_requested(); ++trial) {
    const uint64_t b = trial_line(tb, trial, 1);
    const uint64_t a = 0x400ull * 64 + static_cast<uint64_t>(trial) * 2;
    write_masked(tb, 1, b, tb::random_line(tb.rng), kHi);
    tb.run(static_cast<uint64_t>(trial % 3));
    read_line(tb, 1, b);

    // Hold the persistent write back until the entry of B issues its WR
    if (!wait_column(tb, b, true, "the WR of line B")) return;
    tb.run(static_cast<uint64_t>(trial / 4));
    tb.axi.write_line(1, a, tb::random_line(tb.rng));
    ++persistent_lines;
    read_back(tb, {a, b});
  }
  const uint32_t count = tb.reg_read(tb::reg::kPersistCount);
  tb.check(count == static_cast<uint32_t>(tb.ref.persistent_lines_written()), "PERSIST_COUNT %u, expected %llu", count,
           static_cast<unsigned long long>(tb.ref.persistent_lines_written()));
  tb.check(tb.ref.persistent_lines_written() == persistent_lines, "model counted %llu persistent lines, expected %llu",
           static_cast<unsigned long long>(tb.ref.persistent_lines_written()),
           static_cast<unsigned long long>(persistent_lines));
}

namespace {

// A partial entry completed by a later write while its RMW read is out, then another partial line
void rmw_hold(tb::Tb& tb, bool with_full_neighbour) {
  tb::StartConfig config;
  config.persist_base = 0;
  config.persist_limit = 0x100000;
  if (!tb.start(config)) return;
  no_backpressure(tb);
  for (int trial = 0; trial < 16 && !tb.stop_requested(); ++trial) {
    const uint64_t a = trial_line(tb, trial, 0);
    const uint64_t b = trial_line(tb, trial, 1);
    const uint64_t c = trial_line(tb, trial, 2);
    const uint64_t target = with_full_neighbour ? b : a;

    // A long read latency in odd trials lets the WR of the completed entry leave before the RMW data returns
    for (auto& model : tb.ddr) model->set_read_latency(trial % 2 ? 40 : 8, 2);
    if (with_full_neighbour) tb.axi.write_line(0, a, tb::random_line(tb.rng));
    write_masked(tb, 1, target, tb::random_line(tb.rng), kLo);

    // Complete the entry right after its RMW read issues
    if (!wait_column(tb, target, false, "the RMW read")) return;
    tb.run(static_cast<uint64_t>(trial % 4));
    tb.axi.write_line(1, target, tb::random_line(tb.rng));

    // A partial write of another line that may take the slot once the WR has left
    if (trial >= 8 && !wait_column(tb, target, true, "the WR of the completed entry")) return;
    tb.run(static_cast<uint64_t>(trial % 3));
    write_masked(tb, 2, c, tb::random_line(tb.rng), kHi);
    write_masked(tb, 2, trial_line(tb, trial, 3), tb::random_line(tb.rng), kLo);
    read_back(tb, {a, b, c, trial_line(tb, trial, 3)});
  }
  const uint32_t count = tb.reg_read(tb::reg::kPersistCount);
  tb.check(count == static_cast<uint32_t>(tb.ref.persistent_lines_written()), "PERSIST_COUNT %u, expected %llu", count,
           static_cast<unsigned long long>(tb.ref.persistent_lines_written()));
}

}  // namespace

TB_TEST(order_rmw_hold) { rmw_hold(tb, true); }

TB_TEST(order_host_rmw_hold) { rmw_hold(tb, false); }
