// ADR and power-state test helpers

#pragma once

#include <cstdio>
#include <set>
#include <string>

#include "adr_bound.h"
#include "test_util.h"

namespace tests {

// Lines a test wrote, checked in the device model after a drain
using LineSet = std::set<uint64_t>;

inline tb::WritePtr write_full(tb::Tb& tb, LineSet& lines, int id, uint64_t line) {
  lines.insert(line);
  return tb.axi.write_line(id, line, tb::random_line(tb.rng));
}

// Random bytes inside one line, never all 64 of them
inline tb::WritePtr write_partial(tb::Tb& tb, LineSet& lines, int id, uint64_t line) {
  lines.insert(line);
  const int first = static_cast<int>(tb.rng() % 60);
  const int count = 1 + static_cast<int>(tb.rng() % static_cast<uint64_t>(std::min(16, 63 - first)));
  return tb.axi.write_bytes(id, line * qz::kLineBytes + first, tb::random_bytes(tb.rng, count));
}

// Bit 2s + r of every built rank
inline uint32_t rank_bits(const tb::Tb& tb) {
  uint32_t bits = 0;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r) bits |= 1u << (2 * s + r);
  return bits;
}

// Bit 2s + r of every rank that the device models show in self-refresh
inline uint32_t ranks_in_self_refresh(const tb::Tb& tb) {
  uint32_t bits = 0;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r)
      if (tb.ddr[s]->in_self_refresh(r)) bits |= 1u << (2 * s + r);
  return bits;
}

inline uint32_t ranks_in_power_down(const tb::Tb& tb) {
  uint32_t bits = 0;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r)
      if (tb.ddr[s]->in_power_down(r)) bits |= 1u << (2 * s + r);
  return bits;
}

inline bool any_command(const tb::Tb& tb) {
  for (int s = 0; s < tb.build.num_subch; ++s)
    if (tb.phy_pins.out[s].row_valid || tb.phy_pins.out[s].col_valid) return true;
  return false;
}

// Register settings of the drain bound, from the values the harness programs
inline qz::DmcSettings drain_settings(const tb::Tb& tb, bool same_bank = false, uint32_t rh_threshold = 0) {
  qz::DmcSettings settings;
  settings.build = tb.build;
  for (int i = 0; i < tb::reg::kTimingCount; ++i)
    settings.set_register(tb::reg::kTimingBase + 4 * i, tb::reg::kTimingReset[i]);
  settings.set_register(tb::reg::kRefi, tb::reg::kRefiReset);
  settings.set_register(tb::reg::kRef, tb::reg::kRefReset | (same_bank ? tb::reg::kRefSameBank : 0));
  settings.set_register(tb::reg::kRhThreshold, rh_threshold ? rh_threshold : tb::reg::kRhThresholdReset);
  return settings;
}

// PHY read latency that the harness gives the device models, jitter included
inline int phy_read_latency(const tb::Tb& tb) {
  return tb.ddr[0]->config().read_latency + tb.ddr[0]->config().read_jitter;
}

// Raise i_adr_req and wait for o_adr_done. Returns the cycles from the
// request, or kNever after a timeout.
inline uint64_t adr_raise(tb::Tb& tb, uint64_t limit, const char* name) {
  const uint64_t raised = tb.cycle;
  tb.progress("%s: i_adr_req raised with %zu writes and %zu reads outstanding", name, tb.axi.writes_outstanding(),
              tb.axi.reads_outstanding());
  tb.misc.adr_req = true;
  if (!tb.wait_for([&] { return tb.misc.adr_done; }, limit, "o_adr_done")) return qz::kNever;
  const uint64_t took = tb.cycle - raised;
  tb.progress("%s: o_adr_done %llu cycles after i_adr_req", name, static_cast<unsigned long long>(took));
  return took;
}

// At o_adr_done: the B of every accepted write, every rank in self-refresh,
// the status bits, and every acknowledged line of the set stored in the
// device model as the reference model holds it
inline void check_adr_done(tb::Tb& tb, const LineSet& lines, const char* name) {
  tb.wait_for([&] { return tb.axi.writes_unacked() == 0; }, 20000, "the B of every accepted write during ADR");
  const uint32_t in_sr = ranks_in_self_refresh(tb);
  tb.check(in_sr == rank_bits(tb), "%s: ranks in self-refresh 0x%x at o_adr_done, expected 0x%x", name, in_sr,
           rank_bits(tb));
  const uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.check((status & QZ_DMC_STATUS_ADR_ACTIVE_MASK) && (status & QZ_DMC_STATUS_ADR_DONE_MASK),
           "%s: STATUS 0x%08x lacks ADR_ACTIVE or ADR_DONE at o_adr_done", name, status);
  const uint32_t sr_bits = (status & QZ_DMC_STATUS_SELF_REFRESH_MASK) >> 16;
  tb.check(sr_bits == rank_bits(tb), "%s: STATUS.SELF_REFRESH 0x%x, expected 0x%x", name, sr_bits, rank_bits(tb));
  const uint32_t interrupts = tb.reg_read(tb::reg::kIntStatus);
  tb.check(interrupts & tb::reg::kIntAdrDone, "%s: INT_STATUS 0x%08x lacks ADR_DONE", name, interrupts);

  const uint32_t dev_mark = tb.reg_read(tb::reg::kDevMark);
  int wrong = 0;
  for (uint64_t line : lines) {
    std::string why;
    if (!tb.line_stored(line, dev_mark, &why) && ++wrong <= 5) tb.error("%s after ADR: %s", name, why.c_str());
  }
  tb.progress("%s: %zu lines compared in the device model, %d wrong", name, lines.size(), wrong);
}

// Drop i_adr_req. o_adr_done falls once the synchronizer passes the change.
inline void adr_release(tb::Tb& tb, const char* name) {
  const uint64_t dropped = tb.cycle;
  tb.misc.adr_req = false;
  if (!tb.wait_for([&] { return !tb.misc.adr_done; }, 16, "o_adr_done to fall")) return;
  tb.check(tb.cycle - dropped <= 4, "%s: o_adr_done fell %llu cycles after i_adr_req", name,
           static_cast<unsigned long long>(tb.cycle - dropped));
  tb.reg_write(tb::reg::kIntStatus, tb::reg::kIntAdrDone);
}

// Read every line of the set back through AXI
inline void read_back(tb::Tb& tb, const LineSet& lines, int id_base = 0) {
  int n = 0;
  for (uint64_t line : lines) read_line(tb, id_base + (n++ % 8), line);
  tb.drain();
}

}  // namespace tests
