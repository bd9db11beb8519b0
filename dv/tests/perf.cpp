// Performance and refresh tests

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <vector>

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

namespace {

// ACT and PRE pairs of the refresh of neighbor rows and of sweeps, counted
// per subchannel from the PHY. A pair is an ACT whose bank is closed again with
// no RD or WR in between. The scheduler can give such a pair too, when it
// closes a row opened for a request that another request overtook, but a
// neighbor refresh activates rows P - 2, P - 1, P + 1 and P + 2 of one bank
// in turn and a sweep every row in order. Pairs that follow each other in a
// bank with rows one or two apart are counted as mitigation.
class MitigationPairs {
 public:
  explicit MitigationPairs(tb::Tb& tb)
      : tb_(tb), banks_(tb.build.num_subch), pairs_(tb.build.num_subch, 0), other_(tb.build.num_subch, 0) {
    tb_.on_tick = [this] { sample(); };
  }
  ~MitigationPairs() { tb_.on_tick = nullptr; }

  uint64_t pairs(int subch) const { return pairs_[subch]; }
  uint64_t other(int subch) const { return other_[subch]; }

 private:
  struct Bank {
    bool open = false;
    bool column = false;
    int row = 0;
    int last_pair_row = -1;  // row of the previous ACT of the bank when it was a pair
    bool last_counted = false;
  };

  static int bank_key(int rank, int bg, int bank) { return (rank * 8 + bg) * 4 + bank; }

  void close(int subch, int key) {
    Bank& bank = banks_[subch][key];
    if (!bank.open) return;
    bank.open = false;
    if (bank.column) {
      bank.last_pair_row = -1;
      return;
    }
    const int step = bank.last_pair_row < 0 ? 0 : std::abs(bank.row - bank.last_pair_row);
    if (step == 1 || step == 2) {
      pairs_[subch] += bank.last_counted ? 1 : 2;
      if (!bank.last_counted) --other_[subch];
      bank.last_counted = true;
    } else {
      ++other_[subch];
      bank.last_counted = false;
    }
    bank.last_pair_row = bank.row;
  }

  void sample() {
    for (int s = 0; s < tb_.build.num_subch; ++s) {
      const qz::PhyOut& out = tb_.phy_pins.out[s];
      if (out.row_valid) {
        const int rank = out.row_rank;
        switch (static_cast<qz::RowCmd>(out.row_cmd)) {
          case qz::RowCmd::kAct: {
            Bank& bank = banks_[s][bank_key(rank, out.row_bg, out.row_bank)];
            bank.open = true;
            bank.column = false;
            bank.row = out.row_row;
            break;
          }
          case qz::RowCmd::kPre:
            close(s, bank_key(rank, out.row_bg, out.row_bank));
            break;
          case qz::RowCmd::kPreSb:
            for (int g = 0; g < 8; ++g) close(s, bank_key(rank, g, out.row_bank));
            break;
          case qz::RowCmd::kPreAb:
            for (int g = 0; g < 8; ++g)
              for (int b = 0; b < 4; ++b) close(s, bank_key(rank, g, b));
            break;
          default:
            break;
        }
      }
      if (out.col_valid) {
        const int key = bank_key(out.col_rank, out.col_bg, out.col_bank);
        Bank& bank = banks_[s][key];
        bank.column = true;
        if (out.col_ap) close(s, key);
      }
    }
  }

  tb::Tb& tb_;
  std::vector<std::map<int, Bank>> banks_;
  std::vector<uint64_t> pairs_;
  std::vector<uint64_t> other_;  // pairs of the scheduler, for the printout
};

}  // namespace

// Neighbor-refresh cost of random traffic over every bank, at the default
// RH_THRESHOLD and RH_WINDOW, over two whole windows. Each mitigation ACT and
// PRE pair is charged one row cycle, max(T_RC, T_RAS + T_RP), of its
// subchannel's data bus, which is the most it can take from the bus.
TB_TEST(perf_rh_window) {
  const char* name = "perf_rh_window";
  if (!tb.start()) return;
  no_backpressure(tb);
  tb.print_timing_set();
  const uint64_t window = tb.reg_read(QZ_DMC_RH_WINDOW);
  const uint32_t threshold = tb.reg_read(QZ_DMC_RH_THRESHOLD);
  const uint64_t cycles = 2 * window;
  const uint64_t row_cycle = std::max(tb::reg::kTimingReset[tb::reg::kRc],
                                      tb::reg::kTimingReset[tb::reg::kRas] + tb::reg::kTimingReset[tb::reg::kRp]);
  std::printf("%s: RH_THRESHOLD %u, RH_WINDOW %llu cycles, run of %llu cycles, row cycle %llu\n", name, threshold,
              static_cast<unsigned long long>(window), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(row_cycle));

  MitigationPairs pairs(tb);
  std::vector<uint64_t> busy_start;
  for (int s = 0; s < tb.build.num_subch; ++s) busy_start.push_back(tb.bus_busy(s));
  const uint64_t lines = tb.ref.capacity_bytes() / qz::kLineBytes;
  const uint64_t start = tb.cycle;
  const auto wall_start = std::chrono::steady_clock::now();
  uint64_t issued = 0;
  auto mitigation_pairs = [&] {
    uint64_t total = 0;
    for (int s = 0; s < tb.build.num_subch; ++s) total += pairs.pairs(s);
    return total;
  };
  while (tb.cycle - start < cycles && !tb.stop_requested()) {
    while (tb.axi.queued_ar() + tb.axi.queued_aw() < 4 && tb.axi.reads_outstanding() + tb.axi.writes_outstanding() < 64) {
      const uint64_t line = tb.rng() % lines;
      if (tb.rng() % 4 == 0)
        tb.axi.write_line(static_cast<int>(issued % 64), line, tb::random_line(tb.rng));
      else
        read_line(tb, static_cast<int>(issued % 64), line);
      ++issued;
    }
    tb.tick();
    if ((tb.cycle - start) % 250000 == 0) {
      const double seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
      tb.progress("%s: %llu of %llu cycles, %llu mitigation pairs, %.0f cycles per second", name,
                  static_cast<unsigned long long>(tb.cycle - start), static_cast<unsigned long long>(cycles),
                  static_cast<unsigned long long>(mitigation_pairs()), static_cast<double>(tb.cycle - start) / seconds);
    }
  }
  const uint64_t elapsed = tb.cycle - start;
  uint64_t busy = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) busy += tb.bus_busy(s) - busy_start[s];
  uint32_t refreshes = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) refreshes += tb.reg_read(tb::reg::rh_mitig_count(s));
  const uint32_t sweeps = tb.reg_read(QZ_DMC_RH_SWEEP_COUNT);
  const double bus_cycles = static_cast<double>(elapsed) * tb.build.num_subch;
  const double cost = static_cast<double>(mitigation_pairs() * row_cycle) / bus_cycles;
  uint64_t other = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) other += pairs.other(s);
  std::printf("%s: %llu cycles, data bus busy %.1f%%, %llu mitigation ACT and PRE pairs (RH_MITIG_COUNT %u, "
              "RH_SWEEP_COUNT 0x%08x), %llu other pairs with no column command\n",
              name, static_cast<unsigned long long>(elapsed), 100.0 * static_cast<double>(busy) / bus_cycles,
              static_cast<unsigned long long>(mitigation_pairs()), refreshes, sweeps,
              static_cast<unsigned long long>(other));
  std::printf("%s: mitigation takes %.3f%% of the data-bus cycles, target 3%%\n", name, 100.0 * cost);
  tb.check(elapsed >= cycles, "%s: the run ended after %llu of %llu cycles", name, static_cast<unsigned long long>(elapsed),
           static_cast<unsigned long long>(cycles));
  tb.check(cost <= 0.03, "%s: mitigation takes %.3f%% of the data-bus cycles, above the 3%% target", name, 100.0 * cost);
  tb.drain();
}
