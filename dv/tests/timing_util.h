// Timing register sets for the top-level tests

#pragma once

#include <algorithm>
#include <array>
#include <cstdio>
#include <iterator>
#include <string>

#include "adr_util.h"

namespace tests {

// Timing registers of one run, in controller cycles
struct TimingSet {
  std::array<uint32_t, tb::reg::kTimingCount> value{};
  uint32_t refi = tb::reg::kRefiReset;
  uint32_t pd = QZ_DMC_T_PD_RESET;

  TimingSet() { std::copy(std::begin(tb::reg::kTimingReset), std::end(tb::reg::kTimingReset), value.begin()); }
  int operator[](tb::reg::Timing index) const { return static_cast<int>(value[index]); }

  std::string text() const {
    std::string line;
    char item[32];
    for (int i = 0; i < tb::reg::kTimingCount; ++i) {
      std::snprintf(item, sizeof item, "%s=%u ", tb::reg::kTimingName[i], value[i]);
      line += item;
    }
    std::snprintf(item, sizeof item, "T_REFI=%u T_PD=%u", refi, pd);
    return line + item;
  }
};

// The device model checks what the registers promise, in DRAM clocks: row
// commands sit at phase 0 and column commands at phase 2, so a register of N
// cycles is 4N nCK between two row or two column commands, 4N + 2 from a row
// to a column command and 4N - 2 from a column to a row command. The
// composite rules of the model keep their CWL and burst terms.
inline qz::Ddr5Timing device_timing(const TimingSet& set) {
  using namespace tb::reg;
  qz::Ddr5Timing t;
  auto same = [&](Timing index) { return 4 * set[index]; };
  t.trcd = 4 * set[kRcd] + 2;
  t.trp = same(kRp);
  t.tras = same(kRas);
  t.trc = same(kRc);
  t.trtp = 4 * set[kRtp] - 2;
  t.twr = 4 * set[kWr] - 2 - t.cwl - t.burst;
  t.trrd_s = same(kRrdS);
  t.trrd_l = same(kRrdL);
  t.tfaw = same(kFaw);
  t.tccd_s = same(kCcdS);
  t.tccd_l = same(kCcdL);
  t.tccd_l_wr = same(kCcdLWr);
  t.twtr_s = same(kWtrS) - t.cwl - t.burst;
  t.twtr_l = same(kWtrL) - t.cwl - t.burst;
  t.cl = same(kRtw) - t.burst - 2 + t.cwl;
  t.trtrs = same(kRtrs) - t.burst;
  t.trfc1 = same(kRfc);
  t.trfcsb = same(kRfcsb);
  t.trefsbrd = same(kRefsbrd);
  t.txp = same(kXp);
  t.txs = same(kXs);
  t.tcksre = same(kCksre);
  t.tcpded = same(kCpded);
  t.tpd = 4 * static_cast<int>(set.pd);
  t.trefi = 4 * static_cast<int>(set.refi);
  return t;
}

struct Setup {
  TimingSet timing;
  bool same_bank = false;
  uint32_t starve_cap = QZ_DMC_SCHED_CAP_RESET & QZ_DMC_SCHED_CAP_STARVE_CAP_MASK;
  uint32_t pd_idle = 0;

  // Timing register written last, in the access just before the enable
  int last = -1;

  // Cleared when the caller has reset the controller and queued requests
  bool reset = true;
};

// The enable is refused while a write timing is short of T_WL by these
// cycles: the end of the write data, tWTR_L and tWR at the reference clock
constexpr int kWtrSOverWl = 3;
constexpr int kWtrLOverWl = 6;
constexpr int kWrOverWl = 13;

inline int write_relation(tb::reg::Timing index) {
  return index == tb::reg::kWtrS ? kWtrSOverWl : index == tb::reg::kWtrL ? kWtrLOverWl : kWrOverWl;
}

inline bool meets_write_relations(const TimingSet& set) {
  using namespace tb::reg;
  for (Timing index : {kWtrS, kWtrL, kWr})
    if (set[index] < set[kWl] + write_relation(index)) return false;
  return true;
}

// Cycle in which the last reset of a timing test ended
inline uint64_t timing_reset_end = 0;

inline void timing_reset(tb::Tb& tb) {
  tb.reset();
  timing_reset_end = tb.cycle;
}

// Reset, program the registers with the controller disabled, read them back
// and give the device models the same timing
inline void program_registers(tb::Tb& tb, const Setup& setup, const char* name) {
  if (setup.reset) timing_reset(tb);
  const TimingSet& set = setup.timing;
  tb.reg_write(tb::reg::kRefi, set.refi);
  tb.reg_write(QZ_DMC_T_PD, set.pd);
  tb.reg_write(tb::reg::kRef, tb::reg::kRefReset | (setup.same_bank ? tb::reg::kRefSameBank : 0));
  const uint32_t caps = (QZ_DMC_SCHED_CAP_RESET & QZ_DMC_SCHED_CAP_WRITE_AGE_CAP_MASK) | setup.starve_cap;
  tb.reg_write(QZ_DMC_SCHED_CAP, caps);
  tb.reg_write(tb::reg::kPdIdle, setup.pd_idle);
  tb.ref.set_capacity_mib(tb.build.max_capacity_mib());

  // Read every register back, since a value the field holds must be taken
  for (int i = 0; i < tb::reg::kTimingCount; ++i)
    if (i != setup.last) tb.reg_write(tb::reg::kTimingBase + 4 * i, set.value[i]);
  for (int i = 0; i < tb::reg::kTimingCount; ++i) {
    if (i == setup.last) continue;
    const uint32_t seen = tb.reg_read(tb::reg::kTimingBase + 4 * i);
    tb.check(seen == set.value[i], "%s: %s reads %u after writing %u", name, tb::reg::kTimingName[i], seen,
             set.value[i]);
  }
  tb.check(tb.reg_read(tb::reg::kRefi) == set.refi, "%s: T_REFI does not read back %u", name, set.refi);
  tb.check(tb.reg_read(QZ_DMC_T_PD) == set.pd, "%s: T_PD does not read back %u", name, set.pd);
  tb.check(tb.reg_read(QZ_DMC_SCHED_CAP) == caps, "%s: SCHED_CAP does not read back 0x%08x", name, caps);

  for (auto& model : tb.ddr) {
    model->set_timing(device_timing(set));
    model->set_write_latency(set[tb::reg::kWl]);
  }
  std::printf("%s: %s, REF.SAMEBANK %d, STARVE_CAP %u, PD_IDLE %u\n", name, set.text().c_str(), setup.same_bank,
              setup.starve_cap, setup.pd_idle);
}

// Program the registers and enable, no earlier than settle cycles after the
// reset. Requests queued in the AXI master before the call wait at the port
// and are taken in the first running cycle.
inline bool start_with(tb::Tb& tb, const Setup& setup, const char* name, uint64_t settle = 0) {
  program_registers(tb, setup, name);
  const TimingSet& set = setup.timing;
  while (tb.cycle < timing_reset_end + settle && !tb.stop_requested()) tb.tick();
  if (setup.last >= 0) tb.reg_write(tb::reg::kTimingBase + 4 * setup.last, set.value[setup.last]);
  tb.enable(false);
  return tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusRunning) != 0; }, 8000,
                     "STATUS.RUNNING after enable");
}

// Program a set that breaks a write relation and check that the enable is
// refused: PSLVERR, CTRL unchanged, and no command and no STATUS.RUNNING for
// 3,000 cycles, past the tracker clear. The harness flags an AXI ready.
inline bool expect_enable_refused(tb::Tb& tb, const Setup& setup, const char* name) {
  program_registers(tb, setup, name);
  const uint32_t before = tb.reg_read(tb::reg::kCtrl);
  bool slverr = false;
  tb.apb.write(tb::reg::kCtrl, before | tb::reg::kCtrlEnable, &slverr);
  const uint32_t after = tb.reg_read(tb::reg::kCtrl);
  tb.check(slverr, "%s: the enable of a set that breaks a write relation got no PSLVERR", name);
  tb.check(after == before, "%s: CTRL reads 0x%08x after the refused enable, expected 0x%08x", name, after, before);

  // Reset a controller that took the enable at once, since the harness flags
  // its AXI readies in every cycle
  if (!slverr || after != before) {
    tb.progress("%s: enable taken with the set above, CTRL 0x%08x", name, after);
    timing_reset(tb);
    return false;
  }
  uint64_t commands = 0;
  for (int i = 0; i < 3000 && !tb.stop_requested(); ++i) {
    tb.tick();
    if (any_command(tb)) ++commands;
  }
  const bool running = (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusRunning) != 0;
  tb.progress("%s: enable refused with PSLVERR, CTRL 0x%08x, %llu commands and STATUS.RUNNING %d in 3,000 cycles",
              name, after, static_cast<unsigned long long>(commands), running);
  tb.check(commands == 0 && !running, "%s: the controller ran after the refused enable (%llu commands, RUNNING %d)",
           name, static_cast<unsigned long long>(commands), running);
  return commands == 0 && !running;
}

}  // namespace tests
