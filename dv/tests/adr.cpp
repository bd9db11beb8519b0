// ADR drain tests

#include <algorithm>
#include <cstdio>
#include <map>
#include <vector>

#include "adr_util.h"
#include "fault_watch.h"

using namespace tests;

namespace {

uint64_t random_line_below(tb::Tb& tb, uint64_t lines) { return tb.rng() % lines; }

uint32_t iso_total(tb::Tb& tb) {
  uint32_t sum = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) sum += tb.reg_read(tb::reg::iso_count(s)) & 0xffff;
  return sum;
}

uint32_t mitig_total(tb::Tb& tb) {
  uint32_t sum = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) sum += tb.reg_read(tb::reg::rh_mitig_count(s));
  return sum;
}

// Lines of accepted writes whose B has not been seen, the front-end share of the bound
int lines_without_b(const std::vector<tb::WritePtr>& writes) {
  int lines = 0;
  for (const auto& write : writes)
    if (write->aw_cycle != qz::kNever && write->b_cycle == qz::kNever) lines += std::max(write->lines, 1);
  return lines;
}

// Wait until the write address channel has stalled for a run of cycles, which
// shows that the write path is full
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

// Measured drain time against the bound of the reference model
void check_bound(tb::Tb& tb, uint64_t took, const qz::AdrBound& bound, const char* name) {
  bound.print();
  std::printf("%s: measured %llu cycles, bound %llu cycles (%.1f%%)\n", name, static_cast<unsigned long long>(took),
              static_cast<unsigned long long>(bound.total), 100.0 * static_cast<double>(took) / bound.total);
  tb.check(took <= bound.total, "%s: drain took %llu cycles, bound %llu", name, static_cast<unsigned long long>(took),
           static_cast<unsigned long long>(bound.total));
}

bool row_command(const qz::PhyOut& out, qz::RowCmd cmd) {
  return out.row_valid && out.row_cmd == static_cast<uint8_t>(cmd);
}

}  // namespace

// Full write queues of every subchannel, at random banks and then all in one
// bank per subchannel, drained within the bound of the reference model
TB_TEST(adr_full_queue) {
  if (!tb.start()) return;
  tb.axi.aw_gap = tb.axi.w_gap = 0;
  const uint64_t capacity_lines = tb.ref.capacity_bytes() / qz::kLineBytes;
  const char* const phase_name[] = {"random banks", "one bank per subchannel"};
  for (int phase = 0; phase < 2 && !tb.stop_requested(); ++phase) {
    LineSet lines;
    std::vector<tb::WritePtr> writes;
    int partial = 0;

    // Queue more lines than the write queues hold. At random banks most lines
    // are partial and reads compete for the bus, because full lines to
    // random banks drain as fast as the port delivers them.
    for (int i = 0; i < 200; ++i)
      for (int s = 0; s < tb.build.num_subch; ++s) {
        const uint64_t line = phase == 0 ? random_line_below(tb, capacity_lines)
                                         : line_at(tb, s, 0, 5, 2, 0x400 + i, i % 64);
        const bool part = phase == 0 ? tb.rng() % 4 != 0 : tb.rng() % 2 != 0;
        partial += part;
        writes.push_back(part ? write_partial(tb, lines, i % 16, line) : write_full(tb, lines, i % 16, line));
        if (phase == 0 && i % 2 == 0) read_line(tb, 16 + s, random_line_below(tb, capacity_lines));
      }
    const bool full = wait_aw_stall(tb, 32, 20000);
    tb.progress("adr_full_queue %s: write path full %d, %d partial lines queued", phase_name[phase], full, partial);
    tb.check(full, "adr_full_queue %s: the write path never stalled, so the queues were not full", phase_name[phase]);

    // Load of the bound: no fault, so no isolation, and no sweep at the default threshold
    qz::AdrLoad load;
    load.front_end_lines = lines_without_b(writes);
    load.phy_read_latency = phy_read_latency(tb);
    load.isolations = 0;
    load.sweeps = 0;
    load.power_down = false;
    const qz::AdrBound bound = qz::adr_drain_bound(drain_settings(tb), load);

    const uint64_t took = adr_raise(tb, 4 * bound.total + 1000, "adr_full_queue");
    if (took == qz::kNever) return;
    check_bound(tb, took, bound, phase_name[phase]);
    check_adr_done(tb, lines, "adr_full_queue");
    adr_release(tb, "adr_full_queue");
    tb.drain(200000);
    read_back(tb, lines);
  }
}

// ADR while reads wait for their retry after an uncorrectable first read
TB_TEST(adr_during_retry) {
  if (!tb.start()) return;
  const uint64_t base = 0x31000;
  LineSet lines;
  for (int i = 0; i < 64; ++i) write_full(tb, lines, i % 8, base + i);
  tb.drain();
  tb.wait_idle_status();

  for (int round = 0; round < 4 && !tb.stop_requested(); ++round) {
    // Two flipped bits in one beat make the first read uncorrectable and the retry clean
    for (int i = 0; i < 12; ++i) {
      const uint64_t line = base + (tb.rng() % 64);
      tb.transient(line, static_cast<int>(tb.rng() % 5), static_cast<int>(tb.rng() % 16), 0x11);
      read_line(tb, 8 + i % 4, line);
    }
    for (int i = 0; i < 16; ++i) {
      const uint64_t line = base + 64 + round * 16 + i;
      if (i % 3)
        write_full(tb, lines, i % 8, line);
      else
        write_partial(tb, lines, i % 8, base + (tb.rng() % 64));
    }
    tb.run(20 + tb.rng() % 120);
    if (adr_raise(tb, 40000, "adr_during_retry") == qz::kNever) return;
    check_adr_done(tb, lines, "adr_during_retry");
    adr_release(tb, "adr_during_retry");
    tb.drain(100000);
    tb.progress("adr_during_retry: round %d done, %llu poisoned reads", round,
                static_cast<unsigned long long>(tb.axi.poison_seen));
  }
  read_back(tb, lines);
}

// ADR while isolations run and queue, with writes to the isolated lines issued
// around the start of the block
TB_TEST(adr_during_isolation) {
  if (!tb.start()) return;
  tb.ref.set_recovery_rules(true);
  const uint64_t base = 0x52000;
  LineSet lines;
  for (int i = 0; i < 32; ++i) write_full(tb, lines, i % 8, base + i);
  tb.drain();
  tb.wait_idle_status();
  const uint32_t iso_before = iso_total(tb);

  for (int round = 0; round < 4 && !tb.stop_requested(); ++round) {
    // A stored single-bit flip gives a provisional correction, so each read isolates its line
    std::vector<uint64_t> flipped;
    for (int i = 0; i < 6; ++i) {
      const uint64_t line = base + round * 6 + i;
      tb.flip_stored(line, static_cast<int>(tb.rng() % 5), static_cast<int>(tb.rng() % 16),
                     static_cast<uint8_t>(1u << (tb.rng() % 8)));
      flipped.push_back(line);
      read_line(tb, 8 + i % 4, line);
    }

    // Writes to the flipped lines at spacings around the block, and to other lines
    for (size_t i = 0; i < flipped.size(); ++i) {
      tb.run(tb.rng() % 24);
      if (i % 2)
        write_full(tb, lines, 1, flipped[i]);
      else
        write_partial(tb, lines, 2, flipped[i]);
      write_full(tb, lines, 3, base + 100 + round * 8 + i);
    }

    // Raise ADR once an isolation runs or is queued
    bool isolating = false;
    for (int poll = 0; poll < 200 && !isolating && !tb.stop_requested(); ++poll)
      isolating = tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating;
    tb.progress("adr_during_isolation: round %d, STATUS.ISOLATING %d at ADR", round, isolating);
    if (adr_raise(tb, 100000, "adr_during_isolation") == qz::kNever) return;
    const uint32_t status = tb.reg_read(tb::reg::kStatus);
    tb.check(!(status & tb::reg::kStatusIsolating), "STATUS 0x%08x: ISOLATING set at o_adr_done", status);
    check_adr_done(tb, lines, "adr_during_isolation");
    adr_release(tb, "adr_during_isolation");
    tb.drain(100000);
  }
  const uint32_t isolations = iso_total(tb) - iso_before;
  tb.progress("adr_during_isolation: %u isolations", isolations);
  tb.check(isolations > 0, "no isolation ran, so no ADR met one");
  read_back(tb, lines);
}

// ADR in the cycle of a REF, all-bank and same-bank, and with refreshes postponed under load
TB_TEST(adr_during_refresh) {
  for (int mode = 0; mode < 2 && !tb.stop_requested(); ++mode) {
    tb::StartConfig config;
    config.same_bank_refresh = mode == 1;
    tb.reset();
    if (!tb.start(config)) return;
    LineSet lines;
    const uint64_t base = 0x73000 + mode * 0x1000;
    for (int round = 0; round < 3 && !tb.stop_requested(); ++round) {
      for (int i = 0; i < 96; ++i) {
        const uint64_t line = base + round * 96 + i;
        if (i % 4)
          write_full(tb, lines, i % 8, line);
        else
          write_partial(tb, lines, i % 8, line);
        if (i % 3 == 0) read_line(tb, 8 + i % 4, base + tb.rng() % (round * 96 + i + 1));
      }

      // Wait for a REF of any subchannel and raise ADR in that cycle
      const bool seen = tb.wait_for([&] {
        for (int s = 0; s < tb.build.num_subch; ++s)
          if (row_command(tb.phy_pins.out[s], qz::RowCmd::kRefAb) ||
              row_command(tb.phy_pins.out[s], qz::RowCmd::kRefSb))
            return true;
        return false;
      }, 6 * tb::reg::kRefiReset, "a REF");
      if (!seen) return;
      tb.progress("adr_during_refresh: %s refresh, round %d, REF at cycle %llu", mode ? "same-bank" : "all-bank",
                  round, static_cast<unsigned long long>(tb.cycle));
      if (adr_raise(tb, 40000, "adr_during_refresh") == qz::kNever) return;
      check_adr_done(tb, lines, "adr_during_refresh");

      // Stay in self-refresh past a refresh interval, then resume with no debt
      tb.run(2 * tb::reg::kRefiReset);
      adr_release(tb, "adr_during_refresh");
      tb.drain(100000);
    }
    read_back(tb, lines);
  }
}

// ADR while a neighbor refresh holds the bank of queued writes (R6), at a
// scaled threshold, with the device model checking every victim
TB_TEST(adr_during_mitigation) {
  const uint32_t threshold = 24;
  tb.reset();
  for (auto& model : tb.ddr) model->set_rh_threshold(static_cast<int>(threshold), true);
  tb::StartConfig config;
  config.rh_threshold = threshold;
  if (!tb.start(config)) return;
  tb.ref.set_recovery_rules(true);
  LineSet lines;
  const uint32_t mitig_before = mitig_total(tb);

  for (int round = 0; round < 3 && !tb.stop_requested(); ++round) {
    const int subch = round % tb.build.num_subch;
    const int rank = round % tb.build.num_ranks;
    const int bg = 1 + round;
    const int bank = round % 4;
    const int row = 2000 + 1000 * round;

    // Hammer two rows of one bank, one read at a time so that every read
    // opens its row, until a neighbor row of either aggressor is activated
    auto neighbor_act = [&] {
      const qz::PhyOut& out = tb.phy_pins.out[subch];
      if (!row_command(out, qz::RowCmd::kAct) || out.row_rank != rank || out.row_bg != bg || out.row_bank != bank)
        return false;
      const int offset = static_cast<int>(out.row_row) - row;
      return (offset >= -2 && offset <= 2 && offset != 0) || (offset >= 6 && offset <= 10 && offset != 8);
    };
    bool running = false;
    for (int i = 0; i < 8 * static_cast<int>(threshold) && !running && !tb.stop_requested(); ++i) {
      tb::ReadPtr read = read_line(tb, i % 4, line_at(tb, subch, rank, bg, bank, i % 2 ? row + 8 : row, i % 64));
      tb.wait_for([&] {
        running = running || neighbor_act();
        return running || read->done;
      }, 5000, "a hammer read");
    }
    if (!running) {
      tb.error("adr_during_mitigation: no neighbor-refresh ACT after %u reads of each aggressor", 4 * threshold);
      return;
    }
    tb.progress("adr_during_mitigation: round %d, neighbor refresh running at cycle %llu", round,
                static_cast<unsigned long long>(tb.cycle));

    // Queue writes to the held bank and raise ADR while the neighbor refresh runs
    const int aw_gap = tb.axi.aw_gap;
    const int w_gap = tb.axi.w_gap;
    tb.axi.aw_gap = tb.axi.w_gap = 0;
    for (int i = 0; i < 24; ++i) {
      const uint64_t line = line_at(tb, subch, rank, bg, bank, row + 20, i);
      if (i % 3)
        write_full(tb, lines, 4 + i % 4, line);
      else
        write_partial(tb, lines, 4 + i % 4, line);
    }
    tb.run(2);
    tb.axi.aw_gap = aw_gap;
    tb.axi.w_gap = w_gap;

    qz::AdrLoad load;
    load.write_lines = 24;
    load.front_end_lines = 0;
    load.phy_read_latency = phy_read_latency(tb);
    load.isolations = 0;
    load.sweeps = 0;
    load.power_down = false;
    const qz::AdrBound bound = qz::adr_drain_bound(drain_settings(tb, false, threshold), load);
    const uint64_t took = adr_raise(tb, 4 * bound.total + 1000, "adr_during_mitigation");
    if (took == qz::kNever) return;
    check_bound(tb, took, bound, "adr_during_mitigation");
    check_adr_done(tb, lines, "adr_during_mitigation");
    adr_release(tb, "adr_during_mitigation");
    tb.drain(200000);
  }
  const uint32_t mitigations = mitig_total(tb) - mitig_before;
  tb.progress("adr_during_mitigation: %u neighbor refreshes", mitigations);
  tb.check(mitigations > 0, "RH_MITIG_COUNT did not move, so no neighbor refresh ran");
  read_back(tb, lines);
}

// A device dies before its mark, partial writes go to lines that hold
// acknowledged journal bytes, and ADR comes at once (D4). The drain must
// isolate, mark and merge, so both writes survive.
TB_TEST(adr_dead_device_rmw) {
  if (!tb.start()) return;
  tb.ref.set_recovery_rules(true);
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const int subch = tb.build.num_subch - 1;
  const int rank = tb.build.num_ranks - 1;
  const int device = 2;
  LineSet lines;
  std::vector<uint64_t> journal;
  for (int i = 0; i < 8; ++i) {
    const uint64_t line = line_at(tb, subch, rank, i % 8, i % 4, 0x300 + i, 8 + i);
    journal.push_back(line);
    write_full(tb, lines, i % 4, line);
  }
  tb.drain();
  tb.wait_idle_status();

  tb.dead_device(subch, rank, device, qz::DeadMode::kRandom);
  watch.failing(subch, rank, device);
  for (size_t i = 0; i < journal.size(); ++i) write_partial(tb, lines, 5, journal[i]);
  tb.wait_for([&] { return tb.axi.writes_unacked() == 0 && tb.axi.queued_aw() == 0; }, 20000, "the partial writes' B");
  const uint32_t mark_at_adr = tb.reg_read(tb::reg::kDevMark);
  tb.progress("adr_dead_device_rmw: DEV_MARK 0x%08x when ADR rises", mark_at_adr);
  tb.check(tb::Tb::mark_in(mark_at_adr, subch, rank) < 0, "device marked before ADR, so the case is not exercised");

  if (adr_raise(tb, 200000, "adr_dead_device_rmw") == qz::kNever) return;
  watch.poll();
  watch.check_marked(subch, rank);
  tb.ref.set_device_mark(subch, rank, device);
  check_adr_done(tb, lines, "adr_dead_device_rmw");
  adr_release(tb, "adr_dead_device_rmw");

  // After resume both writes read back with OKAY
  read_back(tb, lines);
  tb.check(tb.axi.poison_seen == 0, "%llu poisoned reads after the mark", static_cast<unsigned long long>(tb.axi.poison_seen));
}

// Fences and persistent writes in flight when ADR rises
TB_TEST(adr_fence) {
  tb::StartConfig config;
  config.persist_base = 0x40;
  config.persist_limit = 0x48;
  if (!tb.start(config)) return;
  LineSet lines;
  const uint64_t persistent = 0x40ull * 4096 / qz::kLineBytes;
  const uint64_t plain = 0x90ull * 4096 / qz::kLineBytes;

  for (int round = 0; round < 4 && !tb.stop_requested(); ++round) {
    std::vector<tb::WritePtr> writes;
    std::vector<tb::WritePtr> fences;
    for (int i = 0; i < 48; ++i) {
      const int id = i % 6;
      const uint64_t line = (i % 3 ? persistent : plain) + tb.rng() % 256;
      writes.push_back(i % 4 ? write_full(tb, lines, id, line) : write_partial(tb, lines, id, line));
      if (i % 8 == 7) fences.push_back(tb.axi.fence(id));
    }
    tb.run(10 + tb.rng() % 80);
    if (adr_raise(tb, 40000, "adr_fence") == qz::kNever) return;
    check_adr_done(tb, lines, "adr_fence");

    // A fence B follows the B of every write accepted before it
    int accepted = 0;
    for (const auto& fence : fences) {
      if (fence->aw_cycle == qz::kNever) continue;
      ++accepted;
      for (const auto& write : writes)
        if (write->aw_cycle < fence->aw_cycle)
          tb.check(write->b_cycle != qz::kNever && write->b_cycle <= fence->b_cycle,
                   "fence B at cycle %llu before the B of a write accepted earlier",
                   static_cast<unsigned long long>(fence->b_cycle));
    }
    tb.progress("adr_fence: round %d, %d of %zu fences accepted before ADR", round, accepted, fences.size());
    adr_release(tb, "adr_fence");
    tb.drain(100000);
  }
  const uint32_t count = tb.reg_read(tb::reg::kPersistCount);
  tb.check(count == static_cast<uint32_t>(tb.ref.persistent_lines_written()), "PERSIST_COUNT %u, expected %llu", count,
           static_cast<unsigned long long>(tb.ref.persistent_lines_written()));
  read_back(tb, lines);
}

// ADR, then power loss: the controller is reset while every rank stays in
// self-refresh, and the resume start reads the journal back (R10)
TB_TEST(adr_resume) {
  if (!tb.start()) return;
  LineSet lines;
  for (int i = 0; i < 128; ++i) {
    const uint64_t line = 0x9000 + tb.rng() % 4096;
    if (i % 4)
      write_full(tb, lines, i % 8, line);
    else
      write_partial(tb, lines, i % 8, line);
  }
  tb.run(50 + tb.rng() % 200);
  if (adr_raise(tb, 40000, "adr_resume") == qz::kNever) return;
  check_adr_done(tb, lines, "adr_resume");
  tb.ref.settled();

  // Power loss: i_adr_req falls with the reset, the ranks stay in self-refresh
  tb.misc.adr_req = false;
  tb.reset(8, false);
  tb.check(ranks_in_self_refresh(tb) == rank_bits(tb), "ranks left self-refresh at the power loss");
  tb::StartConfig config;
  config.resume = true;
  if (!tb.start(config)) return;
  tb.check(ranks_in_self_refresh(tb) == 0, "ranks 0x%x still in self-refresh after the resume start",
           ranks_in_self_refresh(tb));
  read_back(tb, lines);
  for (int i = 0; i < 32; ++i) write_full(tb, lines, i % 8, 0x9000 + tb.rng() % 4096);
  tb.drain();
  read_back(tb, lines);
}

// ADR before start-up, short ADR pulses, an enable during ADR, a reset during
// the drain and a reset while the ranks sit in self-refresh
TB_TEST(adr_special) {
  LineSet lines;

  // ADR before the first command: done two cycles after the synchronizer, and no command
  tb.reset();
  tb.misc.adr_req = true;
  const uint64_t raised = tb.cycle;
  bool command = false;
  tb.wait_for([&] {
    command = command || any_command(tb);
    return tb.misc.adr_done;
  }, 16, "o_adr_done before start-up");
  tb.check(tb.cycle - raised <= 6, "o_adr_done %llu cycles after i_adr_req before start-up",
           static_cast<unsigned long long>(tb.cycle - raised));

  // An enable written during that ADR takes effect only when i_adr_req falls
  tb.program_timing();
  tb.enable(false);
  for (int i = 0; i < 400; ++i) {
    tb.tick();
    command = command || any_command(tb);
    tb.check(!tb.axi_pins.awready && !tb.axi_pins.arready, "AXI ready high while ADR holds an early enable");
  }
  tb.check(!command, "a command was sent during an ADR before start-up");
  tb.check(tb.misc.adr_done, "o_adr_done fell during an ADR before start-up");
  const uint32_t early_status = tb.reg_read(tb::reg::kStatus);
  tb.check(!(early_status & tb::reg::kStatusRunning), "STATUS 0x%08x: RUNNING while ADR holds the start", early_status);
  tb.progress("adr_special: ADR before start-up done, enable held");
  adr_release(tb, "adr_special");
  if (!tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusRunning) != 0; }, 4000,
                   "STATUS.RUNNING after the ADR fell"))
    return;
  for (int i = 0; i < 32; ++i) write_full(tb, lines, i % 8, 0xb000 + i);
  tb.drain();

  // ADR that falls before o_adr_done
  for (int pulse = 0; pulse < 4 && !tb.stop_requested(); ++pulse) {
    for (int i = 0; i < 48; ++i) write_full(tb, lines, i % 8, 0xb000 + tb.rng() % 512);
    for (int i = 0; i < 16; ++i) read_line(tb, 8 + i % 4, 0xb000 + tb.rng() % 32);
    tb.run(tb.rng() % 40);
    tb.misc.adr_req = true;
    tb.run(4 + 8 * pulse + tb.rng() % 8);
    const bool done_seen = tb.misc.adr_done;
    adr_release(tb, "adr_special");
    tb.run(8);
    tb.check(!tb.misc.adr_done, "o_adr_done high after a short ADR ended");
    tb.drain(100000);
    tb.progress("adr_special: short ADR %d, o_adr_done %s before it fell", pulse, done_seen ? "seen" : "not seen");
  }
  read_back(tb, lines);

  // A reset right after the first SRE of the drain, so that some ranks can be
  // left awake (E15), with i_adr_req still high after it
  for (int i = 0; i < 64; ++i) write_full(tb, lines, i % 8, 0xc000 + tb.rng() % 512);
  tb.run(20);
  tb.misc.adr_req = true;
  if (!tb.wait_for([&] {
        for (int s = 0; s < tb.build.num_subch; ++s)
          if (row_command(tb.phy_pins.out[s], qz::RowCmd::kSre)) return true;
        return false;
      }, 40000, "the first SRE of the drain"))
    return;
  tb.progress("adr_special: reset after the first SRE with %zu writes outstanding", tb.axi.writes_outstanding());
  tb.reset(6, true);
  const uint64_t after_reset = tb.cycle;
  command = false;
  tb.wait_for([&] {
    command = command || any_command(tb);
    return tb.misc.adr_done;
  }, 16, "o_adr_done after a reset during ADR");
  tb.check(tb.cycle - after_reset <= 6, "o_adr_done %llu cycles after a reset during ADR",
           static_cast<unsigned long long>(tb.cycle - after_reset));
  tb.run(100);
  tb.check(!command && !any_command(tb), "a command was sent after a reset during ADR");
  const uint32_t asleep = ranks_in_self_refresh(tb);
  tb.progress("adr_special: ranks in self-refresh after the reset 0x%x", asleep);
  adr_release(tb, "adr_special");
  tb::StartConfig config;
  config.resume = asleep != 0;
  if (asleep != 0) {
    // The resume start needs the awake ranks named, so enable by hand
    tb.program_timing();
    tb.enable(true, rank_bits(tb) & ~asleep);
    if (!tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusRunning) != 0; }, 4000,
                     "STATUS.RUNNING after the resume start"))
      return;
  } else if (!tb.start(config)) {
    return;
  }
  tb.check(ranks_in_self_refresh(tb) == 0, "ranks 0x%x still in self-refresh after the start", ranks_in_self_refresh(tb));
  read_back(tb, lines);

  // A reset while the ranks sit in self-refresh, then the resume start
  for (int i = 0; i < 32; ++i) write_full(tb, lines, i % 8, 0xd000 + i);
  if (adr_raise(tb, 40000, "adr_special") == qz::kNever) return;
  check_adr_done(tb, lines, "adr_special");
  tb.ref.settled();
  tb.reset(8, false);
  tb.check(ranks_in_self_refresh(tb) == rank_bits(tb), "ranks left self-refresh at a reset");
  tb.wait_for([&] { return tb.misc.adr_done; }, 16, "o_adr_done after a reset in self-refresh");
  adr_release(tb, "adr_special");
  config.resume = true;
  if (!tb.start(config)) return;
  read_back(tb, lines);
}

namespace {

// Rows of one bank flooded to the trigger point, round robin with two reads
// in flight, so every read opens its row
struct Flood {
  int subch = 0;
  int rank = 0;
  int bg = 0;
  int bank = 0;
  int base = 0;
  int rows = 24;
  int first_id = 1;
  int next = 0;
  std::vector<tb::ReadPtr> reads;

  uint64_t line(tb::Tb& tb, int row) const {
    return line_at(tb, subch, rank, bg, bank, row, static_cast<int>(tb.rng() % 64));
  }

  void service(tb::Tb& tb) {
    reads.erase(std::remove_if(reads.begin(), reads.end(), [](const tb::ReadPtr& read) { return read->done; }),
                reads.end());
    while (reads.size() < 2) {
      const int id = first_id + next % 2;
      reads.push_back(read_line(tb, id, line(tb, base + next++ % rows)));
    }
  }
};

// ACTs of each bank at the PHY, with the cycle of the last one
class ActWatch {
 public:
  explicit ActWatch(tb::Tb& tb) : tb_(tb) {
    tb_.on_tick = [this] {
      for (int s = 0; s < tb_.build.num_subch; ++s) {
        const qz::PhyOut& out = tb_.phy_pins.out[s];
        if (!row_command(out, qz::RowCmd::kAct)) continue;
        const int key = bank_key(s, out.row_rank, out.row_bg, out.row_bank);
        ++acts_[key];
        last_[key] = tb_.cycle;
      }
    };
  }
  ~ActWatch() { tb_.on_tick = nullptr; }

  uint64_t acts(const Flood& flood) const { return find(acts_, flood, 0); }
  uint64_t last(const Flood& flood) const { return find(last_, flood, 0); }

 private:
  static int bank_key(int subch, int rank, int bg, int bank) { return ((subch * 2 + rank) * 8 + bg) * 4 + bank; }
  static uint64_t find(const std::map<int, uint64_t>& table, const Flood& f, uint64_t otherwise) {
    auto found = table.find(bank_key(f.subch, f.rank, f.bg, f.bank));
    return found == table.end() ? otherwise : found->second;
  }

  tb::Tb& tb_;
  std::map<int, uint64_t> acts_;
  std::map<int, uint64_t> last_;
};

uint32_t sweeps_started(tb::Tb& tb, int subch) {
  return (tb.reg_read(QZ_DMC_RH_SWEEP_COUNT) & QZ_DMC_RH_SWEEP_COUNT_MASK(subch)) >> QZ_DMC_RH_SWEEP_COUNT_SHIFT(subch);
}

}  // namespace

// ADR while a bank sweep runs and the sweep of a second bank of the same
// subchannel waits, both caused by table overflows at a threshold of 24. The
// drain finishes both sweeps, and its time is held to the bound for two sweeps.
TB_TEST(adr_during_sweep) {
  const uint32_t threshold = 24;
  const char* name = "adr_during_sweep";
  tb.reset();
  for (auto& model : tb.ddr) model->set_rh_threshold(static_cast<int>(threshold), true);
  tb::StartConfig config;
  config.rh_threshold = threshold;
  if (!tb.start(config)) return;
  ActWatch watch(tb);

  // The first bank overflows its rank's table and its sweep starts
  Flood first;
  first.bg = 4;
  first.bank = 1;
  first.base = 2000 + static_cast<int>(tb.rng() % 56000);
  const uint64_t flood_start = tb.cycle;
  while (sweeps_started(tb, 0) == 0) {
    if (tb.stop_requested()) return;
    if (tb.cycle - flood_start > 200000) {
      tb.error("%s: no sweep within 200000 cycles of flooding, %llu ACTs in the bank", name,
               static_cast<unsigned long long>(watch.acts(first)));
      return;
    }
    for (int i = 0; i < 100; ++i) {
      first.service(tb);
      tb.tick();
    }
  }
  tb.progress("%s: first sweep started after %llu cycles and %llu ACTs in subchannel 0 rank 0 bg %d bank %d", name,
              static_cast<unsigned long long>(tb.cycle - flood_start),
              static_cast<unsigned long long>(watch.acts(first)), first.bg, first.bank);

  // A second bank of the same subchannel overflows, in the other rank where
  // there is one, and is held while its sweep waits for the first
  Flood second;
  second.rank = tb.build.num_ranks - 1;
  second.bg = 2;
  second.bank = 3;
  second.rows = tb.build.num_ranks == 2 ? 24 : 48;

  // Other IDs, since the reads of the first bank wait for its sweep and R
  // keeps the order of each ID
  second.first_id = 3;
  second.base = 2000 + static_cast<int>(tb.rng() % 56000);
  const uint64_t second_start = tb.cycle;
  const uint64_t held_for = 4000;
  for (;;) {
    if (tb.stop_requested()) return;
    if (tb.cycle - second_start > 400000) {
      tb.error("%s: the second bank was not held within 400000 cycles, %llu ACTs in it", name,
               static_cast<unsigned long long>(watch.acts(second)));
      return;
    }
    second.service(tb);
    tb.tick();
    if (watch.acts(second) > 0 && tb.cycle - watch.last(second) > held_for) break;
  }
  const uint32_t started = sweeps_started(tb, 0);
  const uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.progress("%s: second bank (rank %d bg %d bank %d) held for %llu cycles after %llu ACTs, %u sweep(s) started, "
              "STATUS 0x%08x",
              name, second.rank, second.bg, second.bank, static_cast<unsigned long long>(held_for),
              static_cast<unsigned long long>(watch.acts(second)), started, status);
  tb.check(started == 1, "%s: %u sweeps started, expected the first running and the second waiting", name, started);
  tb.check(status & QZ_DMC_STATUS_RH_SWEEP_MASK, "%s: STATUS.RH_SWEEP clear with a sweep running", name);

  // Writes to other banks, then ADR
  LineSet lines;
  const int aw_gap = tb.axi.aw_gap;
  tb.axi.aw_gap = tb.axi.w_gap = 0;
  for (int i = 0; i < 24; ++i) {
    const uint64_t line = line_at(tb, static_cast<int>(i % tb.build.num_subch), 0, 6, i % 4, 0x500 + i, i);
    if (i % 3)
      write_full(tb, lines, 4 + i % 4, line);
    else
      write_partial(tb, lines, 4 + i % 4, line);
  }
  tb.run(2);
  tb.axi.aw_gap = tb.axi.w_gap = aw_gap;

  qz::AdrLoad load;
  load.write_lines = 24;
  load.phy_read_latency = phy_read_latency(tb);
  load.isolations = 0;
  load.sweeps = 2;
  load.power_down = false;
  const qz::AdrBound bound = qz::adr_drain_bound(drain_settings(tb, false, threshold), load);
  const uint64_t took = adr_raise(tb, bound.total + 1000, name);
  if (took == qz::kNever) return;
  check_bound(tb, took, bound, name);
  check_adr_done(tb, lines, name);
  const uint32_t after = sweeps_started(tb, 0);
  const uint32_t status_done = tb.reg_read(tb::reg::kStatus);
  tb.progress("%s: %u sweeps started in subchannel 0 at o_adr_done, STATUS 0x%08x", name, after, status_done);
  tb.check(after == 2, "%s: %u sweeps started by o_adr_done, expected 2", name, after);
  tb.check(!(status_done & QZ_DMC_STATUS_RH_SWEEP_MASK), "%s: STATUS.RH_SWEEP set at o_adr_done", name);
  adr_release(tb, name);

  // The held reads of both banks finish, and the lines read back
  tb.drain(100000);
  read_back(tb, lines);
}
