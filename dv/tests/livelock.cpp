// Livelock and random timing tests

#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "timing_util.h"

using namespace tests;

namespace {

// Longest time from acceptance to the last response of every request
struct Latency {
  uint64_t read = 0;
  uint64_t write = 0;

  explicit Latency(tb::Tb& tb) : tb_(tb) {
    tb.axi.on_read_done = [this](const tb::ReadPtr& txn) { read = std::max(read, tb_.cycle - txn->ar_cycle); };
    tb.axi.on_write_done = [this](const tb::WritePtr& txn) { write = std::max(write, tb_.cycle - txn->aw_cycle); };
  }
  ~Latency() {
    tb_.axi.on_read_done = nullptr;
    tb_.axi.on_write_done = nullptr;
  }

 private:
  tb::Tb& tb_;
};

// Every accepted request completes, the write queues empty, and every line
// reads back
void finish(tb::Tb& tb, const LineSet& lines, const Latency& latency, const char* name) {
  tb.drain(200000);
  tb.wait_idle_status(200000);
  read_back(tb, lines);
  tb.progress("%s: longest read %llu cycles, longest write to its B %llu cycles, %llu reads and %llu writes done", name,
              static_cast<unsigned long long>(latency.read), static_cast<unsigned long long>(latency.write),
              static_cast<unsigned long long>(tb.axi.reads_done), static_cast<unsigned long long>(tb.axi.writes_done));
  tb.check(latency.read < tb.options.hang_cycles && latency.write < tb.options.hang_cycles,
           "%s: a request took %llu cycles, past the watchdog's %llu", name,
           static_cast<unsigned long long>(std::max(latency.read, latency.write)),
           static_cast<unsigned long long>(tb.options.hang_cycles));
}

}  // namespace

// T_RCD longer than T_RAS, with reads, partial writes and the RMW reads they
// need all to one bank, at the default and at short starvation caps
TB_TEST(livelock_rcd_ras) {
  struct Phase {
    int rcd_over_ras;
    uint32_t starve_cap;
  };
  const Phase phases[] = {{1, 256}, {9, 16}, {29, 4}, {5, 1}};
  for (const Phase& phase : phases) {
    if (tb.stop_requested()) return;
    Setup setup;
    setup.timing.value[tb::reg::kRcd] = setup.timing.value[tb::reg::kRas] + phase.rcd_over_ras;
    setup.starve_cap = phase.starve_cap;
    if (!start_with(tb, setup, "livelock_rcd_ras")) return;
    Latency latency(tb);
    LineSet lines;
    const int rows[] = {0x120, 0x121, 0x2a0};
    std::vector<uint64_t> partial_lines;
    const uint64_t start = tb.cycle;
    while (tb.cycle - start < 3000 && !tb.stop_requested()) {
      while (tb.axi.reads_outstanding() + tb.axi.writes_outstanding() < 16) {
        const uint64_t line = line_at(tb, 0, 0, 2, 1, rows[tb.rng() % 3], static_cast<int>(tb.rng() % 8));
        const int kind = static_cast<int>(tb.rng() % 10);
        if (kind < 4) {
          read_line(tb, static_cast<int>(tb.rng() % 8), line);
        } else if (kind < 8) {
          write_partial(tb, lines, 8 + static_cast<int>(tb.rng() % 4), line);
          partial_lines.push_back(line);
        } else if (!partial_lines.empty()) {
          // A read of a line behind a partial write makes its RMW read urgent
          read_line(tb, 12 + static_cast<int>(tb.rng() % 4), partial_lines[tb.rng() % partial_lines.size()]);
        }
      }
      tb.tick();
    }
    tb.progress("livelock_rcd_ras: T_RCD %d over T_RAS %d, STARVE_CAP %u, traffic stopped", setup.timing[tb::reg::kRcd],
                setup.timing[tb::reg::kRas], phase.starve_cap);
    finish(tb, lines, latency, "livelock_rcd_ras");
  }
}

namespace {

// A value of the field at or above the specification's minimum, mostly near
// the minimum and sometimes anywhere up to the field's largest value
uint32_t draw(std::mt19937_64& rng, uint32_t minimum, uint32_t largest) {
  uint32_t value = minimum;
  const int pick = static_cast<int>(rng() % 8);
  if (pick < 4)
    value = minimum + static_cast<uint32_t>(rng() % (minimum / 2 + 2));
  else if (pick < 6)
    value = minimum + static_cast<uint32_t>(rng() % (3 * minimum + 1));
  else
    value = minimum + static_cast<uint32_t>(rng() % (largest - minimum + 1));
  return std::min(value, largest);
}

}  // namespace

// Every timing register drawn within its field, at or above the minimum of the
// specification (the reset value, which is the JEDEC minimum converted), with
// mixed traffic over several banks and ranks
TB_TEST(random_timing) {
  using namespace tb::reg;
  Setup setup;

  // The Write data section limits T_WL to 16, and the write timings meet
  // their relations to it, or the enable is refused
  setup.timing.value[kWl] = draw(tb.rng, kTimingReset[kWl], 16);
  for (int i = 0; i < kTimingCount; ++i) {
    if (i == kWl) continue;
    uint32_t minimum = kTimingReset[i];
    if (i == kWtrS || i == kWtrL || i == kWr)
      minimum = std::max<uint32_t>(minimum, setup.timing.value[kWl] + write_relation(static_cast<Timing>(i)));
    setup.timing.value[i] = draw(tb.rng, minimum, 255);
  }
  setup.timing.refi = draw(tb.rng, tb::reg::kRefiReset, 0xffff);
  setup.timing.pd = draw(tb.rng, QZ_DMC_T_PD_RESET, 255);
  setup.same_bank = tb.rng() % 2;
  setup.pd_idle = tb.rng() % 2 ? 1 + static_cast<uint32_t>(tb.rng() % 64) : 0;

  // Odd seeds first offer the set with one write timing 1 to 3 cycles short
  // of its relation, which must be refused
  if (tb.options.seed % 2 == 1) {
    const Timing short_ones[] = {kWtrS, kWtrL, kWr};
    const Timing index = short_ones[tb.rng() % 3];
    Setup broken = setup;
    const uint32_t limit = setup.timing.value[kWl] + write_relation(index);
    broken.timing.value[index] = limit - 1 - static_cast<uint32_t>(tb.rng() % 3);
    std::printf("random_timing: %s set %u below T_WL + %d\n", kTimingName[index], broken.timing.value[index],
                write_relation(index));
    expect_enable_refused(tb, broken, "random_timing refused");
    if (tb.stop_requested()) return;
  }
  if (!start_with(tb, setup, "random_timing")) return;

  // Lines in two rows of four banks of every rank
  std::vector<uint64_t> places;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r)
      for (int b = 0; b < 4; ++b)
        for (int row = 0; row < 2; ++row) places.push_back(line_at(tb, s, r, 3 * b % 8, b % 4, 0x310 + 5 * row, 0));

  Latency latency(tb);
  LineSet lines;
  const uint64_t start = tb.cycle;
  while (tb.cycle - start < 4000 && !tb.stop_requested()) {
    while (tb.axi.reads_outstanding() + tb.axi.writes_outstanding() < 24) {
      const uint64_t line = places[tb.rng() % places.size()] + line_at(tb, 0, 0, 0, 0, 0, static_cast<int>(tb.rng() % 4));
      const int id = static_cast<int>(tb.rng() % 16);
      const int kind = static_cast<int>(tb.rng() % 10);
      if (kind < 4)
        read_line(tb, id, line);
      else if (kind < 7)
        write_full(tb, lines, id, line);
      else
        write_partial(tb, lines, id, line);
    }
    tb.tick();
  }
  tb.progress("random_timing: traffic stopped, %zu reads and %zu writes outstanding", tb.axi.reads_outstanding(),
              tb.axi.writes_outstanding());
  finish(tb, lines, latency, "random_timing");

  uint64_t refreshes = 0;
  uint64_t power_downs = 0;
  for (const auto& model : tb.ddr) {
    refreshes += model->stats().row_cmds[static_cast<int>(qz::RowCmd::kRefAb)] +
                 model->stats().row_cmds[static_cast<int>(qz::RowCmd::kRefSb)];
    power_downs += model->stats().row_cmds[static_cast<int>(qz::RowCmd::kPde)];
  }
  tb.progress("random_timing: %llu cycles, %llu REFs, %llu PDEs, %llu device-model violations",
              static_cast<unsigned long long>(tb.cycle), static_cast<unsigned long long>(refreshes),
              static_cast<unsigned long long>(power_downs), static_cast<unsigned long long>(tb.ddr_violations()));
}

namespace {

// Closest RD of a rank and PRE of a bank after a WR, as seen at the PHY ports
class WriteFloorWatch {
 public:
  explicit WriteFloorWatch(tb::Tb& tb)
      : tb_(tb),
        rank_write_(tb::kMaxSubch * 2, qz::kNever),
        bank_write_(tb::kMaxSubch * 2 * qz::kDdr5BanksPerRank, qz::kNever) {
    tb.on_tick = [this] { sample(); };
  }
  ~WriteFloorWatch() { tb_.on_tick = nullptr; }

  uint64_t shortest_read = qz::kNever;
  uint64_t shortest_pre = qz::kNever;
  uint64_t shortest_act = qz::kNever;
  uint64_t reads_near = 0;
  uint64_t pres_near = 0;
  uint64_t acts_near = 0;

  // A RD, a PRE and the next ACT of the bank after a PRE or an
  // auto-precharge count as near within these cycles of the WR
  uint64_t near = 0;
  uint64_t near_pre = 0;
  uint64_t near_act = 0;

 private:
  uint64_t& bank_write(int subch, int rank, int index) {
    return bank_write_[static_cast<size_t>((subch * 2 + rank) * qz::kDdr5BanksPerRank + index)];
  }

  void precharged(int subch, int rank, int index, uint64_t now) {
    const uint64_t write = bank_write(subch, rank, index);
    if (write == qz::kNever) return;
    shortest_pre = std::min(shortest_pre, now - write);
    if (now - write <= near_pre) ++pres_near;
  }

  void activated(int subch, int rank, int index, uint64_t now) {
    uint64_t& write = bank_write(subch, rank, index);
    if (write == qz::kNever) return;
    shortest_act = std::min(shortest_act, now - write);
    if (now - write <= near_act) ++acts_near;
    write = qz::kNever;
  }

  void sample() {
    const uint64_t now = tb_.cycle - 1;
    for (int s = 0; s < tb_.build.num_subch; ++s) {
      const qz::PhyOut& out = tb_.phy_pins.out[s];
      if (out.row_valid) {
        const auto cmd = static_cast<qz::RowCmd>(out.row_cmd);
        if (cmd == qz::RowCmd::kAct)
          activated(s, out.row_rank, out.row_bg * qz::kDdr5BanksPerGroup + out.row_bank, now);
        for (int index = 0; index < qz::kDdr5BanksPerRank; ++index) {
          const bool named = index == out.row_bg * qz::kDdr5BanksPerGroup + out.row_bank;
          const bool same_bank_index = index % qz::kDdr5BanksPerGroup == out.row_bank;
          if ((cmd == qz::RowCmd::kPre && named) || (cmd == qz::RowCmd::kPreSb && same_bank_index) ||
              cmd == qz::RowCmd::kPreAb)
            precharged(s, out.row_rank, index, now);
        }
      }
      if (!out.col_valid) continue;
      uint64_t& rank_write = rank_write_[static_cast<size_t>(s * 2 + out.col_rank)];
      const int index = out.col_bg * qz::kDdr5BanksPerGroup + out.col_bank;
      if (out.col_wr) {
        rank_write = now;
        bank_write(s, out.col_rank, index) = now;
      } else if (rank_write != qz::kNever) {
        shortest_read = std::min(shortest_read, now - rank_write);
        if (now - rank_write <= near) ++reads_near;
      }
    }
  }

  tb::Tb& tb_;
  std::vector<uint64_t> rank_write_;
  std::vector<uint64_t> bank_write_;
};

}  // namespace

// T_WTR_S, T_WTR_L and T_WR below their relations to T_WL, the case in
// which a read once returned a mix of old and new bytes, must be refused at
// the enable. At a set on the relations, reads follow writes of their own
// line and bank group back to back, and the device model checks that every
// RD of a rank and every PRE of a bank waits for the write data.
TB_TEST(timing_floor_wtr) {
  using namespace tb::reg;
  const char* name = "timing_floor_wtr";

  // The set of the known corruption case must be refused
  Setup broken;
  broken.timing.value[kWl] = 13;
  broken.timing.value[kWtrL] = 11;
  broken.timing.value[kWtrS] = 9;
  broken.timing.value[kWr] = 12;
  const bool refused = expect_enable_refused(tb, broken, "timing_floor_wtr refused");

  // So must a set one cycle short of a single relation, and one that meets
  // every relation exactly is taken. Skip the short sets where the enable
  // above was taken, so that the traffic still runs.
  Setup setup;
  setup.timing.value[kWl] = 13;
  for (Timing index : {kWtrS, kWtrL, kWr}) setup.timing.value[index] = 13 + write_relation(index);
  for (Timing index : {kWtrS, kWtrL, kWr}) {
    if (tb.stop_requested()) return;
    if (!refused) break;
    Setup one_short = setup;
    --one_short.timing.value[index];
    char text[64];
    std::snprintf(text, sizeof text, "timing_floor_wtr %s one short", kTimingName[index]);
    expect_enable_refused(tb, one_short, text);
  }
  if (!start_with(tb, setup, name)) return;
  const uint64_t floor = setup.timing[kWl] + 3;

  WriteFloorWatch watch(tb);
  watch.near = setup.timing[kWtrS] + 4;
  watch.near_pre = setup.timing[kWr] + 4;
  watch.near_act = setup.timing[kWr] + setup.timing[kRp] + 4;
  Latency latency(tb);
  LineSet lines;

  // Sweep a read of a written line from 0 to 39 cycles behind its write
  const int last_subch = tb.build.num_subch - 1;
  const int last_rank = tb.build.num_ranks - 1;
  for (int spacing = 0; spacing < 40 && !tb.stop_requested(); ++spacing) {
    for (int kind = 0; kind < 2; ++kind) {
      const uint64_t line = line_at(tb, spacing % 2 ? last_subch : 0, spacing % 3 ? 0 : last_rank, 4, kind,
                                    0x1c0 + spacing % 2, spacing % 8);
      if (kind == 0)
        write_full(tb, lines, 1, line);
      else
        write_partial(tb, lines, 2, line);

      // A second line in the bank group and one in another bank group of the rank
      const uint64_t same_group = line ^ line_at(tb, 0, 0, 0, 1, 0, 0);
      const uint64_t other_group = line ^ line_at(tb, 0, 0, 1, 0, 0, 0);
      tb.run(static_cast<uint64_t>(spacing));
      read_line(tb, 3, line);
      read_line(tb, 4, same_group);
      read_line(tb, 5, other_group);
    }
    tb.drain(20000);
  }
  tb.progress("%s: spacing sweep done, shortest WR to RD of the rank %lld cycles, WR to PRE of the bank %lld cycles",
              name, watch.shortest_read == qz::kNever ? -1ll : static_cast<long long>(watch.shortest_read),
              watch.shortest_pre == qz::kNever ? -1ll : static_cast<long long>(watch.shortest_pre));

  // Back to back writes and reads of a few lines in two bank groups, two rows
  // per bank so that PREs and auto-precharges follow the WRs
  std::vector<uint64_t> places;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r)
      for (int bg : {2, 3})
        for (int bank = 0; bank < 2; ++bank)
          for (int row = 0; row < 2; ++row) places.push_back(line_at(tb, s, r, bg, bank, 0x2e0 + 9 * row, 0));
  const uint64_t start = tb.cycle;
  while (tb.cycle - start < 4000 && !tb.stop_requested()) {
    while (tb.axi.reads_outstanding() + tb.axi.writes_outstanding() < 24) {
      const uint64_t line = places[tb.rng() % places.size()] + line_at(tb, 0, 0, 0, 0, 0, static_cast<int>(tb.rng() % 2));
      const int id = static_cast<int>(tb.rng() % 16);
      const int kind = static_cast<int>(tb.rng() % 10);
      if (kind < 3) {
        write_full(tb, lines, id, line);
        read_line(tb, (id + 1) % 16, line);
      } else if (kind < 5) {
        write_partial(tb, lines, id, line);
        read_line(tb, (id + 1) % 16, line);
      } else if (kind < 8) {
        read_line(tb, id, line);
      } else {
        write_full(tb, lines, id, line);
      }
    }
    tb.tick();
  }
  tb.progress("%s: traffic stopped, %zu reads and %zu writes outstanding", name, tb.axi.reads_outstanding(),
              tb.axi.writes_outstanding());
  finish(tb, lines, latency, name);

  tb.progress("%s: shortest WR to RD of the rank %lld cycles, WR to PRE of the bank %lld cycles, WR to ACT of the "
              "bank %lld cycles, end of write data T_WL + 3 = %llu",
              name, watch.shortest_read == qz::kNever ? -1ll : static_cast<long long>(watch.shortest_read),
              watch.shortest_pre == qz::kNever ? -1ll : static_cast<long long>(watch.shortest_pre),
              watch.shortest_act == qz::kNever ? -1ll : static_cast<long long>(watch.shortest_act),
              static_cast<unsigned long long>(floor));
  tb.progress("%s: %llu RDs within %llu, %llu PREs within %llu and %llu ACTs within %llu cycles of a WR, %llu "
              "device-model violations",
              name, static_cast<unsigned long long>(watch.reads_near), static_cast<unsigned long long>(watch.near),
              static_cast<unsigned long long>(watch.pres_near), static_cast<unsigned long long>(watch.near_pre),
              static_cast<unsigned long long>(watch.acts_near), static_cast<unsigned long long>(watch.near_act),
              static_cast<unsigned long long>(tb.ddr_violations()));

  // The traffic must bring RDs and row commands close to their timings, or it shows nothing
  tb.check(watch.reads_near > 0, "%s: no RD came within %llu cycles of a WR of its rank", name,
           static_cast<unsigned long long>(watch.near));
  tb.check(watch.pres_near + watch.acts_near > 0,
           "%s: no PRE came within %llu cycles and no ACT within %llu cycles of a WR to its bank", name,
           static_cast<unsigned long long>(watch.near_pre), static_cast<unsigned long long>(watch.near_act));
}
