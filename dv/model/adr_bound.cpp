// ADR drain bound

#include "adr_bound.h"

#include <algorithm>

namespace qz {

namespace {

constexpr uint64_t kRows = 65536;
constexpr uint64_t kSyncCycles = 3;
constexpr uint64_t kDoneCycles = 2;

std::string text(const char* format, long long a = 0, long long b = 0, long long c = 0, long long d = 0) {
  char buffer[200];
  std::snprintf(buffer, sizeof buffer, format, a, b, c, d);
  return buffer;
}

}  // namespace

bool DmcSettings::set_register(uint32_t offset, uint32_t value) {
  int* const timing[] = {&t_rcd,   &t_rp,    &t_ras,     &t_rc,   &t_rtp,   &t_wr,    &t_rrd_s, &t_rrd_l,
                         &t_faw,   &t_ccd_s, &t_ccd_l,   &t_ccd_l_wr, &t_wtr_s, &t_wtr_l, &t_rtw, &t_rtrs,
                         &t_rfc,   &t_rfcsb, &t_refsbrd, &t_xp,   &t_xs,    &t_cksre, &t_cpded, &t_wl};
  offset &= 0xffcu;
  if (offset >= 0x040 && offset <= 0x09c) {
    *timing[(offset - 0x040) / 4] = static_cast<int>(value & 0xff);
  } else if (offset == 0x0a0) {
    t_refi = static_cast<int>(value & 0xffff);
  } else if (offset == 0x0a4) {
    t_pd = static_cast<int>(value & 0xff);
  } else if (offset == 0x020) {
    same_bank_refresh = value & 1;
    postpone = static_cast<int>((value >> 4) & 0xf);
    pullin = static_cast<int>((value >> 8) & 0xf);
  } else if (offset == 0x034) {
    rh_threshold = static_cast<int>(value & 0xffff);
  } else if (offset == 0x038) {
    rh_window = value;
  } else {
    return false;
  }
  return true;
}

uint64_t AdrBound::term(const std::string& name) const {
  for (const AdrTerm& item : terms)
    if (item.name == name) return item.cycles;
  return 0;
}

void AdrBound::print(std::FILE* out) const {
  std::fprintf(out, "ADR drain bound, controller cycles:\n");
  for (const AdrTerm& item : terms)
    std::fprintf(out, "  %-22s %9llu  %s\n", item.name.c_str(), static_cast<unsigned long long>(item.cycles),
                 item.formula.c_str());
  std::fprintf(out, "  %-22s %9llu  (%.1f us at 320 MHz)\n", "total", static_cast<unsigned long long>(total),
               static_cast<double>(total) / 320.0);
}

AdrBound adr_drain_bound(const DmcSettings& t, const AdrLoad& load) {
  AdrBound bound;
  auto add = [&](const std::string& name, uint64_t cycles, const std::string& formula) {
    bound.terms.push_back(AdrTerm{name, formula, cycles});
    bound.total += cycles;
  };
  const long long ranks = t.build.num_ranks;
  const long long lines = load.write_lines + load.front_end_lines;
  const long long rmw = load.rmw_lines < 0 ? lines : std::min<long long>(load.rmw_lines, lines);
  const long long latency = load.phy_read_latency;
  const long long pipeline = load.read_pipeline;

  // Entry and wake-up
  add("synchronizer", kSyncCycles + 1, "3 synchronizer cycles + 1 for the readies to fall");
  if (load.power_down)
    add("power-down exit", static_cast<uint64_t>(std::max(t.t_cpded, t.t_pd) + ranks + t.t_xp),
        text("max(T_CPDED, T_PD) %lld + one PDX per rank %lld + T_XP %lld", std::max(t.t_cpded, t.t_pd), ranks, t.t_xp));

  // Writes, each to a new row of one bank in the worst case
  const long long row_cycle = std::max<long long>(t.t_rc, t.t_rcd + t.t_wr + t.t_rp);
  add("writes", static_cast<uint64_t>(lines * row_cycle),
      text("lines %lld x max(T_RC, T_RCD + T_WR + T_RP) %lld", lines, row_cycle));

  // RMW reads and the turnarounds around them
  add("RMW reads", static_cast<uint64_t>(rmw * (latency + 2 + pipeline)),
      text("partial lines %lld x (PHY read latency %lld + 2 data cycles + read pipeline %lld)", rmw, latency, pipeline));
  add("turnarounds", static_cast<uint64_t>((rmw + 1) * (t.t_wtr_l + t.t_rtw)),
      text("(partial lines %lld + 1) x (T_WTR_L %lld + T_RTW %lld)", rmw, t.t_wtr_l, t.t_rtw));

  const long long isolations = load.isolations < 0 ? 5 + rmw : load.isolations;
  const long long sweeps = load.sweeps < 0 ? 32 * ranks : load.sweeps;

  // Isolations: block, reread, two patterns and their read-backs, write-back
  const long long read_turn = latency + 2 + pipeline + t.t_rtw;
  const long long isolation = (t.t_wl + 2) + (t.t_wr + t.t_rp + t.t_rcd) + 3 * read_turn + 2 * t.t_wtr_l + t.t_wr + t.t_rp;
  add("isolations", static_cast<uint64_t>(isolations * isolation),
      text("isolations %lld x (T_WL + 2 + T_WR + T_RP + T_RCD + 3 x (read %lld + T_RTW) + 2 x T_WTR_L + T_WR + T_RP) %lld",
           isolations, latency + 2 + pipeline, isolation));

  // Neighbor refreshes: the queued ones, one per ACT of the drain, and one
  // entering and one exact-count trigger per table entry of each rank
  const bool triggering = t.rh_threshold != 0;
  const long long drain_acts = lines + 2LL * isolations;
  const long long triggers =
      triggering ? load.queued_triggers + drain_acts + 2LL * load.table_entries * ranks : 0;
  const long long neighbor_cycle = std::max<long long>(t.t_rc, t.t_ras + t.t_rp);
  const long long mitigation = t.t_wr + t.t_rp + 4 * neighbor_cycle;
  add("neighbor refreshes", static_cast<uint64_t>(triggers * mitigation),
      text("triggers (queued %lld + drain ACTs %lld + 2 x %lld entries x ranks) x (T_WR + T_RP + 4 x %lld)",
           load.queued_triggers, drain_acts, load.table_entries, neighbor_cycle) +
          text(" = %lld x %lld", triggers, mitigation));

  // Sweeps with every row left, stretched by the refreshes of their rank,
  // each followed by the clear of its bank's counters
  // A sweep row takes at least 3 cycles from its ACT to its PRE and from its
  // PRE to the next ACT, whatever T_RAS and T_RP hold
  if (sweeps > 0 && triggering) {
    const long long sweep_row = std::max<long long>(t.t_rc, std::max(t.t_ras, 3) + std::max(t.t_rp, 3));
    const long long usable = std::max<long long>(1, t.t_refi - t.t_rfc - t.t_rp);
    const uint64_t sweep = (kRows * static_cast<uint64_t>(sweep_row) * static_cast<uint64_t>(t.t_refi) +
                            static_cast<uint64_t>(usable) - 1) / static_cast<uint64_t>(usable) + 2 * 64;
    add("sweeps", static_cast<uint64_t>(sweeps) * sweep,
        text("sweeps %lld x (65536 rows x max(T_RC, max(T_RAS, 3) + max(T_RP, 3)) %lld x T_REFI / "
             "(T_REFI - T_RFC - T_RP) + 128)",
             sweeps, sweep_row));
  }

  // Close and enter self-refresh
  const uint64_t close = static_cast<uint64_t>(t.t_wr + t.t_rp + 2 * ranks + t.t_cksre) + kDoneCycles;
  add("PREab and SRE", close,
      text("T_WR %lld + T_RP %lld + PREab and SRE per rank %lld + T_CKSRE %lld", t.t_wr, t.t_rp, 2 * ranks, t.t_cksre) +
          " + 2 for o_adr_done");

  // Refreshes that fall due while the rest runs: the debt and pull-in at
  // ADR plus one per T_REFI of the drain, each rank in turn
  const long long per_refresh = t.same_bank_refresh ? t.t_wr + 4 * (t.t_rp + std::max(t.t_rfcsb, t.t_refsbrd))
                                                    : t.t_wr + t.t_rp + t.t_rfc;
  const uint64_t base = bound.total;
  uint64_t refreshes = 0;
  uint64_t drain = base;
  for (int pass = 0; pass < 64; ++pass) {
    const uint64_t intervals = t.t_refi > 0 ? (drain + t.t_refi - 1) / static_cast<uint64_t>(t.t_refi) : 0;
    refreshes = static_cast<uint64_t>(ranks) * (static_cast<uint64_t>(t.postpone + 1 + t.pullin) + intervals);
    const uint64_t next = base + refreshes * static_cast<uint64_t>(per_refresh);
    if (next == drain) break;
    drain = next;
  }
  add("refreshes", refreshes * static_cast<uint64_t>(per_refresh),
      text("ranks %lld x (POSTPONE + 1 + PULLIN %lld + drain / T_REFI) = %lld refreshes", ranks,
           t.postpone + 1 + t.pullin, static_cast<long long>(refreshes)) +
          text(" x %lld", per_refresh) + (t.same_bank_refresh ? " (T_WR + 4 x (T_RP + max(T_RFCSB, T_REFSBRD)))"
                                                               : " (T_WR + T_RP + T_RFC)"));
  return bound;
}

}  // namespace qz
