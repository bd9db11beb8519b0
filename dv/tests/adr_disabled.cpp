// ADR drain of a disabled controller

#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

#include "adr_util.h"

using namespace tests;

namespace {

// PHY commands and AXI readies seen at the end of every cycle
class DisabledWatch {
 public:
  explicit DisabledWatch(tb::Tb& tb) : tb_(tb) {
    tb_.on_tick = [this] {
      if (readies_low && (tb_.axi_pins.awready || tb_.axi_pins.arready)) {
        if (ready_cycles++ == 0) first_ready = tb_.cycle;
      }
      for (int s = 0; s < tb_.build.num_subch; ++s) {
        const qz::PhyOut& out = tb_.phy_pins.out[s];
        if (out.col_valid && out.col_wr) ++wr_commands;
        const bool refresh = out.row_valid && (out.row_cmd == static_cast<uint8_t>(qz::RowCmd::kRefAb) ||
                                               out.row_cmd == static_cast<uint8_t>(qz::RowCmd::kRefSb));
        if (refresh) ++refreshes[2 * s + out.row_rank];
      }
    };
  }
  ~DisabledWatch() { tb_.on_tick = nullptr; }

  bool readies_low = false;
  uint64_t ready_cycles = 0;
  uint64_t first_ready = 0;
  uint64_t wr_commands = 0;
  std::array<uint64_t, 4> refreshes{};

 private:
  tb::Tb& tb_;
};

bool wait_aw_stall(tb::Tb& tb, int run, uint64_t limit) {
  int stalled = 0;
  const uint64_t start = tb.cycle;
  while (!tb.stop_requested() && tb.cycle - start < limit) {
    if (tb.axi.queued_aw() == 0) return false;
    tb.tick();
    stalled = (tb.axi_pins.awvalid && !tb.axi_pins.awready) ? stalled + 1 : 0;
    if (stalled >= run) return true;
  }
  return false;
}

int accepted_lines_without_b(const std::vector<tb::WritePtr>& writes) {
  int lines = 0;
  for (const auto& write : writes)
    if (write->aw_cycle != qz::kNever && write->b_cycle == qz::kNever) lines += std::max(write->lines, 1);
  return lines;
}

}  // namespace

// Journal writes, partial writes to new rows of one bank per subchannel and
// reads are in flight when CTRL.ENABLE is cleared and ADR rises
TB_TEST(adr_drain_disabled) {
  const char* name = "adr_drain_disabled";
  tb::StartConfig config;
  config.persist_base = 0x40;
  config.persist_limit = 0x80;
  if (!tb.start(config)) return;
  DisabledWatch watch(tb);
  const uint64_t journal_base = 0x40ull * 4096 / qz::kLineBytes;
  const uint64_t journal_lines = 0x40ull * 4096 / qz::kLineBytes;
  LineSet lines;

  // Write journal lines and see their B
  for (int i = 0; i < 48; ++i) {
    const uint64_t line = journal_base + tb.rng() % journal_lines;
    if (i % 4)
      write_full(tb, lines, i % 8, line);
    else
      write_partial(tb, lines, i % 8, line);
  }
  if (!tb.drain()) return;
  tb.progress("%s: %zu journal lines acknowledged", name, lines.size());

  // Fill the write path with partial writes to new rows of one bank per
  // subchannel, with journal writes and reads between them
  tb.axi.aw_gap = tb.axi.w_gap = 0;
  std::vector<tb::WritePtr> writes;
  std::vector<tb::ReadPtr> reads;
  for (int i = 0; i < 160; ++i) {
    for (int s = 0; s < tb.build.num_subch; ++s)
      writes.push_back(write_partial(tb, lines, i % 16, line_at(tb, s, 0, 5, 2, 0x400 + i, i % 64)));
    if (i % 4 == 0) {
      const uint64_t line = journal_base + tb.rng() % journal_lines;
      writes.push_back(i % 8 ? write_full(tb, lines, i % 16, line) : write_partial(tb, lines, i % 16, line));
    }
    if (i % 10 == 0) reads.push_back(read_line(tb, 16 + i % 4, journal_base + tb.rng() % journal_lines));
  }
  const bool full = wait_aw_stall(tb, 32, 20000);
  tb.check(full, "%s: the write path never stalled, so the queues were not full", name);
  if (!full) return;

  // Clear CTRL.ENABLE and expect the readies low from the next cycle
  tb.disable();
  watch.readies_low = true;
  const uint64_t disabled = tb.cycle;
  std::vector<tb::WritePtr> waiting_writes;
  std::vector<tb::ReadPtr> waiting_reads;
  for (const auto& write : writes)
    if (write->aw_cycle == qz::kNever) waiting_writes.push_back(write);
  for (const auto& read : reads)
    if (read->ar_cycle == qz::kNever) waiting_reads.push_back(read);
  tb.progress("%s: CTRL.ENABLE cleared, %zu writes and %zu reads wait at the port, %d accepted lines without B", name,
              waiting_writes.size(), waiting_reads.size(), accepted_lines_without_b(writes));

  // Bound of the drain with no fault, so no isolation and no sweep
  tb.run(tb.rng() % 8);
  qz::AdrLoad load;
  load.front_end_lines = accepted_lines_without_b(writes);
  load.phy_read_latency = phy_read_latency(tb);
  load.isolations = 0;
  load.sweeps = 0;
  load.power_down = false;
  const qz::AdrBound bound = qz::adr_drain_bound(drain_settings(tb), load);

  // Raise ADR and wait for o_adr_done
  const uint64_t wr_before = watch.wr_commands;
  const uint64_t took = adr_raise(tb, 4 * bound.total + 1000, name);
  if (took == qz::kNever) return;
  const uint64_t drained = watch.wr_commands - wr_before;
  bound.print();
  std::printf("%s: measured %llu cycles, bound %llu cycles (%.1f%%), %llu WRs in the drain\n", name,
              static_cast<unsigned long long>(took), static_cast<unsigned long long>(bound.total),
              100.0 * static_cast<double>(took) / static_cast<double>(bound.total),
              static_cast<unsigned long long>(drained));
  tb.check(took <= bound.total, "%s: drain took %llu cycles, bound %llu", name, static_cast<unsigned long long>(took),
           static_cast<unsigned long long>(bound.total));
  tb.check(drained > 0, "%s: no WR between i_adr_req and o_adr_done, so the queues were empty at ADR", name);
  check_adr_done(tb, lines, name);

  // Drop the request and stay disabled for six refresh intervals
  adr_release(tb, name);
  const uint64_t released = tb.cycle;
  const std::array<uint64_t, 4> refreshes_before = watch.refreshes;
  tb.run(6 * tb::reg::kRefiReset);
  tb.progress("%s: %llu cycles disabled after the ADR", name, static_cast<unsigned long long>(tb.cycle - released));

  // Check the disabled controller after the ADR
  tb.check(watch.ready_cycles == 0, "%s: AWREADY or ARREADY high in %llu cycles with CTRL.ENABLE 0, first at cycle %llu",
           name, static_cast<unsigned long long>(watch.ready_cycles),
           static_cast<unsigned long long>(watch.first_ready));
  int accepted_late = 0;
  for (const auto& write : waiting_writes) accepted_late += write->aw_cycle != qz::kNever || write->w_beats_done != 0;
  for (const auto& read : waiting_reads) accepted_late += read->ar_cycle != qz::kNever;
  tb.check(accepted_late == 0, "%s: %d requests accepted after CTRL.ENABLE was cleared at cycle %llu", name,
           accepted_late, static_cast<unsigned long long>(disabled));
  int held = 0;
  for (const auto& read : reads) held += read->ar_cycle != qz::kNever && !read->done;
  tb.check(held == 0, "%s: %d accepted reads not answered after the ADR", name, held);
  tb.check(ranks_in_self_refresh(tb) == 0, "%s: ranks 0x%x still in self-refresh after the ADR", name,
           ranks_in_self_refresh(tb));
  const uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.check(!(status & (QZ_DMC_STATUS_ADR_ACTIVE_MASK | QZ_DMC_STATUS_ADR_DONE_MASK | QZ_DMC_STATUS_SELF_REFRESH_MASK)),
           "%s: STATUS 0x%08x shows ADR or self-refresh after the ADR", name, status);
  tb.check(status & tb::reg::kStatusIdle, "%s: STATUS 0x%08x not idle with every accepted request done", name, status);
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r) {
      const uint64_t count = watch.refreshes[2 * s + r] - refreshes_before[2 * s + r];
      tb.check(count > 0, "%s: no REF to subchannel %d rank %d in six refresh intervals after the ADR", name, s, r);
    }
  tb.progress("%s: STATUS 0x%08x, readies low since cycle %llu", name, status,
              static_cast<unsigned long long>(disabled));

  // Enable again and read every line back
  watch.readies_low = false;
  const uint64_t enabled = tb.cycle;
  tb.reg_write(tb::reg::kCtrl, tb::reg::kCtrlEnable);
  if (!tb.drain()) return;
  for (const auto& write : waiting_writes)
    tb.check(write->aw_cycle >= enabled, "%s: waiting write accepted at cycle %llu, before the enable", name,
             static_cast<unsigned long long>(write->aw_cycle));
  read_back(tb, lines);
}
