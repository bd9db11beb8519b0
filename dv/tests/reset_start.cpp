// Reset and start-up tests

#include <functional>
#include <iterator>
#include <set>

#include "adr_util.h"
#include "ref_regs.h"

using namespace tests;

// A reset with reads in flight, stray read data after it, and accesses right after enable
TB_TEST(reset_mid_traffic) {
  if (!tb.start()) return;
  const uint64_t base = 0x60000;
  for (int i = 0; i < 128; ++i) tb.axi.write_line(i % 8, base + i, tb::random_line(tb.rng));
  tb.drain();
  tb.wait_idle_status();

  for (int round = 0; round < 3 && !tb.stop_requested(); ++round) {
    // Reads and writes in flight when the reset comes
    for (int i = 0; i < 48; ++i) read_line(tb, i % 8, base + tb.rng() % 128);
    for (int i = 0; i < 8; ++i) tb.axi.write_line(8, base + 200 + i, tb::random_line(tb.rng));
    bool in_flight = false;
    tb.wait_for([&] {
      for (auto& model : tb.ddr) in_flight = in_flight || model->reads_in_flight() > 0;
      return in_flight;
    }, 2000, "reads at the PHY");
    tb.run(tb.rng() % 3);
    tb.progress("reset_mid_traffic: reset with %zu reads outstanding", tb.axi.reads_outstanding());
    tb.reset(4 + static_cast<int>(tb.rng() % 4), true);

    // The first APB access goes out in the first cycle after reset
    const uint32_t id = tb.reg_read(tb::reg::kId);
    tb.check(id == tb::reg::kIdReset, "ID right after reset reads 0x%08x", id);

    // Accesses are waiting when the controller is enabled, so the first one meets the first ready
    for (int i = 0; i < 16; ++i) read_line(tb, i % 4, base + tb.rng() % 128);
    tb.axi.write_line(5, base + 300 + round, tb::random_line(tb.rng));
    tb.program_timing();
    tb.enable(false);
    tb.drain();
  }
  for (int i = 0; i < 128; ++i) read_line(tb, i % 8, base + i);

  // Lines written around a reset hold old or new bytes, or any data or poison where a WR lost its data
  for (int i = 0; i < 8; ++i) read_line(tb, i, base + 200 + i);
  for (int round = 0; round < 3; ++round) read_line(tb, 8, base + 300 + round);
  tb.drain();
}

// Held init-done delays the start, and an access waits at the port until the controller runs
TB_TEST(start_first_cycle) {
  tb.reset();
  tb.phy_pins.init_done = false;
  tb::StartConfig config;
  config.wait_running = false;
  const uint64_t line = 0x70000;
  tb.axi.write_line(3, line, tb::random_line(tb.rng));
  read_line(tb, 4, line);
  if (!tb.start(config)) return;
  tb.run(200);
  tb.check(tb.axi.writes_done == 0 && tb.axi.reads_done == 0, "traffic completed before PHY init-done");
  const uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.check(!(status & tb::reg::kStatusRunning), "STATUS.RUNNING set before PHY init-done (0x%08x)", status);
  tb.phy_pins.init_done = true;
  tb.drain();
  tb.check((tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusRunning) != 0, "STATUS.RUNNING clear after start");
}

// Locked registers refuse writes while enabled, and unknown addresses get PSLVERR
TB_TEST(registers) {
  if (!tb.start()) return;
  bool slverr = false;
  const uint32_t before = tb.apb.read(tb::reg::kTimingBase, &slverr);
  tb.apb.write(tb::reg::kTimingBase, before + 1, &slverr);
  tb.check(slverr, "write to T_RCD while enabled got no PSLVERR");
  const uint32_t after = tb.reg_read(tb::reg::kTimingBase);
  tb.check(after == before, "T_RCD changed from %u to %u while enabled", before, after);
  const uint32_t unknown = tb.apb.read(0x0B0, &slverr);
  tb.check(slverr && unknown == 0, "read of an unlisted address: PSLVERR %d data 0x%08x", slverr, unknown);

  // Disable, wait for idle, rewrite a timing register and enable again
  tb.disable();
  tb.wait_idle_status();
  tb.apb.write(tb::reg::kTimingBase, before, &slverr);
  tb.check(!slverr, "write to T_RCD while disabled got PSLVERR");
  tb.enable(false);
  tb.axi.write_line(0, 0x800, tb::random_line(tb.rng));
  tb.drain();
  read_line(tb, 0, 0x800);
  tb.drain();
}

// STATUS.IDLE is set only after the last column command and its write data have left
TB_TEST(idle_status) {
  if (!tb.start()) return;
  no_backpressure(tb);
  for (int round = 0; round < 8 && !tb.stop_requested(); ++round) {
    for (int i = 0; i < 8 + 4 * round; ++i) tb.axi.write_line(0, 0xa0000 + 64 * round + i, tb::random_line(tb.rng));
    if (round % 2) tb.axi.write_bytes(1, (0xa0000 + 64 * round) * 64 + 9, {1, 2, 3});
    tb.drain();
    const uint64_t start = tb.cycle;
    while (!(tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIdle) && !tb.stop_requested()) {
      if (tb.cycle - start > 20000) {
        tb.error("STATUS.IDLE not set within 20000 cycles");
        return;
      }
    }
    const uint64_t idle_seen = tb.cycle;
    for (int i = 0; i < 32 && !tb.stop_requested(); ++i) {
      tb.tick();
      for (int s = 0; s < tb.build.num_subch; ++s) {
        const qz::PhyOut& out = tb.phy_pins.out[s];
        tb.check(!out.col_valid && !out.wrdata_valid,
                 "subchannel %d: %s %llu cycles after STATUS.IDLE read 1", s,
                 out.col_valid ? "column command" : "write data",
                 static_cast<unsigned long long>(tb.cycle - idle_seen));
      }
    }
    tb.progress("idle_status: round %d, STATUS.IDLE at cycle %llu", round, static_cast<unsigned long long>(idle_seen));
  }
}

namespace {

bool wait_running(tb::Tb& tb, uint64_t limit) {
  return tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusRunning) != 0; }, limit,
                     "STATUS.RUNNING");
}

// Reset now, check the first APB access after it, enable with requests
// already waiting at the port, and read every written line back
void reset_and_restart(tb::Tb& tb, LineSet& lines, const char* what, const std::function<void()>& program = nullptr) {
  tb.progress("reset_states: reset %s with %zu writes and %zu reads outstanding", what, tb.axi.writes_outstanding(),
              tb.axi.reads_outstanding());
  tb.misc.adr_req = false;
  tb.reset(4 + static_cast<int>(tb.rng() % 4), true);
  const uint32_t id = tb.reg_read(tb::reg::kId);
  tb.check(id == tb::reg::kIdReset, "ID right after a reset %s reads 0x%08x", what, id);

  const uint32_t asleep = ranks_in_self_refresh(tb);
  int n = 0;
  for (uint64_t line : lines)
    if (n++ < 8) read_line(tb, n % 4, line);
  write_full(tb, lines, 5, 0x7f000 + tb.rng() % 4096);
  tb.program_timing();
  if (program) program();
  tb.enable(asleep != 0, rank_bits(tb) & ~asleep);
  if (!wait_running(tb, 4000)) return;
  tb.check(ranks_in_self_refresh(tb) == 0, "ranks 0x%x in self-refresh after the start that followed a reset %s",
           ranks_in_self_refresh(tb), what);
  tb.drain(200000);
  read_back(tb, lines);
  tb.progress("reset_states: restarted after the reset %s, %zu lines read back", what, lines.size());
}

void queue_traffic(tb::Tb& tb, LineSet& lines, uint64_t base, int count) {
  for (int i = 0; i < count; ++i) {
    const uint64_t line = base + tb.rng() % 512;
    if (i % 3)
      write_full(tb, lines, i % 8, line);
    else
      write_partial(tb, lines, i % 8, line);
    if (i % 4 == 0) read_line(tb, 8 + i % 4, base + tb.rng() % 512);
  }
}

// Read two rows of one bank in turn, one read at a time, until done() holds
bool hammer(tb::Tb& tb, int subch, int rank, int bg, int bank, int row, int reads,
            const std::function<bool()>& done) {
  bool hit = false;
  for (int i = 0; i < reads && !hit && !tb.stop_requested(); ++i) {
    tb::ReadPtr read = read_line(tb, i % 4, line_at(tb, subch, rank, bg, bank, i % 2 ? row + 8 : row, i % 64));
    tb.wait_for([&] {
      hit = hit || done();
      return hit || read->done;
    }, 5000, "a hammer read");
  }
  return hit;
}

}  // namespace

// A reset in each state of the controller: power-down, isolation, ADR drain,
// self-refresh, a running neighbor refresh and a bank sweep
TB_TEST(reset_states) {
  const uint32_t threshold = 24;
  tb::StartConfig config;
  config.pd_idle = 16;
  if (!tb.start(config)) return;
  tb.ref.set_recovery_rules(true);
  LineSet lines;
  queue_traffic(tb, lines, 0x61000, 64);
  tb.drain();
  tb.wait_idle_status();

  // Power-down
  if (!tb.wait_for([&] { return ranks_in_power_down(tb) == rank_bits(tb); }, 4000, "every rank in power-down")) return;
  reset_and_restart(tb, lines, "in power-down");

  // Isolation, whose line the reset leaves undefined
  std::set<uint64_t> flipped;
  for (int i = 0; i < 4; ++i) {
    const uint64_t line = *std::next(lines.begin(), static_cast<long>(tb.rng() % lines.size()));
    tb.flip_stored(line, static_cast<int>(tb.rng() % 5), static_cast<int>(tb.rng() % 16), 0x04);
    flipped.insert(line);
    read_line(tb, 12, line);
  }
  bool isolating = false;
  for (int poll = 0; poll < 400 && !isolating && !tb.stop_requested(); ++poll)
    isolating = tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating;
  tb.check(isolating, "STATUS.ISOLATING never set after reads of flipped lines");
  tb.run(tb.rng() % 64);
  reset_and_restart(tb, lines, "during an isolation");

  // Rewrite the flipped lines so that no pattern is left
  for (uint64_t line : flipped) write_full(tb, lines, 6, line);
  tb.drain();

  // ADR drain, possibly between the SRE of two ranks
  queue_traffic(tb, lines, 0x62000, 96);
  tb.run(30);
  tb.misc.adr_req = true;
  tb.run(20 + tb.rng() % 300);
  reset_and_restart(tb, lines, "during an ADR drain");

  // Self-refresh after a completed drain
  queue_traffic(tb, lines, 0x63000, 48);
  if (adr_raise(tb, 40000, "reset_states") == qz::kNever) return;
  check_adr_done(tb, lines, "reset_states");
  tb.ref.settled();
  reset_and_restart(tb, lines, "in self-refresh");

  // Neighbor refresh at a scaled threshold
  tb.misc.adr_req = false;
  tb.reset();
  tb::StartConfig rh_config;
  rh_config.rh_threshold = threshold;
  if (!tb.start(rh_config)) return;
  const int row = 3000 + static_cast<int>(tb.rng() % 1000);
  const bool running = hammer(tb, 0, 0, 4, 1, row, 8 * static_cast<int>(threshold), [&] {
    const qz::PhyOut& out = tb.phy_pins.out[0];
    if (!out.row_valid || out.row_cmd != static_cast<uint8_t>(qz::RowCmd::kAct) || out.row_rank != 0 ||
        out.row_bg != 4 || out.row_bank != 1)
      return false;
    const int offset = static_cast<int>(out.row_row) - row;
    return (offset >= -2 && offset <= 2 && offset != 0) || (offset >= 6 && offset <= 10 && offset != 8);
  });
  tb.check(running, "no neighbor-refresh ACT at RH_THRESHOLD %u", threshold);
  const auto rh_program = [&] { tb.reg_write(tb::reg::kRhThreshold, threshold); };
  reset_and_restart(tb, lines, "during a neighbor refresh", rh_program);

  // Bank sweep after more rows of one rank reach the threshold than the table holds
  // The swept bank is held for the whole sweep, so stop at the first sign of it
  bool sweeping = false;
  const auto sweep_seen = [&] {
    if (tb.cycle % 32 == 0) sweeping = tb.reg_read(tb::reg::kStatus) & QZ_DMC_STATUS_RH_SWEEP_MASK;
    return sweeping;
  };
  for (int pair = 0; pair < 24 && !sweeping && !tb.stop_requested(); ++pair) {
    const int base_row = 5000 + 300 * pair;
    hammer(tb, 0, 0, pair % 8, (pair / 8) % 4, base_row, 2 * static_cast<int>(threshold) + 4, sweep_seen);
  }
  tb.check(sweeping, "STATUS.RH_SWEEP never set after 24 pairs of rows reached the threshold");
  tb.run(tb.rng() % 2000);
  reset_and_restart(tb, lines, "during a bank sweep", rh_program);
}

// The registers of recovery, scrub, row hammer, power-down and ADR: reset
// values, reserved bits, read-only and locked behaviour, and the status and
// interrupt bits of events
TB_TEST(registers_fields) {
  tb.reset();
  qz::RegModel model(tb.build);
  int checked = 0;

  // Reset value of every listed register. STATUS.INIT_DONE and STATUS.IDLE
  // follow the PHY input and the empty queues, which the reset value of the
  // table does not settle, so they are left out.
  for (const qz::RegSpec& spec : qz::register_table()) {
    bool slverr = false;
    const uint32_t value = tb.apb.read(spec.offset, &slverr);
    qz::RegExpect want = model.read(spec.offset);
    if (spec.offset == tb::reg::kStatus) want.known &= ~(QZ_DMC_STATUS_INIT_DONE_MASK | tb::reg::kStatusIdle);
    if (want.slverr_known) tb.check(slverr == want.slverr, "%s: PSLVERR %d on a read after reset", spec.name, slverr);
    tb.check((value & want.known) == (want.data & want.known), "%s reads 0x%08x after reset, expected 0x%08x",
             spec.name, value, want.data);
    ++checked;
  }
  tb.progress("registers_fields: %d reset values checked", checked);

  // Reserved bits, read-only registers and software fields, before enable
  for (const qz::RegSpec& spec : qz::register_table()) {
    if (spec.offset == tb::reg::kCtrl || spec.access == qz::RegAccess::kWO) continue;
    for (const uint32_t pattern : {0xffffffffu, 0x5a5a5a5au}) {
      bool slverr = false;
      tb.apb.write(spec.offset, pattern, &slverr);
      const qz::RegExpect wrote = model.write(spec.offset, pattern);
      tb.check(slverr == wrote.slverr, "%s: PSLVERR %d on a write of 0x%08x before enable", spec.name, slverr,
               pattern);
      const uint32_t value = tb.reg_read(spec.offset);
      qz::RegExpect want = model.read(spec.offset);
      if (spec.offset == tb::reg::kStatus) want.known &= ~(QZ_DMC_STATUS_INIT_DONE_MASK | tb::reg::kStatusIdle);
      tb.check((value & want.known) == (want.data & want.known), "%s reads 0x%08x after a write of 0x%08x, expected 0x%08x",
               spec.name, value, pattern, want.data);
    }
    if (spec.access != qz::RegAccess::kRO) {
      tb.apb.write(spec.offset, spec.reset(tb.build));
      model.write(spec.offset, spec.reset(tb.build));
    }
  }

  // START_MODE and AWAKE_RANKS read back with ENABLE clear
  tb.reg_write(tb::reg::kCtrl, QZ_DMC_CTRL_START_MODE_MASK | QZ_DMC_CTRL_AWAKE_RANKS_MASK);
  const uint32_t ctrl = tb.reg_read(tb::reg::kCtrl);
  tb.check((ctrl & QZ_DMC_CTRL_START_MODE_MASK) != 0, "CTRL 0x%08x: START_MODE does not read back", ctrl);
  tb.reg_write(tb::reg::kCtrl, 0);
  const uint32_t t_pd = tb.reg_read(QZ_DMC_T_PD);
  tb.check(t_pd == QZ_DMC_T_PD_RESET, "T_PD reads %u after restoring, expected %u", t_pd, QZ_DMC_T_PD_RESET);

  // Locked registers refuse writes while enabled
  if (!tb.start()) return;
  model.write(tb::reg::kCtrl, tb::reg::kCtrlEnable);
  int locked = 0;
  for (const qz::RegSpec& spec : qz::register_table()) {
    if (spec.access != qz::RegAccess::kRWLocked) continue;
    const uint32_t before = tb.reg_read(spec.offset);
    bool slverr = false;
    tb.apb.write(spec.offset, before ^ 0x1u, &slverr);
    const uint32_t after = tb.reg_read(spec.offset);
    tb.check(slverr, "%s: no PSLVERR on a write while enabled", spec.name);
    tb.check(after == before, "%s changed from 0x%08x to 0x%08x while enabled", spec.name, before, after);
    ++locked;
  }
  tb.progress("registers_fields: %d locked registers refused writes while enabled", locked);

  // Read-only counters ignore writes without PSLVERR
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (const uint32_t addr : {tb::reg::iso_count(s), tb::reg::scrub_count(s), tb::reg::rh_mitig_count(s)}) {
      const uint32_t before = tb.reg_read(addr);
      bool slverr = false;
      tb.apb.write(addr, 0xffffffffu, &slverr);
      const uint32_t after = tb.reg_read(addr);
      tb.check(!slverr && after == before, "counter 0x%03x: PSLVERR %d, 0x%08x became 0x%08x on a write", addr, slverr,
               before, after);
    }
  bool slverr = false;
  tb.apb.write(QZ_DMC_RH_SWEEP_COUNT, 0xffffffffu, &slverr);
  const uint32_t sweeps = tb.reg_read(QZ_DMC_RH_SWEEP_COUNT);
  tb.check(!slverr && sweeps == 0, "RH_SWEEP_COUNT: PSLVERR %d, reads 0x%08x after a write", slverr, sweeps);

  // An isolation sets ISO_COUNT, INT_STATUS.ISOLATION, and the bit clears by writing 1
  tb.ref.set_recovery_rules(true);
  const uint64_t line = line_at(tb, 0, 0, 3, 2, 0x55, 9);
  tb.axi.write_line(0, line, tb::random_line(tb.rng));
  tb.drain();
  tb.wait_idle_status();
  const int subch = tb.subch_of(line);
  const uint32_t iso_before = tb.reg_read(tb::reg::iso_count(subch));
  tb.flip_stored(line, 1, 5, 0x20);
  read_line(tb, 1, line);
  tb.drain();
  tb.wait_idle_status();
  const uint32_t iso_after = tb.reg_read(tb::reg::iso_count(subch));
  tb.check((iso_after & 0xffff) > (iso_before & 0xffff), "ISO_COUNT 0x%08x did not count the isolation (was 0x%08x)",
           iso_after, iso_before);
  uint32_t flags = tb.reg_read(tb::reg::kIntStatus);
  tb.check(flags & tb::reg::kIntIsolation, "INT_STATUS 0x%08x: ISOLATION clear after an isolation", flags);
  tb.reg_write(tb::reg::kIntStatus, 0);
  tb.check(tb.reg_read(tb::reg::kIntStatus) & tb::reg::kIntIsolation, "a write of 0 cleared INT_STATUS.ISOLATION");
  tb.reg_write(tb::reg::kIntStatus, tb::reg::kIntIsolation);
  flags = tb.reg_read(tb::reg::kIntStatus);
  tb.check(!(flags & tb::reg::kIntIsolation), "INT_STATUS 0x%08x: ISOLATION not cleared by writing 1", flags);

  // A software mark sets STATUS.DEGRADED and INT_STATUS.DEGRADED
  tb.set_device_mark(0, 0, 4);
  uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.check((status >> tb::reg::kStatusDegradedShift) & 1, "STATUS 0x%08x: DEGRADED clear for a marked rank", status);
  tb.check(tb.reg_read(tb::reg::kIntStatus) & tb::reg::kIntDegraded, "INT_STATUS.DEGRADED clear after a mark");
  tb.reg_write(tb::reg::kIntStatus, tb::reg::kIntDegraded);
  tb.set_device_mark(0, 0, -1);
  status = tb.reg_read(tb::reg::kStatus);
  tb.check(!((status >> tb::reg::kStatusDegradedShift) & 1), "STATUS 0x%08x: DEGRADED set after the mark was cleared",
           status);

  // ADR sets STATUS.ADR_ACTIVE at once and ADR_DONE with INT_STATUS.ADR_DONE at the end
  LineSet lines = {line};
  tb.misc.adr_req = true;
  tb.run(6);
  status = tb.reg_read(tb::reg::kStatus);
  tb.check(status & QZ_DMC_STATUS_ADR_ACTIVE_MASK, "STATUS 0x%08x: ADR_ACTIVE clear during ADR", status);
  if (!tb.wait_for([&] { return tb.misc.adr_done; }, 20000, "o_adr_done")) return;
  check_adr_done(tb, lines, "registers_fields");
  adr_release(tb, "registers_fields");
  tb.run(4);
  status = tb.reg_read(tb::reg::kStatus);
  tb.check(!(status & (QZ_DMC_STATUS_ADR_ACTIVE_MASK | QZ_DMC_STATUS_ADR_DONE_MASK)),
           "STATUS 0x%08x: ADR bits set after ADR fell", status);
  flags = tb.reg_read(tb::reg::kIntStatus);
  tb.check(!(flags & tb::reg::kIntAdrDone), "INT_STATUS 0x%08x: ADR_DONE not cleared by writing 1", flags);
  read_line(tb, 2, line);
  tb.drain();
}
