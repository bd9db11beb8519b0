// Power-down and start-up refresh tests

#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <vector>

#include "adr_util.h"
#include "ref_power.h"

using namespace tests;

namespace {

constexpr int kRanks = 4;

// Row commands of every rank seen on the PHY, with the refresh debt that the
// device model showed in the cycle before each command
class RankWatch {
 public:
  struct Rank {
    uint64_t pde = 0;
    uint64_t pdx = 0;
    uint64_t refs = 0;
    uint64_t sre = 0;
    uint64_t last_pdx = qz::kNever;
    bool woke_idle = false;
  };

  explicit RankWatch(tb::Tb& tb) : tb_(tb) {
    snapshot();
    tb_.on_tick = [this] { sample(); };
  }
  ~RankWatch() {
    tb_.on_tick = nullptr;
    tb_.axi.on_read_done = nullptr;
  }

  // Check every PDE and PDX against the power expectation of the reference
  // model, fed with the host lines and the PHY commands of each cycle
  void expect_power(uint32_t pd_idle) {
    expect = std::make_unique<qz::PowerExpect>(tb_.build, drain_settings(tb_), static_cast<int>(pd_idle),
                                               phy_read_latency(tb_), tb_.cycle);
    tb_.axi.on_read_done = [this](const tb::ReadPtr& txn) {
      for (const auto& group : txn->groups)
        if (!tb_.ref.line_decerr(group.line)) expect->answered(where(group.line), tb_.cycle);
    };
  }
  std::unique_ptr<qz::PowerExpect> expect;

  // With no host traffic, a rank may leave power-down only for a refresh that
  // is due, so the REF after such a PDX must find a debt of at least one
  bool idle = false;

  // Called at a REF with the debt before it; returns false to flag it
  std::function<bool(int subch, int rank, int debt)> on_refresh;
  int flagged = 0;

  Rank& rank(int subch, int rank) { return ranks_[2 * subch + rank]; }

 private:
  void snapshot() {
    for (int s = 0; s < tb_.build.num_subch; ++s)
      for (int r = 0; r < tb_.build.num_ranks; ++r) debt_[2 * s + r] = tb_.ddr[s]->refresh_debt(r);
  }

  qz::DramAddr where(uint64_t line) const { return qz::map_line(tb_.build, line, tb_.ref.bg_hash()); }

  // Lines of a burst below the capacity
  std::vector<uint64_t> lines_of(uint64_t addr, int len, int size, int burst) const {
    std::set<uint64_t> lines;
    for (const qz::BeatLanes& beat :
         qz::burst_beats(addr, len, size, static_cast<qz::Burst>(burst), tb_.build.data_bytes))
      if (!tb_.ref.line_decerr(beat.addr / qz::kLineBytes)) lines.insert(beat.addr / qz::kLineBytes);
    return std::vector<uint64_t>(lines.begin(), lines.end());
  }

  // Host lines reach the model when their write data or read address is
  // taken, and the PHY commands in command order
  void feed() {
    const tb::AxiPins& pins = tb_.axi_pins;
    if (pins.awvalid && pins.awready) aw_lines_.push_back(lines_of(pins.awaddr, pins.awlen, pins.awsize, pins.awburst));
    if (pins.wvalid && pins.wready && pins.wlast) ++w_done_;
    for (; w_done_ > 0 && !aw_lines_.empty(); --w_done_) {
      for (uint64_t line : aw_lines_.front()) expect->accepted(where(line), true, tb_.cycle);
      aw_lines_.pop_front();
    }
    if (pins.arvalid && pins.arready)
      for (uint64_t line : lines_of(pins.araddr, pins.arlen, pins.arsize, pins.arburst))
        expect->accepted(where(line), false, tb_.cycle);
    for (int s = 0; s < tb_.build.num_subch; ++s) {
      const qz::PhyOut& out = tb_.phy_pins.out[s];
      if (out.row_valid)
        expect->command(qz::PowerCommand{s, out.row_rank, out.row_cmd, false, out.row_bg, out.row_bank, out.row_row, 0},
                        tb_.cycle);
      if (out.col_valid)
        expect->command(qz::PowerCommand{s, out.col_rank, 0, out.col_wr, out.col_bg, out.col_bank, 0, out.col_col},
                        tb_.cycle);
    }
    expect->end_cycle(tb_.cycle, tb_.misc.adr_req);
    for (const std::string& text : expect->take_errors()) tb_.error("%s", text.c_str());
  }

  void sample() {
    if (expect) feed();
    for (int s = 0; s < tb_.build.num_subch; ++s) {
      const qz::PhyOut& out = tb_.phy_pins.out[s];
      if (!out.row_valid) continue;
      const int index = 2 * s + out.row_rank;
      Rank& entry = ranks_[index];
      switch (static_cast<qz::RowCmd>(out.row_cmd)) {
        case qz::RowCmd::kPde:
          ++entry.pde;
          break;
        case qz::RowCmd::kPdx:
          ++entry.pdx;
          entry.last_pdx = tb_.cycle;
          entry.woke_idle = idle;
          break;
        case qz::RowCmd::kSre:
          ++entry.sre;
          break;
        case qz::RowCmd::kRefAb:
        case qz::RowCmd::kRefSb:
          ++entry.refs;
          if (entry.woke_idle)
            tb_.check(debt_[index] >= 1, "subchannel %d rank %d left power-down for a REF at debt %d, a pull-in", s,
                      out.row_rank, debt_[index]);
          entry.woke_idle = false;
          if (on_refresh && !on_refresh(s, out.row_rank, debt_[index])) ++flagged;
          break;
        default:
          break;
      }
    }
    snapshot();
  }

  tb::Tb& tb_;
  std::array<Rank, kRanks> ranks_{};
  std::array<int, kRanks> debt_{};
  std::deque<std::vector<uint64_t>> aw_lines_;
  int w_done_ = 0;
};

// Wait until the device models show every rank in power-down
bool wait_all_power_down(tb::Tb& tb, uint64_t limit, const char* what) {
  return tb.wait_for([&] { return ranks_in_power_down(tb) == rank_bits(tb); }, limit, what);
}

// Entries, exits and sleep of every rank as the power model saw them
void print_power(tb::Tb& tb, const RankWatch& watch, const char* name) {
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r) {
      const qz::PowerExpect::RankStats& stats = watch.expect->stats(s, r);
      tb.progress("%s: subchannel %d rank %d, %llu PDE, %llu PDX (%llu for requests, %llu for refreshes), in "
                  "power-down %llu cycles",
                  name, s, r, static_cast<unsigned long long>(stats.pde), static_cast<unsigned long long>(stats.pdx),
                  static_cast<unsigned long long>(stats.request_wakes),
                  static_cast<unsigned long long>(stats.refresh_wakes),
                  static_cast<unsigned long long>(stats.asleep_cycles));
    }
}

}  // namespace

// Idle ranks enter power-down, and a request, a refresh that falls due and an
// ADR each bring them out; the device model checks every entry and exit rule
TB_TEST(power_down) {
  tb::StartConfig config;
  config.pd_idle = 16;
  if (!tb.start(config)) return;
  RankWatch watch(tb);
  watch.expect_power(config.pd_idle);
  LineSet lines;
  for (int i = 0; i < 64; ++i) write_full(tb, lines, i % 8, 0x21000 + i);
  tb.drain();
  read_back(tb, lines);
  tb.wait_idle_status();

  // Every idle rank goes down, and STATUS.POWER_DOWN shows it
  if (!wait_all_power_down(tb, 4000, "every rank in power-down")) return;
  uint32_t shown = 0;
  for (int tries = 0; tries < 4 && shown != rank_bits(tb); ++tries)
    shown = (tb.reg_read(tb::reg::kStatus) & QZ_DMC_STATUS_POWER_DOWN_MASK) >> 12;
  tb.check(shown == rank_bits(tb), "STATUS.POWER_DOWN 0x%x with every rank in power-down, expected 0x%x", shown,
           rank_bits(tb));
  tb.progress("power_down: every rank in power-down at cycle %llu", static_cast<unsigned long long>(tb.cycle));

  // The next request of a rank wakes it
  for (int s = 0; s < tb.build.num_subch && !tb.stop_requested(); ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r) {
      if (!wait_all_power_down(tb, 4000, "every rank back in power-down")) return;
      const uint64_t before = watch.rank(s, r).pdx;
      const uint64_t line = line_at(tb, s, r, 2, 1, 0x40 + r, 3);
      const uint64_t issued = tb.cycle;
      if (tb.rng() % 2)
        read_line(tb, 1, line);
      else
        write_full(tb, lines, 1, line);
      tb.drain();
      tb.wait_idle_status();
      tb.check(watch.rank(s, r).pdx > before, "subchannel %d rank %d: request served without a PDX", s, r);
      tb.progress("power_down: request to subchannel %d rank %d done %llu cycles after it was queued", s, r,
                  static_cast<unsigned long long>(tb.cycle - issued));
    }

  // Refreshes that fall due wake the ranks, and nothing else does
  if (!wait_all_power_down(tb, 4000, "every rank back in power-down")) return;
  watch.idle = true;
  std::array<uint64_t, kRanks> refs_before{};
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r) refs_before[2 * s + r] = watch.rank(s, r).refs;
  const int intervals = 8;
  tb.run(intervals * tb::reg::kRefiReset);
  watch.idle = false;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r) {
      const uint64_t refs = watch.rank(s, r).refs - refs_before[2 * s + r];
      tb.progress("power_down: subchannel %d rank %d, %llu REFs, %llu PDE, %llu PDX in %d idle intervals", s, r,
                  static_cast<unsigned long long>(refs), static_cast<unsigned long long>(watch.rank(s, r).pde),
                  static_cast<unsigned long long>(watch.rank(s, r).pdx), intervals);
      tb.check(refs >= intervals - 5, "subchannel %d rank %d: %llu REFs in %d idle intervals", s, r,
               static_cast<unsigned long long>(refs), intervals);
    }

  // ADR wakes the ranks and puts them into self-refresh
  if (!wait_all_power_down(tb, 4000, "every rank in power-down before ADR")) return;
  if (adr_raise(tb, 20000, "power_down") == qz::kNever) return;
  check_adr_done(tb, lines, "power_down");
  adr_release(tb, "power_down");
  if (!wait_all_power_down(tb, 8000, "every rank in power-down after ADR")) return;
  read_back(tb, lines);
  print_power(tb, watch, "power_down");
}

// The first 5,000 cycles after enable, with writes already waiting: no
// pull-in refresh while host work for the rank waits
TB_TEST(startup_refresh) {
  tb.reset();
  const int window = 5000;
  LineSet lines;
  std::vector<tb::WritePtr> writes;
  uint64_t next_line = 0x44000;
  auto queue_write = [&] {
    const uint64_t line = next_line++;
    writes.push_back(tb.axi.write_line(static_cast<int>(line % 16), line, tb::random_line(tb.rng)));
    lines.insert(line);
  };
  for (int i = 0; i < 256; ++i) queue_write();

  // Host work waits for a rank while a write to it has not had its B
  auto waiting = [&](int subch, int rank) {
    for (const auto& write : writes)
      if (write->b_cycle == qz::kNever) {
        const qz::DramAddr dram = qz::map_line(tb.build, write->addr / qz::kLineBytes, tb.ref.bg_hash());
        if (dram.subch == subch && dram.rank == rank) return true;
      }
    return false;
  };

  RankWatch watch(tb);
  int refreshes = 0;
  watch.on_refresh = [&](int subch, int rank, int debt) {
    ++refreshes;
    if (debt >= 1 || !waiting(subch, rank)) return true;
    tb.error("subchannel %d rank %d: REF at debt %d while host writes to the rank wait, a pull-in", subch, rank, debt);
    return false;
  };

  tb::StartConfig config;
  config.wait_running = false;
  if (!tb.start(config)) return;
  const uint64_t enabled = tb.cycle;
  std::vector<uint64_t> busy_before;
  for (int s = 0; s < tb.build.num_subch; ++s) busy_before.push_back(tb.bus_busy(s));
  uint64_t running = qz::kNever;
  while (tb.cycle - enabled < static_cast<uint64_t>(window) && !tb.stop_requested()) {
    while (tb.axi.writes_outstanding() < 192) queue_write();
    tb.run(50);
    if (running == qz::kNever && (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusRunning)) running = tb.cycle;
  }
  double busy = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) busy += static_cast<double>(tb.bus_busy(s) - busy_before[s]);
  const double cycles = static_cast<double>(tb.cycle - enabled);
  const int window_refreshes = refreshes;
  std::printf("startup_refresh: %d REFs in the first %.0f cycles after enable, running from cycle %llu after "
              "enable, data-bus efficiency %.1f%% of the window, %.1f%% from running\n",
              window_refreshes, cycles, static_cast<unsigned long long>(running == qz::kNever ? 0 : running - enabled),
              100.0 * busy / (cycles * tb.build.num_subch),
              running == qz::kNever ? 0.0 : 100.0 * busy / ((tb.cycle - running) * static_cast<double>(tb.build.num_subch)));
  tb.check(running != qz::kNever, "STATUS.RUNNING not set within %d cycles of enable", window);

  // Keep the writes coming until every rank has had a REF under load, so the
  // check also meets refreshes that are due
  const int ranks = tb.build.num_subch * tb.build.num_ranks;
  while (refreshes < window_refreshes + ranks && tb.cycle - enabled < 4ull * window && !tb.stop_requested()) {
    while (tb.axi.writes_outstanding() < 192) queue_write();
    tb.run(50);
  }

  // Keep checking the REFs while the queued writes drain and read back
  tb.drain();
  read_back(tb, lines);
  tb.progress("startup_refresh: %d REFs in the whole run", refreshes);
  tb.check(watch.flagged == 0, "%d pull-in refreshes while host work waited", watch.flagged);
}

// Traffic to rank 0 alone leaves rank 1 of each subchannel in power-down,
// apart from the refreshes that fall due
TB_TEST(power_down_per_rank) {
  const uint32_t pd_idle = 16;
  tb.check(tb.build.num_ranks == 2, "power_down_per_rank needs two ranks per subchannel");
  if (tb.build.num_ranks != 2) return;
  tb::StartConfig config;
  config.pd_idle = pd_idle;
  if (!tb.start(config)) return;
  RankWatch watch(tb);
  watch.expect_power(pd_idle);
  if (!wait_all_power_down(tb, 4000, "every rank in power-down")) return;
  tb.progress("power_down_per_rank: every rank in power-down, traffic to rank 0 starts");

  // Each wake of rank 1 lasts no longer than a refresh and the idle count
  const uint64_t wake_limit = tb::reg::kTimingReset[tb::reg::kXp] + tb::reg::kTimingReset[tb::reg::kRp] +
                              tb::reg::kTimingReset[tb::reg::kRfc] + pd_idle + qz::PowerExpect::kSlack;
  std::array<uint64_t, 2> awake_since{qz::kNever, qz::kNever};
  std::array<uint64_t, 2> longest_wake{0, 0};
  std::array<uint64_t, 2> asleep{0, 0};
  LineSet lines;
  const uint64_t start = tb.cycle;
  const uint64_t cycles = 16 * tb::reg::kRefiReset;
  while (tb.cycle - start < cycles && !tb.stop_requested()) {
    while (tb.axi.reads_outstanding() + tb.axi.writes_outstanding() < 24) {
      const int subch = static_cast<int>(tb.rng() % tb.build.num_subch);
      const uint64_t line = line_at(tb, subch, 0, static_cast<int>(tb.rng() % 8), static_cast<int>(tb.rng() % 4),
                                    static_cast<int>(tb.rng() % 64), static_cast<int>(tb.rng() % 64));
      const int id = static_cast<int>(tb.rng() % 16);
      const int kind = static_cast<int>(tb.rng() % 4);
      if (kind < 2)
        read_line(tb, id, line);
      else if (kind == 2)
        write_full(tb, lines, id, line);
      else
        write_partial(tb, lines, id, line);
    }
    tb.tick();
    for (int s = 0; s < tb.build.num_subch; ++s) {
      if (tb.ddr[s]->in_power_down(1)) {
        ++asleep[s];
        if (awake_since[s] != qz::kNever)
          longest_wake[s] = std::max(longest_wake[s], tb.cycle - awake_since[s]);
        awake_since[s] = qz::kNever;
      } else if (awake_since[s] == qz::kNever) {
        awake_since[s] = tb.cycle;
      }
      if (awake_since[s] != qz::kNever && tb.cycle - awake_since[s] == wake_limit + 1)
        tb.error("power_down_per_rank: subchannel %d rank 1 awake for %llu cycles from cycle %llu, limit %llu", s,
                 static_cast<unsigned long long>(wake_limit + 1), static_cast<unsigned long long>(awake_since[s]),
                 static_cast<unsigned long long>(wake_limit));
    }
  }

  const uint64_t elapsed = tb.cycle - start;
  for (int s = 0; s < tb.build.num_subch; ++s) {
    const qz::PowerExpect::RankStats& stats = watch.expect->stats(s, 1);
    tb.progress("power_down_per_rank: subchannel %d rank 1 in power-down %llu of %llu cycles (%.1f%%), %llu PDX, "
                "%llu for refreshes, longest wake %llu cycles (limit %llu)",
                s, static_cast<unsigned long long>(asleep[s]), static_cast<unsigned long long>(elapsed),
                100.0 * static_cast<double>(asleep[s]) / static_cast<double>(elapsed),
                static_cast<unsigned long long>(stats.pdx), static_cast<unsigned long long>(stats.refresh_wakes),
                static_cast<unsigned long long>(longest_wake[s]), static_cast<unsigned long long>(wake_limit));
    tb.check(stats.request_wakes == 0, "power_down_per_rank: subchannel %d rank 1 woken %llu times for requests", s,
             static_cast<unsigned long long>(stats.request_wakes));
  }
  tb.drain();
  read_back(tb, lines);
  print_power(tb, watch, "power_down_per_rank");
}
