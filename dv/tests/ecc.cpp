// ECC and poison tests

#include <algorithm>

#include "fault_watch.h"
#include "test_util.h"

using namespace tests;

namespace {

// Write a line whose bit under a fault is set to the opposite of the stuck value
qz::LineData line_with_bit(tb::Tb& tb, int device, int beat, uint8_t mask, bool value) {
  qz::LineData data = tb::random_line(tb.rng);
  if (device < 4) {
    uint8_t& byte = data[4 * beat + device];
    byte = value ? static_cast<uint8_t>(byte & ~mask) : static_cast<uint8_t>(byte | mask);
  }
  return data;
}

void settle(tb::Tb& tb) {
  tb.drain();
  tb.wait_idle_status();
}

uint32_t counter_sum(tb::Tb& tb, uint32_t base) {
  uint32_t sum = 0;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r) sum += tb.reg_read(base + 4 * (2 * s + r));
  return sum;
}

}  // namespace

// Single-bit errors in every device are corrected, and each line costs the
// reads of one isolation and one re-read
TB_TEST(ecc_single_bit) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const uint64_t base = 0x80000;
  const int lines = 40;
  for (int i = 0; i < lines; ++i) tb.axi.write_line(0, base + i, tb::random_line(tb.rng));
  settle(tb);
  for (int i = 0; i < lines; ++i) tb.flip_stored(base + i, i % 5, static_cast<int>(tb.rng() % 16), static_cast<uint8_t>(1u << (tb.rng() % 8)));

  // Take the expected reads from the reference model before any read
  std::vector<qz::RecoveryReads> costs;
  int corrected_low = 0;
  int corrected_high = 0;
  for (int i = 0; i < lines; ++i) {
    costs.push_back(tb.ref.recovery_reads(base + i));
    corrected_low += costs.back().corrected_host;
    corrected_high += costs.back().corrected_host + costs.back().corrected_isolation;
  }
  for (auto& model : tb.ddr) model->clear_read_counts();

  // Corrected reads may fill three entries of the isolation queue, so waves of three are never refused
  const int wave = 3 * tb.build.num_subch;
  for (int first = 0; first < lines && !tb.stop_requested(); first += wave) {
    for (int i = first; i < std::min(lines, first + wave); ++i) read_line(tb, i % 8, base + i);
    tb.drain();
  }

  // RDs of each line at the device model
  int over = 0;
  uint32_t fewest = ~0u;
  uint32_t most = 0;
  uint64_t total = 0;
  for (int i = 0; i < lines; ++i) {
    const uint64_t line = base + i;
    const uint32_t seen = tb.ddr[tb.subch_of(line)]->reads_of(tb.loc_of(line));
    fewest = std::min(fewest, seen);
    most = std::max(most, seen);
    total += seen;
    if (seen > static_cast<uint32_t>(costs[i].reads()) && ++over <= 5)
      tb.error("line 0x%llx was read %u times, bound %d (%d host, %d isolation)", static_cast<unsigned long long>(line),
               seen, costs[i].reads(), costs[i].host, costs[i].isolation);
  }
  tb.progress("RDs per line: %u to %u, %llu in all, bound %d per line", fewest, most,
              static_cast<unsigned long long>(total), costs[0].reads());
  tb.check(over == 0, "%d of %d lines read more often than the bound", over, lines);

  const uint32_t corrected = counter_sum(tb, tb::reg::kCeCountBase);
  uint32_t isolations = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) isolations += tb.reg_read(tb::reg::iso_count(s)) & 0xffff;
  tb.progress("CE_COUNT sum %u, bound %d to %d, %u isolations", corrected, corrected_low, corrected_high, isolations);
  tb.check(corrected >= static_cast<uint32_t>(corrected_low) && corrected <= static_cast<uint32_t>(corrected_high),
           "CE_COUNT sum %u, expected %d to %d", corrected, corrected_low, corrected_high);
  tb.check(isolations == static_cast<uint32_t>(lines), "%u isolations for %d flipped lines", isolations, lines);
  const uint32_t status = tb.reg_read(tb::reg::kIntStatus);
  tb.check(status & tb::reg::kIntCe, "INT_STATUS.CE not set after corrected reads (0x%08x)", status);
  tb.check(tb.axi.poison_seen == 0, "poison returned for single-bit errors");
}

// Double-bit errors stay uncorrectable after the retry and return poison
TB_TEST(ecc_double_bit) {
  if (!tb.start()) return;
  const uint64_t base = 0x81000;
  const int lines = 16;
  for (int i = 0; i < lines; ++i) tb.axi.write_line(0, base + i, tb::random_line(tb.rng));
  settle(tb);
  for (int i = 0; i < lines; ++i) {
    const int beat = static_cast<int>(tb.rng() % 16);
    if (i % 2) {
      tb.flip_stored(base + i, i % 5, beat, 0x11);
    } else {
      // Two single-bit errors in two beats make the line uncorrectable too
      tb.flip_stored(base + i, i % 4, beat, 0x02);
      tb.flip_stored(base + i, (i + 1) % 4, (beat + 5) % 16, 0x40);
    }
  }
  for (int i = 0; i < lines; ++i) read_line(tb, i % 8, base + i);
  tb.drain();
  tb.check(tb.axi.poison_seen > 0, "no poisoned beat returned");
  tb.check(counter_sum(tb, tb::reg::kUeCountBase) > 0, "UE_COUNT stayed 0");
  tb.check(tb.reg_read(tb::reg::kIntStatus) & tb::reg::kIntUe, "INT_STATUS.UE not set");
}

// A transient double-bit error is gone on the retry, so the data returns clean
TB_TEST(ecc_transient_retry) {
  if (!tb.start()) return;
  const uint64_t base = 0x82000;
  for (int i = 0; i < 16; ++i) tb.axi.write_line(0, base + i, tb::random_line(tb.rng));
  settle(tb);
  for (int i = 0; i < 16; ++i) {
    tb.transient(base + i, i % 5, static_cast<int>(tb.rng() % 16), i % 2 ? 0x81 : 0x08);
    read_line(tb, 2, base + i);
    tb.drain();
  }
  tb.check(tb.axi.poison_seen == 0, "poison returned although the retry was clean");
}

// A stuck lane gets its device marked by the isolation, and the degraded rank takes partial writes
TB_TEST(ecc_stuck_lane_mark) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const uint64_t base = line_at(tb, 0, 0, 0, 0, 0x120, 0);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 24; ++i) lines.push_back(base + static_cast<uint64_t>(i) * tb.build.num_subch);
  for (uint64_t line : lines) tb.axi.write_line(0, line, tb::random_line(tb.rng));
  settle(tb);
  tb.stuck_lane(0, 0, 2, 5, true);
  watch.failing(0, 0, 2);
  for (uint64_t line : lines) read_line(tb, 1, line);
  tb.drain();
  watch.poll();
  tb.progress("stuck lane before the mark: %llu poisoned beats", static_cast<unsigned long long>(tb.axi.poison_seen));
  tb.check(watch.marked(0, 0), "the stuck lane did not get device 2 marked");
  watch.check_marked(0, 0);

  // A register write of the same mark keeps it
  tb.set_device_mark(0, 0, 2);
  const uint64_t poison_before = tb.axi.poison_seen;
  for (uint64_t line : lines) read_line(tb, 1, line);
  tb.drain();

  // A partial write to the degraded rank merges over erasure-corrected old bytes
  for (uint64_t line : lines) tb.axi.write_bytes(2, line * 64 + 8, tb::random_bytes(tb.rng, 8));
  tb.drain();
  for (uint64_t line : lines) read_line(tb, 3, line);
  tb.drain();
  tb.check(tb.axi.poison_seen == poison_before, "poison returned from the marked rank");
}

// A dead device with a register-set mark is erasure-decoded
TB_TEST(ecc_dead_device) {
  if (!tb.start()) return;
  const int rank = tb.build.num_ranks - 1;
  const uint64_t base = line_at(tb, 0, rank, 0, 0, 0x200, 0);
  for (int i = 0; i < 32; ++i) tb.axi.write_line(0, base + static_cast<uint64_t>(i) * tb.build.num_subch, tb::random_line(tb.rng));
  settle(tb);
  tb.set_device_mark(0, rank, 3);
  tb.dead_device(0, rank, 3, qz::DeadMode::kRandom);
  for (int i = 0; i < 32; ++i) read_line(tb, i % 4, base + static_cast<uint64_t>(i) * tb.build.num_subch);
  tb.drain();
  for (int i = 0; i < 8; ++i) tb.axi.write_bytes(1, (base + static_cast<uint64_t>(i) * tb.build.num_subch) * 64 + 17, {1, 2, 3});
  tb.drain();
  for (int i = 0; i < 8; ++i) read_line(tb, 2, base + static_cast<uint64_t>(i) * tb.build.num_subch);
  tb.drain();
  tb.check(tb.axi.poison_seen == 0, "poison returned from an erasure-decoded rank");
}

// Stuck cells in two devices make the isolation store poison under a partial
// write, and a later mark keeps the line poisoned
TB_TEST(ecc_stored_poison) {
  if (!tb.start()) return;
  const uint64_t line = line_at(tb, 0, 0, 2, 1, 0x300, 7);
  qz::LineData data = line_with_bit(tb, 0, 4, 0x10, true);
  data[4 * 9 + 2] &= static_cast<uint8_t>(~0x01);
  tb.axi.write_line(0, line, data);
  settle(tb);
  tb.stuck_cell(line, 0, 4, 0x10, true);
  tb.stuck_cell(line, 2, 9, 0x01, true);
  tb.axi.write_bytes(1, line * 64 + 40, {0xde, 0xad});
  settle(tb);
  tb.check(tb.ref.expect_line(line).poison, "model does not expect stored poison");
  tb.clear_faults();
  read_line(tb, 2, line);
  tb.drain();
  tb.check(tb.axi.poison_seen > 0, "stored poison not returned");
  tb.set_device_mark(0, 0, 1);
  const uint64_t seen = tb.axi.poison_seen;
  read_line(tb, 3, line);
  tb.drain();
  tb.check(tb.axi.poison_seen > seen, "stored poison lost after a device mark");

  // A partial write over the poisoned line keeps it poisoned
  tb.axi.write_bytes(6, line * 64 + 8, {0x5a});
  tb.drain();
  const uint64_t before_partial = tb.axi.poison_seen;
  read_line(tb, 7, line);
  tb.drain();
  tb.check(tb.axi.poison_seen > before_partial, "partial write cleared the stored poison");

  // A full-line write replaces the poisoned line
  tb.axi.write_line(4, line, tb::random_line(tb.rng));
  tb.drain();
  read_line(tb, 5, line);
  tb.drain();
}

// A host write of exactly the signature reads back as poison, from the write queue and from DRAM
TB_TEST(ecc_signature_write) {
  if (!tb.start()) return;
  const uint64_t line = 0x90000;

  // Read right after the B, while the line can still be in the write queue
  tb.axi.write_line(0, line, qz::Ecc::poison_signature());
  tb.drain();
  read_line(tb, 1, line);
  tb.drain();
  const uint64_t early = tb.axi.poison_seen;
  tb.progress("signature read after its B: %llu poisoned beats", static_cast<unsigned long long>(early));

  // Read again once the line is in DRAM
  settle(tb);
  read_line(tb, 2, line);
  tb.drain();
  const uint64_t late = tb.axi.poison_seen - early;
  tb.progress("signature read from DRAM: %llu poisoned beats", static_cast<unsigned long long>(late));
  tb.check(early > 0, "signature line read right after its B did not read as poison");
  tb.check(late > 0, "signature line read from DRAM did not read as poison");
}

// A single stuck cell is a hard single-bit fault that marks nothing; a later flip elsewhere is corrected too
TB_TEST(ecc_case_a) {
  if (!tb.start()) return;
  const uint64_t line_a = line_at(tb, 0, 0, 1, 2, 0x400, 3);
  const uint64_t line_b = line_at(tb, 0, 0, 5, 0, 0x401, 9);
  tb.axi.write_line(0, line_a, line_with_bit(tb, 1, 6, 0x04, false));
  tb.axi.write_line(0, line_b, tb::random_line(tb.rng));
  settle(tb);
  tb.stuck_cell(line_a, 1, 6, 0x04, false);
  read_line(tb, 1, line_a);
  tb.drain();
  tb.collect_log();
  tb.run(2000);
  tb.flip_stored(line_b, 3, 11, 0x10);
  read_line(tb, 2, line_b);
  read_line(tb, 3, line_a);
  tb.drain();
  tb.collect_log();
  tb.run(2000);
  read_line(tb, 2, line_b);
  read_line(tb, 3, line_a);
  tb.drain();
  tb.collect_log();
  const uint32_t marks = tb.reg_read(tb::reg::kDevMark);
  tb.check(marks == 0, "DEV_MARK is 0x%08x after a single stuck cell", marks);
  tb.check(tb.axi.poison_seen == 0, "poison returned for correctable lines");
  const uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.check(((status >> tb::reg::kStatusDegradedShift) & 15) == 0, "STATUS 0x%08x shows a degraded rank", status);

  // Each of the three corrected reads of A is isolated as a hard fault; B is isolated once
  const uint32_t iso = tb.reg_read(tb::reg::iso_count(0));
  tb.progress("ISO_COUNT 0x%08x", iso);
  tb.check((iso & 0xffff) == 4 && (iso >> 16) == 3,
           "ISO_COUNT 0x%08x, expected 4 isolations, 3 of them hard single-bit faults", iso);
  tb.collect_log();
  const qz::DramAddr dram_a = qz::map_line(tb.build, line_a, false);
  const qz::DramAddr dram_b = qz::map_line(tb.build, line_b, false);
  int hard_records = 0;
  int hard_results = 0;
  int transient_results = 0;
  for (const tb::LogRecord& record : tb.log_records) {
    if (record.type == tb::reg::kLogHardBit) {
      ++hard_records;
      tb.check(record.at(dram_a) && record.device == 1 && record.beat == 6 && record.syndrome == tb.ref.ecc().column(10),
               "hard single-bit record names device %d beat %d syndrome 0x%02x, expected line A, device 1 beat 6 "
               "syndrome 0x%02x",
               record.device, record.beat, record.syndrome, tb.ref.ecc().column(10));
    }
    if (record.type == tb::reg::kLogIsoResult && record.result == tb::reg::kIsoHardBit && record.at(dram_a))
      ++hard_results;
    if (record.type == tb::reg::kLogIsoResult && record.result == tb::reg::kIsoTransient && record.at(dram_b))
      ++transient_results;
    tb.check(record.type != tb::reg::kLogDeviceMarked, "device-marked record after a single stuck cell");
  }
  tb.check(hard_records > 0 || tb.log_lost() > 0, "no hard single-bit fault record");
  tb.check(hard_results > 0 || tb.log_lost() > 0, "no isolation result 'hard single-bit fault' for line A");
  tb.check(transient_results > 0 || tb.log_lost() > 0, "no isolation result 'transient' for line B");
}

// A late RMW read never fills a write-queue slot that now belongs to another line
TB_TEST(ecc_case_b) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const uint64_t filler = line_at(tb, 0, 0, 0, 0, 0x500, 0);
  for (int trial = 0; trial < 8 && !tb.stop_requested(); ++trial) {
    const uint64_t line_a = line_at(tb, 0, 0, 3, 3, 0x600 + trial, 5);
    const uint64_t line_b = line_at(tb, 0, 0, 6, 2, 0x700 + trial, 6);
    tb.axi.write_line(0, line_a, tb::random_line(tb.rng));
    tb.axi.write_line(0, line_b, tb::random_line(tb.rng));
    settle(tb);

    // Full, draining write queue on the subchannel of A
    for (int i = 0; i < 80; ++i) tb.axi.write_line(1, filler + static_cast<uint64_t>(i % 64) * tb.build.num_subch, tb::random_line(tb.rng));
    tb.axi.write_bytes(2, line_a * 64 + 10, {0x11, 0x22, 0x33});
    const qz::Ddr5Loc loc_a = tb.loc_of(line_a);
    const int subch = tb.subch_of(line_a);
    bool seen = tb.wait_for([&] {
      const qz::PhyOut& out = tb.phy_pins.out[subch];
      return out.col_valid && !out.col_wr && out.col_rank == loc_a.rank && out.col_bg == loc_a.bg &&
             out.col_bank == loc_a.bank && out.col_col == loc_a.col;
    }, 40000, "the RMW read of line A");
    if (!seen) return;
    tb.run(static_cast<uint64_t>(trial % 4));

    // Complete A's strobes, then a partial write to B
    std::vector<uint8_t> rest = tb::random_bytes(tb.rng, 64);
    tb.axi.write_bytes(3, line_a * 64, rest);
    tb.axi.write_bytes(4, line_b * 64 + 33, {0x44, 0x55});
    tb.drain();
    read_line(tb, 5, line_a);
    read_line(tb, 6, line_b);
    tb.drain();
    tb.progress("ecc_case_b: trial %d done", trial);
  }
}

// Reads that need a retry finish within one refresh interval on an otherwise idle controller
TB_TEST(ecc_retry_latency) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const uint64_t bound = tb::reg::kRefiReset;
  std::vector<uint64_t> lines;
  for (int s = 0; s < tb.build.num_subch; ++s)
    for (int r = 0; r < tb.build.num_ranks; ++r)
      for (int i = 0; i < 2; ++i) lines.push_back(line_at(tb, s, r, 2 * i, i, 0x900 + i, 4 + i));
  for (uint64_t line : lines) tb.axi.write_line(0, line, tb::random_line(tb.rng));
  settle(tb);

  // A transient double-bit error retries clean, a stored one retries into poison
  uint64_t worst = 0;
  for (size_t i = 0; i < lines.size() && !tb.stop_requested(); ++i) {
    const int device = static_cast<int>(tb.rng() % 5);
    const int beat = static_cast<int>(tb.rng() % 16);
    if (i % 2) {
      tb.flip_stored(lines[i], device, beat, 0x24);
    } else {
      tb.transient(lines[i], device, beat, 0x81);
    }
    const uint64_t started = tb.cycle;
    read_line(tb, 1, lines[i]);
    tb.drain();
    const uint64_t took = tb.cycle - started;
    worst = std::max(worst, took);
    const qz::DramAddr dram = qz::map_line(tb.build, lines[i], tb.ref.bg_hash());
    tb.progress("retried read of subchannel %d rank %d took %llu cycles", dram.subch, dram.rank,
                static_cast<unsigned long long>(took));
    tb.check(took <= bound, "retried read of line 0x%llx (subchannel %d rank %d) took %llu cycles, bound %llu",
             static_cast<unsigned long long>(lines[i]), dram.subch, dram.rank, static_cast<unsigned long long>(took),
             static_cast<unsigned long long>(bound));
  }
  tb.progress("ecc_retry_latency: worst %llu cycles", static_cast<unsigned long long>(worst));
}
