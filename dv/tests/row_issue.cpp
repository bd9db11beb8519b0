// Row issue tests

#include <algorithm>
#include <array>
#include <cstdio>
#include <iterator>
#include <string>
#include <vector>

#include "timing_util.h"

using namespace tests;

namespace {

using tb::reg::Timing;

// Enable once the tracker has cleared its tables after the reset. The device
// models count refresh intervals from the enable, and at a short T_REFI the
// wait for the clear would already owe refreshes.
constexpr uint64_t kTrackerClear = 2100;

// Every request completes, the controller goes idle and every line reads back
void finish(tb::Tb& tb, const LineSet& lines) {
  tb.drain(200000);
  tb.wait_idle_status(200000);
  read_back(tb, lines);
}

// Random reads, full writes and partial writes over a few places
void traffic(tb::Tb& tb, LineSet& lines, const std::vector<uint64_t>& places, uint64_t cycles, size_t in_flight,
             int idle_percent = 0) {
  const uint64_t start = tb.cycle;
  while (tb.cycle - start < cycles && !tb.stop_requested()) {
    const bool pause = idle_percent > 0 && static_cast<int>(tb.rng() % 1000) < idle_percent;
    if (pause) tb.run(20 + tb.rng() % 40);
    while (tb.axi.reads_outstanding() + tb.axi.queued_ar() + tb.axi.writes_outstanding() < in_flight) {
      const uint64_t line = places[tb.rng() % places.size()] + line_at(tb, 0, 0, 0, 0, 0, static_cast<int>(tb.rng() % 4));
      const int id = static_cast<int>(tb.rng() % 16);
      const int kind = static_cast<int>(tb.rng() % 10);
      if (kind < 5)
        read_line(tb, id, line);
      else if (kind < 7)
        write_full(tb, lines, id, line);
      else
        write_partial(tb, lines, id, line);
    }
    tb.tick();
  }
}

// Open rows and row-command cycles per bank, as seen at the PHY ports
class RowWatch {
 public:
  struct Bank {
    bool open = false;
    int row = 0;
    uint64_t row_cycle = qz::kNever;
    uint64_t pre_cycle = qz::kNever;
    int pre_row = -1;
    bool explicit_pre = false;
  };

  explicit RowWatch(tb::Tb& tb) : tb_(tb), banks_(tb::kMaxSubch * 2 * qz::kDdr5BanksPerRank) {
    tb.on_tick = [this] { sample(); };
  }
  ~RowWatch() { tb_.on_tick = nullptr; }

  // Pairs at the two-cycle floor, and PRE then ACT of another row of one bank
  uint64_t row_to_col_at_floor = 0;
  uint64_t row_to_row_at_floor = 0;
  uint64_t pre_act_other_row = 0;
  uint64_t explicit_pre_act_other_row = 0;
  uint64_t shortest_pre_act = qz::kNever;
  uint64_t refresh_closed = 0;
  uint64_t refreshes = 0;

  // Last refresh, power-down or self-refresh command of any rank
  uint64_t last_refresh_or_power = qz::kNever;

 private:
  Bank& bank(int subch, int rank, int bg, int index) {
    return banks_[static_cast<size_t>((subch * 2 + rank) * qz::kDdr5BanksPerRank + bg * qz::kDdr5BanksPerGroup + index)];
  }

  void close(Bank& b, uint64_t at, bool explicit_pre) {
    if (b.open) {
      b.pre_cycle = at;
      b.pre_row = b.row;
      b.explicit_pre = explicit_pre;
    }
    b.open = false;
  }

  void sample() {
    const uint64_t now = tb_.cycle - 1;
    for (int s = 0; s < tb_.build.num_subch; ++s) {
      const qz::PhyOut& out = tb_.phy_pins.out[s];
      if (out.row_valid) row_command(s, out, now);
      if (out.col_valid) {
        Bank& b = bank(s, out.col_rank, out.col_bg, out.col_bank);
        if (b.row_cycle != qz::kNever && now - b.row_cycle == 2) ++row_to_col_at_floor;
        if (out.col_ap) close(b, now, false);
      }
    }
  }

  void row_command(int s, const qz::PhyOut& out, uint64_t now) {
    const auto cmd = static_cast<qz::RowCmd>(out.row_cmd);
    const bool refresh_precharge =
        (cmd == qz::RowCmd::kPreAb || cmd == qz::RowCmd::kPreSb) && tb_.axi.reads_outstanding() > 0;
    if (cmd == qz::RowCmd::kRefAb || cmd == qz::RowCmd::kRefSb) ++refreshes;
    if (cmd != qz::RowCmd::kAct && cmd != qz::RowCmd::kPre) last_refresh_or_power = now;
    for (int bg = 0; bg < qz::kDdr5BankGroups; ++bg) {
      for (int index = 0; index < qz::kDdr5BanksPerGroup; ++index) {
        const bool named = bg == out.row_bg && index == out.row_bank;
        bool acts = false;
        if (cmd == qz::RowCmd::kAct || cmd == qz::RowCmd::kPre)
          acts = named;
        else if (cmd == qz::RowCmd::kPreSb || cmd == qz::RowCmd::kRefSb)
          acts = index == out.row_bank;
        else
          acts = true;
        if (!acts) continue;
        Bank& b = bank(s, out.row_rank, bg, index);
        if (b.row_cycle != qz::kNever && now - b.row_cycle == 2) ++row_to_row_at_floor;
        b.row_cycle = now;
        if (cmd == qz::RowCmd::kAct) {
          if (b.pre_row >= 0 && b.pre_row != out.row_row) {
            ++pre_act_other_row;
            if (b.explicit_pre) {
              ++explicit_pre_act_other_row;
              shortest_pre_act = std::min(shortest_pre_act, now - b.pre_cycle);
            }
          }
          b.open = true;
          b.row = out.row_row;
          b.pre_row = -1;
        } else {
          if (refresh_precharge && b.open) ++refresh_closed;
          close(b, now, cmd == qz::RowCmd::kPre);
        }
      }
    }
  }

  tb::Tb& tb_;
  std::vector<Bank> banks_;
};

// Places in two banks of one bank group and one bank of another, three rows
// each, in every subchannel and rank
std::vector<uint64_t> few_banks(const tb::Tb& tb, int first_row) {
  std::vector<uint64_t> places;
  const int banks[][2] = {{2, 1}, {2, 3}, {5, 1}};
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r)
      for (const auto& bank : banks)
        for (int row = 0; row < 3; ++row) places.push_back(line_at(tb, s, r, bank[0], bank[1], first_row + 7 * row, 0));
  return places;
}

uint64_t median(std::vector<uint64_t> values) {
  std::sort(values.begin(), values.end());
  return values[values.size() / 2];
}

}  // namespace

// Idle read latency at the reference timing set. The bound is the median that
// this test measured on the RTL before the row issue register, with the
// harness of make tb-build VERILATE=verilator, in controller cycles beyond the
// PHY read latency. The register must not add to it.
TB_TEST(read_latency_idle) {
  const bool large = tb.build.num_subch == 2;
  const uint64_t bound_first = 20;
  const uint64_t bound_last = large ? 20 : 21;
  const int phy_latency = 8;

  if (!tb.start()) return;
  RowWatch watch(tb);
  no_backpressure(tb);
  for (auto& model : tb.ddr) model->set_read_latency(phy_latency, 0);

  // Write the lines first, one row each
  LineSet lines;
  std::vector<uint64_t> targets;
  for (int i = 0; i < 96; ++i) {
    const int subch = i % tb.build.num_subch;
    const int rank = (i / tb.build.num_subch) % tb.build.num_ranks;
    targets.push_back(line_at(tb, subch, rank, (3 * i) % 8, (i / 8) % 4, 0x400 + i, i % 64));
  }
  for (uint64_t line : targets) write_full(tb, lines, 0, line);
  tb.drain();
  tb.wait_idle_status();
  tb.run(400);
  tb.progress("read_latency_idle: %zu lines written, controller idle", lines.size());

  uint64_t first_beat = qz::kNever;
  uint64_t last_beat = qz::kNever;
  auto row_watch = tb.on_tick;
  tb.on_tick = [&] {
    row_watch();
    if (first_beat == qz::kNever && tb.axi_pins.rvalid && tb.axi_pins.rready) first_beat = tb.cycle - 1;
  };
  tb.axi.on_read_done = [&](const tb::ReadPtr&) { last_beat = tb.cycle; };

  // One read at a time, each to a closed bank, left out when a refresh came near it
  const uint64_t quiet = tb::reg::kTimingReset[tb::reg::kRfc] + tb::reg::kTimingReset[tb::reg::kRp] + 16;
  std::vector<uint64_t> to_first;
  std::vector<uint64_t> to_last;
  std::vector<uint64_t> ar_cycles;
  int left_out = 0;
  for (uint64_t line : targets) {
    if (tb.stop_requested()) break;
    first_beat = last_beat = qz::kNever;
    const tb::ReadPtr read = read_line(tb, 1, line);
    tb.drain(2000);
    if (tb.stop_requested()) break;
    const bool refresh_near =
        watch.last_refresh_or_power != qz::kNever && watch.last_refresh_or_power + quiet >= read->ar_cycle;
    if (refresh_near) {
      ++left_out;
    } else {
      to_first.push_back(first_beat - read->ar_cycle);
      to_last.push_back(last_beat - read->ar_cycle);
      ar_cycles.push_back(read->ar_cycle);
    }
    tb.run(64);
  }
  tb.axi.on_read_done = nullptr;
  tb.on_tick = row_watch;
  if (tb.stop_requested()) return;

  tb.check(to_first.size() >= 64, "read_latency_idle: only %zu reads without a refresh near them", to_first.size());
  if (to_first.empty()) return;
  const uint64_t median_first = median(to_first);
  const uint64_t median_last = median(to_last);
  tb.progress("read_latency_idle: %zu reads (%d left out near a refresh), PHY read latency %d cycles", to_first.size(),
              left_out, phy_latency);
  tb.progress("read_latency_idle: AR to first R beat min %llu median %llu max %llu cycles, bound %llu + %d",
              static_cast<unsigned long long>(*std::min_element(to_first.begin(), to_first.end())),
              static_cast<unsigned long long>(median_first),
              static_cast<unsigned long long>(*std::max_element(to_first.begin(), to_first.end())),
              static_cast<unsigned long long>(bound_first), phy_latency);
  tb.progress("read_latency_idle: AR to RLAST min %llu median %llu max %llu cycles, bound %llu + %d",
              static_cast<unsigned long long>(*std::min_element(to_last.begin(), to_last.end())),
              static_cast<unsigned long long>(median_last),
              static_cast<unsigned long long>(*std::max_element(to_last.begin(), to_last.end())),
              static_cast<unsigned long long>(bound_last), phy_latency);

  // Name the slow reads, so that a long tail can be traced
  for (size_t n = 0; n < to_first.size(); ++n)
    if (to_first[n] > median_first + 8)
      tb.progress("read_latency_idle: read with AR at cycle %llu took %llu cycles to its first beat",
                  static_cast<unsigned long long>(ar_cycles[n]), static_cast<unsigned long long>(to_first[n]));
  tb.check(median_first <= bound_first + phy_latency, "read_latency_idle: median to the first R beat %llu past %llu",
           static_cast<unsigned long long>(median_first), static_cast<unsigned long long>(bound_first + phy_latency));
  tb.check(median_last <= bound_last + phy_latency, "read_latency_idle: median to RLAST %llu past %llu",
           static_cast<unsigned long long>(median_last), static_cast<unsigned long long>(bound_last + phy_latency));
}

// Every timing that starts at a row command at 0, 1 or 2 cycles, with mixed
// traffic to a few banks. The device model checks the programmed timings and
// the two-cycle floor after every row command.
TB_TEST(row_timing_floor) {
  using namespace tb::reg;
  const Timing row_timings[] = {kRcd, kRfc, kRp, kRas, kRc, kRrdS, kRrdL, kFaw, kRfcsb, kRefsbrd, kXp, kXs, kCksre, kCpded};
  const int count = static_cast<int>(std::size(row_timings));
  std::vector<std::vector<uint32_t>> sets = {
      std::vector<uint32_t>(count, 0),
      std::vector<uint32_t>(count, 1),
      std::vector<uint32_t>(count, 2),
      {1, 0, 1, 2, 1, 0, 1, 2, 0, 1, 0, 2, 1, 0},
      {0, 2, 0, 1, 2, 1, 0, 0, 1, 0, 2, 1, 0, 1},
  };
  std::vector<uint32_t> drawn(count);
  for (auto& value : drawn) value = static_cast<uint32_t>(tb.rng() % 3);
  sets.push_back(drawn);

  uint64_t at_floor = 0;
  for (size_t n = 0; n < sets.size() && !tb.stop_requested(); ++n) {
    Setup setup;
    for (int i = 0; i < count; ++i) setup.timing.value[row_timings[i]] = sets[n][i];
    setup.timing.refi = 200;
    setup.same_bank = n % 2 == 1;
    setup.pd_idle = n % 3 == 2 ? 4 : 0;
    char name[48];
    std::snprintf(name, sizeof name, "row_timing_floor set %zu", n);
    if (!start_with(tb, setup, name, kTrackerClear)) return;

    RowWatch watch(tb);
    LineSet lines;
    const std::vector<uint64_t> places = few_banks(tb, 0x200 + 40 * static_cast<int>(n));
    traffic(tb, lines, places, 1500, 16, setup.pd_idle ? 20 : 0);

    // Self-refresh entry and exit of an ADR, with requests held across it
    if (adr_raise(tb, 200000, name) == qz::kNever) return;
    check_adr_done(tb, lines, name);
    adr_release(tb, name);
    traffic(tb, lines, places, 1500, 16, setup.pd_idle ? 20 : 0);
    finish(tb, lines);
    tb.progress("%s: %llu REFs, row to column %llu and row to row %llu times at the floor, %llu violations", name,
                static_cast<unsigned long long>(watch.refreshes),
                static_cast<unsigned long long>(watch.row_to_col_at_floor),
                static_cast<unsigned long long>(watch.row_to_row_at_floor),
                static_cast<unsigned long long>(tb.ddr_violations()));
    at_floor += watch.row_to_col_at_floor + watch.row_to_row_at_floor;
  }
  tb.check(at_floor > 0, "row_timing_floor: no command came two cycles after a row command to its bank");
}

namespace {

// A PRE and the ACT of another row of one bank at T_RP 1, with reads of both
// rows queued and checked against the reference model
void pre_then_act(tb::Tb& tb) {
  const char* name = "pipeline_cases PRE to ACT";
  for (int pass = 0; pass < 2 && !tb.stop_requested(); ++pass) {
    Setup setup;
    setup.timing.value[tb::reg::kRp] = 1;
    if (pass == 1) {
      setup.timing.value[tb::reg::kRcd] = 1;
      setup.timing.value[tb::reg::kRas] = 1;
      setup.timing.value[tb::reg::kRc] = 2;
    }
    setup.starve_cap = 4;
    if (!start_with(tb, setup, name, kTrackerClear)) return;

    // Distinct data in both rows, written while the watch is off
    LineSet lines;
    std::vector<uint64_t> row_lines[2];
    for (int row = 0; row < 2; ++row)
      for (int col = 0; col < 8; ++col) {
        row_lines[row].push_back(line_at(tb, 0, 0, 2, 1, 0x150 + 3 * row, col));
        write_full(tb, lines, 0, row_lines[row].back());
      }
    tb.drain();

    RowWatch watch(tb);
    for (int round = 0; round < 60 && !tb.stop_requested(); ++round) {
      for (int i = 0; i < 12; ++i) {
        const int row = static_cast<int>(tb.rng() % 2);
        read_line(tb, i, row_lines[row][tb.rng() % 8]);
      }
      if (round % 4 == 3) write_full(tb, lines, 13, row_lines[round % 8 < 4][tb.rng() % 8]);
      tb.drain(20000);
    }
    finish(tb, lines);
    tb.progress("%s: pass %d, %llu ACTs of another row after a PRE (%llu after an explicit PRE, shortest %lld cycles)",
                name, pass, static_cast<unsigned long long>(watch.pre_act_other_row),
                static_cast<unsigned long long>(watch.explicit_pre_act_other_row),
                watch.shortest_pre_act == qz::kNever ? -1ll : static_cast<long long>(watch.shortest_pre_act));
    tb.check(watch.explicit_pre_act_other_row > 0, "%s: no PRE followed by an ACT of the other row", name);
  }
}

// Forced refresh, all-bank and same-bank, closing banks with queued row hits
void refresh_closes_hits(tb::Tb& tb) {
  for (int same_bank = 0; same_bank < 2 && !tb.stop_requested(); ++same_bank) {
    const char* name = same_bank ? "pipeline_cases same-bank refresh" : "pipeline_cases all-bank refresh";
    Setup setup;
    setup.same_bank = same_bank;
    setup.timing.refi = same_bank ? 400 : 300;
    if (!start_with(tb, setup, name, kTrackerClear)) return;

    RowWatch watch(tb);
    LineSet lines;
    // Two banks of one rank, so that row hits stay queued
    std::vector<uint64_t> places;
    for (int b = 0; b < 2; ++b) places.push_back(line_at(tb, 0, 0, 2 * b, b, 0x260 + b, 0));
    for (uint64_t place : places)
      for (int col = 0; col < 8; ++col) write_full(tb, lines, 0, place + line_at(tb, 0, 0, 0, 0, 0, col));
    tb.drain();

    // Keep row hits queued: reads only, to the open rows
    const uint64_t start = tb.cycle;
    while (tb.cycle - start < 6000 && !tb.stop_requested()) {
      while (tb.axi.reads_outstanding() + tb.axi.queued_ar() < 24) {
        const uint64_t line = places[tb.rng() % places.size()] + line_at(tb, 0, 0, 0, 0, 0, static_cast<int>(tb.rng() % 8));
        read_line(tb, static_cast<int>(tb.rng() % 16), line);
      }
      tb.tick();
    }
    finish(tb, lines);
    tb.progress("%s: %llu REFs, %llu open banks closed by a refresh precharge with reads queued", name,
                static_cast<unsigned long long>(watch.refreshes), static_cast<unsigned long long>(watch.refresh_closed));
    tb.check(watch.refresh_closed > 0, "%s: no refresh precharge closed an open bank under queued reads", name);
  }
}

// Each timing register written in the access just before the enable, with a
// larger value than the reference, and requests waiting at the port
void last_write_before_enable(tb::Tb& tb) {
  for (int index = 0; index < tb::reg::kTimingCount && !tb.stop_requested(); ++index) {
    char name[64];
    std::snprintf(name, sizeof name, "pipeline_cases %s last", tb::reg::kTimingName[index]);
    Setup setup;
    setup.last = index;
    setup.timing.refi = 600;
    setup.pd_idle = 8;
    setup.same_bank = index == tb::reg::kRfcsb || index == tb::reg::kRefsbrd;
    uint32_t& value = setup.timing.value[index];
    value = index == tb::reg::kWl ? 13 : 2 * value + 3;

    // WR to RD and WR to PRE count from the WR and hold CWL, so they grow with T_WL
    if (index == tb::reg::kWl) {
      const uint32_t longer = value - tb::reg::kTimingReset[tb::reg::kWl];
      for (Timing after_write : {tb::reg::kWtrS, tb::reg::kWtrL, tb::reg::kWr}) setup.timing.value[after_write] += longer;
    }

    // Requests that meet on one bank and spread over six banks of a rank
    LineSet lines;
    const uint64_t violations = tb.ddr_violations();
    timing_reset(tb);
    tb.ref.set_capacity_mib(tb.build.max_capacity_mib());
    setup.reset = false;
    write_full(tb, lines, 1, line_at(tb, 0, 0, 5, 0, 0x90, 0));
    write_full(tb, lines, 2, line_at(tb, 0, 0, 5, 1, 0x90, 1));
    const int banks[][3] = {{0, 0, 0x90}, {0, 0, 0x91}, {0, 1, 0x90}, {1, 0, 0x90}, {2, 0, 0x90}, {3, 0, 0x90}, {4, 1, 0x90}};
    int id = 3;
    for (const auto& bank : banks) read_line(tb, id++, line_at(tb, 0, 0, bank[0], bank[1], bank[2], 2));
    read_line(tb, id++, line_at(tb, 0, 0, 5, 0, 0x90, 0));
    write_partial(tb, lines, id++, line_at(tb, 0, 0, 0, 0, 0x90, 3));
    if (tb.build.num_ranks > 1) read_line(tb, id++, line_at(tb, 1, 1, 0, 0, 0x90, 2));
    if (!start_with(tb, setup, name, kTrackerClear)) return;

    std::vector<uint64_t> places;
    for (const auto& bank : banks) places.push_back(line_at(tb, 0, 0, bank[0], bank[1], bank[2], 0));
    places.push_back(line_at(tb, tb.build.num_subch - 1, tb.build.num_ranks - 1, 5, 0, 0x90, 0));
    traffic(tb, lines, places, 1500, 8, 30);

    // Self-refresh entry and exit
    if (adr_raise(tb, 200000, name) == qz::kNever) return;
    check_adr_done(tb, lines, name);
    adr_release(tb, name);
    finish(tb, lines);
    tb.progress("%s: %s %u, %llu device-model violations", name, tb::reg::kTimingName[index], value,
                static_cast<unsigned long long>(tb.ddr_violations() - violations));
  }
}

// Timing writes while enabled get PSLVERR and change nothing
void write_while_enabled(tb::Tb& tb) {
  const char* name = "pipeline_cases locked timing";
  Setup setup;
  if (!start_with(tb, setup, name, kTrackerClear)) return;
  int refused = 0;
  for (int index = 0; index < tb::reg::kTimingCount; ++index) {
    const uint32_t address = tb::reg::kTimingBase + 4 * index;
    const uint32_t before = setup.timing.value[index];
    const uint32_t attempt = index == tb::reg::kWl ? 4 : before / 2;
    bool slverr = false;
    tb.apb.write(address, attempt, &slverr);
    const uint32_t after = tb.reg_read(address);
    tb.check(slverr, "%s: write of %u to %s while enabled got no PSLVERR", name, attempt, tb::reg::kTimingName[index]);
    tb.check(after == before, "%s: %s reads %u after a refused write, expected %u", name, tb::reg::kTimingName[index],
             after, before);
    refused += slverr && after == before;
  }
  bool slverr = false;
  tb.apb.write(tb::reg::kRefi, 100, &slverr);
  const uint32_t refi = tb.reg_read(tb::reg::kRefi);
  tb.check(slverr && refi == setup.timing.refi, "%s: T_REFI write while enabled: PSLVERR %d, reads %u", name, slverr,
           refi);

  // The device models still hold the reference values
  LineSet lines;
  traffic(tb, lines, few_banks(tb, 0x330), 3000, 16);
  finish(tb, lines);
  tb.progress("%s: %d of %d timing writes refused and unchanged, %llu device-model violations", name, refused,
              static_cast<int>(tb::reg::kTimingCount), static_cast<unsigned long long>(tb.ddr_violations()));
}

}  // namespace

// Directed cases of the registered row issue
TB_TEST(pipeline_cases) {
  pre_then_act(tb);
  if (tb.stop_requested()) return;
  refresh_closes_hits(tb);
  if (tb.stop_requested()) return;
  last_write_before_enable(tb);
  if (tb.stop_requested()) return;
  write_while_enabled(tb);
}
