// One-cycle reset

#include <functional>
#include <iterator>
#include <vector>

#include "adr_util.h"

using namespace tests;

namespace {

using PhyMatch = std::function<bool(const qz::PhyOut&)>;

bool row_is(const qz::PhyOut& out, qz::RowCmd cmd) { return out.row_valid && out.row_cmd == static_cast<uint8_t>(cmd); }

bool any_subch(const tb::Tb& tb, const PhyMatch& match) {
  for (int s = 0; s < tb.build.num_subch; ++s)
    if (match(tb.phy_pins.out[s])) return true;
  return false;
}

// The reset cycle follows the cycle of a command, or a random cycle
struct ResetPoint {
  const char* name;
  PhyMatch match;
};

uint64_t settled_line(tb::Tb& tb, const LineSet& settled) {
  return *std::next(settled.begin(), static_cast<long>(tb.rng() % settled.size()));
}

}  // namespace

// i_rst_n low for exactly one cycle at several points of traffic with
// refresh running, then an enable with requests waiting
TB_TEST(reset_one_cycle) {
  const std::vector<ResetPoint> points = {
      {"in a random cycle", nullptr},
      {"after an ACT", [](const qz::PhyOut& out) { return row_is(out, qz::RowCmd::kAct); }},
      {"after a precharge",
       [](const qz::PhyOut& out) {
         return row_is(out, qz::RowCmd::kPre) || row_is(out, qz::RowCmd::kPreSb) || row_is(out, qz::RowCmd::kPreAb);
       }},
      {"after a REF",
       [](const qz::PhyOut& out) { return row_is(out, qz::RowCmd::kRefAb) || row_is(out, qz::RowCmd::kRefSb); }},
      {"after a WR", [](const qz::PhyOut& out) { return out.col_valid && out.col_wr; }},
      {"after a RD", [](const qz::PhyOut& out) { return out.col_valid && !out.col_wr; }},
      {"during write data", [](const qz::PhyOut& out) { return out.wrdata_valid; }},
  };
  const char* name = "reset_one_cycle";
  tb::StartConfig config;
  if (!tb.start(config)) return;

  // Write the lines that are read around the resets and never written again
  LineSet settled;
  const uint64_t settled_base = 0x30000;
  for (int i = 0; i < 96; ++i) {
    const uint64_t line = settled_base + tb.rng() % 2048;
    if (i % 3)
      write_full(tb, settled, i % 8, line);
    else
      write_partial(tb, settled, i % 8, line);
  }
  tb.drain();
  tb.wait_idle_status();

  uint64_t next_line = 0x50000;
  const size_t rounds = 2 * points.size();
  for (size_t round = 0; round < rounds && !tb.stop_requested(); ++round) {
    const ResetPoint& point = points[round % points.size()];
    const bool second_pass = round >= points.size();

    // Keep writes to new lines and reads of settled lines in flight up to
    // the reset. The written lines are left open by the specification and
    // never read.
    LineSet around;
    int count = 0;
    const auto feed = [&] {
      while (tb.axi.writes_outstanding() < 24) {
        const uint64_t line = next_line + (tb.rng() % 4 ? 0 : 64 * (tb.rng() % 4));
        next_line += 1 + tb.rng() % 3;
        if (++count % 3)
          write_full(tb, around, count % 8, line);
        else
          write_partial(tb, around, count % 8, line);
      }
      while (tb.axi.reads_outstanding() + tb.axi.queued_ar() < 8) read_line(tb, 8 + count++ % 4, settled_line(tb, settled));
    };

    // Let refresh run, then wait for the point
    const uint64_t lead = 100 + tb.rng() % 400;
    for (uint64_t i = 0; i < lead && !tb.stop_requested(); ++i) {
      feed();
      tb.tick();
    }
    if (point.match) {
      // Allow for refreshes postponed under the steady load
      const uint64_t postpone = (tb::reg::kRefReset & QZ_DMC_REF_POSTPONE_MASK) >> QZ_DMC_REF_POSTPONE_SHIFT;
      const uint64_t limit = (postpone + 3) * tb::reg::kRefiReset;
      if (!tb.wait_for([&] {
            feed();
            return any_subch(tb, point.match);
          }, limit, point.name))
        return;
    }
    if (second_pass) tb.run(tb.rng() % 3);
    next_line += 4096;
    tb.progress("%s: one-cycle reset %s (%s refresh), %zu writes and %zu reads outstanding", name, point.name,
                config.same_bank_refresh ? "same-bank" : "all-bank", tb.axi.writes_outstanding(),
                tb.axi.reads_outstanding());
    tb.reset(1, true);

    // Check for no command, write data or ready before the next enable
    bool output = false;
    tb.on_tick = [&] {
      output = output || any_command(tb) || tb.axi_pins.awready || tb.axi_pins.arready;
      for (int s = 0; s < tb.build.num_subch; ++s) output = output || tb.phy_pins.out[s].wrdata_valid;
    };
    const uint32_t id = tb.reg_read(tb::reg::kId);
    tb.check(id == tb::reg::kIdReset, "%s: ID reads 0x%08x in the first access after the reset", name, id);
    const uint32_t status = tb.reg_read(tb::reg::kStatus);
    tb.check(!(status & tb::reg::kStatusRunning), "%s: STATUS 0x%08x shows RUNNING after the reset", name, status);
    tb.run(40);
    tb.on_tick = nullptr;
    tb.check(!output, "%s: a PHY command, write data or AXI ready after the reset %s, before the enable", name,
             point.name);

    // Enable again with requests waiting at the port
    config.same_bank_refresh = (round + 1) % 2 == 1;
    LineSet fresh;
    for (int i = 0; i < 8; ++i) read_line(tb, i % 4, settled_line(tb, settled));
    for (int i = 0; i < 24; ++i) {
      const uint64_t line = next_line + tb.rng() % 1024;
      if (i % 3)
        write_full(tb, fresh, i % 8, line);
      else
        write_partial(tb, fresh, i % 8, line);
    }
    next_line += 4096;
    if (!tb.start(config)) return;
    tb.check(ranks_in_self_refresh(tb) == 0, "%s: ranks 0x%x in self-refresh after the restart", name,
             ranks_in_self_refresh(tb));
    if (!tb.drain()) return;
    read_back(tb, fresh);
    tb.wait_idle_status();
    settled.insert(fresh.begin(), fresh.end());
    tb.progress("%s: restarted after the reset %s, %zu lines read back", name, point.name, fresh.size());
  }
  read_back(tb, settled);
}
