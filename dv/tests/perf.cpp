// Performance and refresh tests

#include <algorithm>

#include "test_util.h"

using namespace tests;

namespace {

constexpr uint64_t kWarmup = 3000;
constexpr uint64_t kWindow = 20000;

// Keep a read stream going for the warm-up and the window, and report the data-bus share
bool measure(tb::Tb& tb, const char* name, double target, const std::function<void()>& feed) {
  tb.print_timing_set();
  for (uint64_t i = 0; i < kWarmup && !tb.stop_requested(); ++i) {
    feed();
    tb.tick();
  }
  std::vector<uint64_t> busy_start;
  for (int s = 0; s < tb.build.num_subch; ++s) busy_start.push_back(tb.bus_busy(s));
  const uint64_t beats_start = tb.axi.r_beats;
  const uint64_t start = tb.cycle;
  for (uint64_t i = 0; i < kWindow && !tb.stop_requested(); ++i) {
    feed();
    tb.tick();
  }
  const double elapsed = static_cast<double>(tb.cycle - start);
  uint64_t busy_total = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) {
    const uint64_t busy = tb.bus_busy(s) - busy_start[s];
    busy_total += busy;
    std::printf("%s: subchannel %d data bus busy %llu of %.0f cycles, %.1f%% (target %.0f%%)\n", name, s,
                static_cast<unsigned long long>(busy), elapsed, 100.0 * busy / elapsed, 100.0 * target);
  }
  const double efficiency = busy_total / (elapsed * tb.build.num_subch);
  const double lines_per_cycle = (tb.axi.r_beats - beats_start) * tb.build.data_bytes / 64.0 / elapsed;
  std::printf("%s: total %.1f%% (target %.0f%%), %.3f lines per cycle on R\n", name, 100.0 * efficiency, 100.0 * target,
              lines_per_cycle);
  tb.check(efficiency >= target, "%s efficiency %.1f%% below the %.0f%% target", name, 100.0 * efficiency, 100.0 * target);
  return efficiency >= target;
}

}  // namespace

// Sequential reads from a single ID, with same-bank refresh
TB_TEST(perf_seq_read) {
  tb::StartConfig config;
  config.same_bank_refresh = true;
  if (!tb.start(config)) return;
  no_backpressure(tb);
  uint64_t next_line = 0x100000;
  const int burst_lines = 4096 / 64;
  measure(tb, "perf_seq_read", 0.90, [&] {
    if (tb.axi.queued_ar() < 2 && tb.axi.reads_outstanding() < 6) {
      tb.axi.read_lines(0, next_line, burst_lines);
      next_line += burst_lines;
    }
  });
  tb.drain();
}

// Random single-line reads across every bank, from many IDs
TB_TEST(perf_rand_read) {
  tb::StartConfig config;
  config.same_bank_refresh = true;
  if (!tb.start(config)) return;
  no_backpressure(tb);
  const uint64_t lines = 1ull << 22;
  measure(tb, "perf_rand_read", 0.60, [&] {
    while (tb.axi.queued_ar() < 2 && tb.axi.reads_outstanding() < 128)
      tb.axi.read_lines(static_cast<int>(tb.rng() % 64), tb.rng() % lines, 1);
  });
  tb.drain();
}

namespace {

// Saturating reads and writes to one bank index while the device model checks the refresh debt
void refresh_debt(tb::Tb& tb, bool same_bank) {
  tb::StartConfig config;
  config.same_bank_refresh = same_bank;
  if (!tb.start(config)) return;
  no_backpressure(tb);
  const int bank = 2;
  const uint64_t cycles = 8 * tb::reg::kRefiReset * 2;
  const uint64_t start = tb.cycle;
  int worst_debt = 0;
  while (tb.cycle - start < cycles && !tb.stop_requested()) {
    while (tb.axi.queued_ar() + tb.axi.queued_aw() < 4 && tb.axi.reads_outstanding() + tb.axi.writes_outstanding() < 96) {
      const int subch = static_cast<int>(tb.rng() % tb.build.num_subch);
      const int rank = static_cast<int>(tb.rng() % tb.build.num_ranks);
      const uint64_t line = line_at(tb, subch, rank, static_cast<int>(tb.rng() % 8), bank, static_cast<int>(tb.rng() % 4096),
                                    static_cast<int>(tb.rng() % 64));
      if (tb.rng() % 4 == 0) {
        tb.axi.write_line(static_cast<int>(tb.rng() % 64), line, tb::random_line(tb.rng));
      } else {
        read_line(tb, static_cast<int>(tb.rng() % 64), line);
      }
    }
    tb.tick();
    for (int s = 0; s < tb.build.num_subch; ++s)
      for (int r = 0; r < tb.build.num_ranks; ++r) worst_debt = std::max(worst_debt, tb.ddr[s]->refresh_debt(r));
  }
  tb.drain();
  uint64_t refreshes = 0;
  for (const auto& model : tb.ddr)
    refreshes += model->stats().row_cmds[same_bank ? 6 : 5];
  tb.progress("refresh: %llu %s commands, worst debt %d intervals (limit 5)", static_cast<unsigned long long>(refreshes),
              same_bank ? "REFsb" : "REFab", worst_debt);
  tb.check(refreshes > 0, "no refresh command issued");
  tb.check(worst_debt <= 5, "refresh debt reached %d intervals", worst_debt);
}

}  // namespace

TB_TEST(r3_refresh_samebank) { refresh_debt(tb, true); }

TB_TEST(r3_refresh_allbank) { refresh_debt(tb, false); }
