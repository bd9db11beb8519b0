// ADR drain bound

#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "ref_model.h"

namespace qz {

// Programmed registers that the drain depends on, in controller cycles. The
// defaults are the reset values of the interface specification.
struct DmcSettings {
  Build build = Build::large();

  int t_rcd = 5;
  int t_rp = 6;
  int t_ras = 11;
  int t_rc = 16;
  int t_rtp = 4;
  int t_wr = 18;
  int t_rrd_s = 2;
  int t_rrd_l = 2;
  int t_faw = 8;
  int t_ccd_s = 2;
  int t_ccd_l = 2;
  int t_ccd_l_wr = 8;
  int t_wtr_s = 8;
  int t_wtr_l = 11;
  int t_rtw = 3;
  int t_rtrs = 3;
  int t_rfc = 95;
  int t_rfcsb = 42;
  int t_refsbrd = 10;
  int t_xp = 3;
  int t_xs = 98;
  int t_cksre = 5;
  int t_cpded = 2;
  int t_wl = 5;
  int t_refi = 1248;
  int t_pd = 3;

  bool same_bank_refresh = false;
  int postpone = 4;
  int pullin = 4;
  int rh_threshold = 4096;
  uint32_t rh_window = 0x009C4000u;

  // Sets the field of a register by its APB offset; false for an offset that
  // the drain does not depend on
  bool set_register(uint32_t offset, uint32_t value);
};

// What is in flight when ADR rises, per subchannel. The defaults are the
// worst case that the specification allows, except where noted.
struct AdrLoad {
  // Lines in the write queue. The interface specification does not give the
  // write-queue depth, so the caller states it.
  int write_lines = 64;

  // Partial lines among them, which need an RMW read, or -1 for all
  int rmw_lines = -1;

  // Lines of accepted writes still in the front end, delivered without W gaps
  int front_end_lines = 0;

  // PHY cycles from a RD to its first data cycle, as the harness sets them
  int phy_read_latency = 10;

  // Allowance from the last read-data cycle to the merged or decoded line
  // being ready for its next command, inside the controller
  int read_pipeline = 16;

  // Triggers already queued, and table entries per rank that may trigger
  int queued_triggers = 8;
  int table_entries = 16;

  // Sweeps running or pending when the drain starts, each with all its rows
  // left, or -1 for the worst case of 32 per rank
  int sweeps = -1;

  // Isolations that must finish, or -1 for the running one, the four queued
  // and one for each RMW read
  int isolations = -1;

  // A rank in power-down when ADR rises leaves it first
  bool power_down = true;
};

struct AdrTerm {
  std::string name;
  std::string formula;
  uint64_t cycles = 0;
};

// Upper bound of the time from i_adr_req to o_adr_done, in controller cycles
struct AdrBound {
  std::vector<AdrTerm> terms;
  uint64_t total = 0;

  uint64_t term(const std::string& name) const;
  void print(std::FILE* out = stdout) const;
};

AdrBound adr_drain_bound(const DmcSettings& settings, const AdrLoad& load = AdrLoad());

}  // namespace qz
