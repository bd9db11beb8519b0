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
  Setup setup;
  // The Write data section limits T_WL to 16
  for (int i = 0; i < tb::reg::kTimingCount; ++i)
    setup.timing.value[i] = draw(tb.rng, tb::reg::kTimingReset[i], i == tb::reg::kWl ? 16 : 255);
  setup.timing.refi = draw(tb.rng, tb::reg::kRefiReset, 0xffff);
  setup.timing.pd = draw(tb.rng, QZ_DMC_T_PD_RESET, 255);
  setup.same_bank = tb.rng() % 2;
  setup.pd_idle = tb.rng() % 2 ? 1 + static_cast<uint32_t>(tb.rng() % 64) : 0;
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
