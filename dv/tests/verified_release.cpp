// Release of verified corrections

#include "fault_watch.h"
#include "test_util.h"

using namespace tests;

namespace {

// RD and WR commands of one line at the PHY
struct LineCommands {
  qz::Ddr5Loc loc;
  int subch = 0;
  int rds = 0;
  int wrs = 0;

  void sample(const tb::Tb& tb) {
    const qz::PhyOut& out = tb.phy_pins.out[subch];
    if (!out.col_valid || out.col_rank != loc.rank || out.col_bg != loc.bg || out.col_bank != loc.bank ||
        out.col_col != loc.col)
      return;
    if (out.col_wr) {
      ++wrs;
    } else {
      ++rds;
    }
  }
};

// Wait for the traffic, then for every running or queued isolation
void settle(tb::Tb& tb) {
  tb.drain(60000);
  tb.wait_idle_status();
  tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating) == 0; }, 20000,
              "STATUS.ISOLATING to clear");
  tb.collect_log();
}

// Run until a condition holds, popping the log so that no record is lost
bool run_until(tb::Tb& tb, const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t start = tb.cycle;
  while (!done()) {
    if (tb.stop_requested()) return false;
    if (tb.cycle - start > limit) {
      tb.error("timeout after %llu cycles waiting for %s", static_cast<unsigned long long>(limit), what);
      return false;
    }
    tb.run(64);
    tb.collect_log();
  }
  return true;
}

// Log records of one type at a line, from index first on
std::vector<tb::LogRecord> records_at(const tb::Tb& tb, const qz::DramAddr& dram, int type, size_t first) {
  std::vector<tb::LogRecord> found;
  for (size_t n = first; n < tb.log_records.size(); ++n)
    if (tb.log_records[n].type == type && tb.log_records[n].at(dram)) found.push_back(tb.log_records[n]);
  return found;
}

std::vector<int> iso_results(const tb::Tb& tb, const qz::DramAddr& dram, size_t first) {
  std::vector<int> results;
  for (const tb::LogRecord& record : records_at(tb, dram, tb::reg::kLogIsoResult, first))
    results.push_back(record.result);
  return results;
}

std::string list(const std::vector<int>& values) {
  std::string text;
  for (int value : values) text += (text.empty() ? "" : " ") + std::to_string(value);
  return text.empty() ? "none" : text;
}

void check_log_complete(tb::Tb& tb) { tb.check(tb.log_lost() == 0, "%u log records lost", tb.log_lost()); }

// Every beat of a finished line read is OKAY with the expected bytes
void check_data(tb::Tb& tb, const tb::ReadPtr& read, const qz::LineData& data, const char* what) {
  tb.check(read->done, "%s did not finish", what);
  const int width = tb.build.data_bytes;
  for (size_t n = 0; n < read->rresp.size(); ++n) {
    if (read->rresp[n] != qz::kOkay || read->ruser[n] != 0) {
      tb.error("%s beat %zu: RRESP %d RUSER %d, expected OKAY", what, n, read->rresp[n], read->ruser[n]);
      continue;
    }
    for (int lane = 0; lane < width && lane < static_cast<int>(read->rdata[n].size()); ++lane) {
      const int offset = static_cast<int>(n) * width + lane;
      if (read->rdata[n][lane] != data[offset]) {
        tb.error("%s byte %d reads 0x%02x, written 0x%02x", what, offset, read->rdata[n][lane], data[offset]);
        break;
      }
    }
  }
}

// A finished line read is poison. Beats after a poisoned first beat are
// checked by the AXI master and not recorded.
void check_poison(tb::Tb& tb, const tb::ReadPtr& read, const char* what) {
  tb.check(read->done, "%s did not finish", what);
  for (size_t n = 0; n < read->rresp.size(); ++n) {
    const bool unrecorded = n > 0 && read->rresp[n] < 0;
    tb.check(unrecorded || (read->rresp[n] == qz::kSlvErr && read->ruser[n] == 1),
             "%s beat %zu: RRESP %d RUSER %d, expected poison", what, n, read->rresp[n], read->ruser[n]);
  }
}

void check_unmarked(tb::Tb& tb, size_t first, const char* when) {
  const uint32_t marks = tb.reg_read(tb::reg::kDevMark);
  tb.check(marks == 0, "DEV_MARK 0x%08x %s", marks, when);
  for (size_t n = first; n < tb.log_records.size(); ++n)
    tb.check(tb.log_records[n].type != tb::reg::kLogDeviceMarked, "device-marked record %s", when);
}

// Hard single-bit records at the line, each naming the stuck bit
void check_hard_records(tb::Tb& tb, const qz::DramAddr& dram, size_t first, size_t count, int device, int beat,
                        int bit) {
  const std::vector<tb::LogRecord> hard = records_at(tb, dram, tb::reg::kLogHardBit, first);
  const int syndrome = tb.ref.ecc().column(8 * device + bit);
  tb.check(hard.size() == count, "%zu hard single-bit records, expected %zu", hard.size(), count);
  for (const tb::LogRecord& record : hard)
    tb.check(record.device == device && record.beat == beat && record.syndrome == syndrome,
             "hard single-bit record names device %d beat %d syndrome 0x%02x, expected device %d beat %d syndrome 0x%02x",
             record.device, record.beat, record.syndrome, device, beat, syndrome);
}

// Error byte of a device whose syndrome is the given value
uint8_t error_with_syndrome(const tb::Tb& tb, int device, uint8_t syndrome) {
  for (int error = 1; error < 256; ++error)
    if (tb.ref.ecc().syndrome(static_cast<uint64_t>(error) << (8 * device)) == syndrome)
      return static_cast<uint8_t>(error);
  return 0;
}

// A read corrects a bit of another device after the isolation's write-back,
// because a data device dies reading 0 where its byte aliases to that bit.
// The isolation was transient, so the correction waits for a second
// isolation, which marks the device and stores the line poisoned.
void dead_alias(tb::Tb& tb, bool rmw) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const int rank = tb.build.num_ranks - 1;
  const uint64_t line = line_at(tb, 0, rank, 3, 1, 0x2c4, 21);
  const uint64_t other = line_at(tb, 0, rank, 6, 2, 0x2c9, 40);
  const qz::DramAddr dram = qz::map_line(tb.build, line, false);
  const int subch = dram.subch;

  // Pick the dying device, the bit it aliases to and the flipped bit
  const int dying = static_cast<int>(tb.rng() % 4);
  const int target_device = (dying + 1 + static_cast<int>(tb.rng() % 3)) % 4;
  const int target_bit = 8 * target_device + static_cast<int>(tb.rng() % 8);
  const int beat = static_cast<int>(tb.rng() % 16);
  const uint8_t error = tb.alias_error(dying, target_bit);
  const int flip_device = (dying + 1 + static_cast<int>(tb.rng() % 4)) % 5;
  const int flip_beat = (beat + 1 + static_cast<int>(tb.rng() % 15)) % 16;
  const uint8_t flip_mask = static_cast<uint8_t>(1u << (tb.rng() % 8));
  tb.progress("device %d dies reading 0, byte 0x%02x of beat %d aliases to data bit %d of device %d", dying, error,
              beat, target_bit, target_device);
  tb.check(__builtin_popcount(error) >= 3, "error byte 0x%02x of device %d does not alias to data bit %d", error, dying,
           target_bit);

  // Write the line with the dying device's bytes zero but the aliasing one
  qz::LineData data = tb::random_line(tb.rng);
  for (int k = 0; k < qz::kBeatsPerLine; ++k) data[4 * k + dying] = k == beat ? error : 0;
  const qz::LineData other_data = tb::random_line(tb.rng);
  tb.axi.write_line(0, line, data);
  tb.axi.write_line(0, other, other_data);
  settle(tb);
  const size_t first = tb.log_records.size();
  const Counters before = read_counters(tb, dram);

  // Flip one stored bit in another beat and device
  tb.flip_stored(line, flip_device, flip_beat, flip_mask);
  tb.progress("stored bit 0x%02x of device %d beat %d flipped", flip_mask, flip_device, flip_beat);

  // Kill the device as the write-back WR of the first isolation is issued
  LineCommands commands;
  commands.loc = tb.loc_of(line);
  commands.subch = subch;
  uint64_t death_cycle = qz::kNever;
  int rds_at_death = -1;
  tb.on_tick = [&] {
    commands.sample(tb);
    if (commands.wrs == 3 && death_cycle == qz::kNever) {
      tb.dead_device(subch, rank, dying, qz::DeadMode::kZeros);
      death_cycle = tb.cycle;
      rds_at_death = commands.rds;
    }
  };

  // Read the line, or write two bytes of another beat and leave the rest to the RMW read
  allow_poison(tb, {line});
  tb::ReadPtr read;
  tb::WritePtr write;
  if (rmw) {
    const int write_beat = (beat + 1 + static_cast<int>(tb.rng() % 15)) % 16;
    const int low_device = dying < 2 ? 2 : 0;
    const std::vector<uint8_t> bytes = tb::random_bytes(tb.rng, 2);
    const int offset = 4 * write_beat + low_device;
    write = tb.axi.write_bytes(1, line * qz::kLineBytes + offset, bytes);
    tb.progress("partial write of bytes %d and %d of line 0x%llx", offset, offset + 1,
                static_cast<unsigned long long>(line));
  } else {
    read = read_line(tb, 1, line);
    tb.progress("host read of line 0x%llx", static_cast<unsigned long long>(line));
  }
  run_until(tb, [&] { return tb.axi.idle() && commands.rds > rds_at_death && death_cycle != qz::kNever; }, 60000,
            "the read after the device died");
  settle(tb);
  tb.on_tick = nullptr;
  tb.progress("device died at cycle %llu after %d RDs and 3 WRs of the line, %d RDs and %d WRs in all",
              static_cast<unsigned long long>(death_cycle), rds_at_death, commands.rds, commands.wrs);

  // The first isolation wrote back before the device died, the verified read came after
  tb.check(death_cycle != qz::kNever && rds_at_death == 4,
           "the device died after %d RDs of the line, expected the first read, the step 2 read and two pattern reads",
           rds_at_death);
  tb.check(commands.rds > rds_at_death, "no RD of the line after the device died");

  // Poison, never the miscorrected bytes with OKAY
  if (rmw) {
    tb.check(write->b_cycle != qz::kNever && write->bresp == qz::kOkay, "partial write: BRESP %d", write->bresp);
    read = read_line(tb, 2, line);
    tb.drain();
    check_poison(tb, read, "read after the partial write");
  } else {
    check_poison(tb, read, "read of the line");
  }

  // Transient, then the device marked and the poison signature stored
  tb.collect_log();
  watch.failing(subch, rank, dying);
  watch.poll();
  const std::vector<int> results = iso_results(tb, dram, first);
  tb.progress("isolation results %s", list(results).c_str());
  tb.check(results.size() == 2 && results[0] == tb::reg::kIsoTransient && results[1] == tb::reg::kIsoDeviceMarked,
           "isolation results %s, expected transient (%d) then device marked (%d)", list(results).c_str(),
           tb::reg::kIsoTransient, tb::reg::kIsoDeviceMarked);
  watch.check_marked(subch, rank);
  tb.check(records_at(tb, dram, tb::reg::kLogHardBit, first).empty(), "hard single-bit record for the line");
  const size_t stored = records_at(tb, dram, tb::reg::kLogPoisonStored, first).size();
  const size_t stored_expected = rmw ? 2 : 1;
  tb.check(stored == stored_expected, "%zu stored-poison records, expected %zu", stored, stored_expected);
  tb.check(raw_poisoned(tb, line), "the line is not stored as the poison signature");
  check_growth(tb, dram, before, -1, -1, 2, 0);

  // The line stays poisoned, another line of the rank is erasure-decoded
  const tb::ReadPtr again = read_line(tb, 3, line);
  const tb::ReadPtr other_read = read_line(tb, 4, other);
  tb.drain();
  check_poison(tb, again, "second read of the line");
  check_data(tb, other_read, other_data, "read of the other line");
  check_log_complete(tb);
}

}  // namespace

TB_TEST(verified_dead_alias) { dead_alias(tb, false); }

TB_TEST(verified_dead_alias_rmw) { dead_alias(tb, true); }

// A stuck cell is released after one isolation at its hard single-bit fault.
// A read whose verified correction moves to another bit, because a second
// device errs in that beat, waits for another isolation instead.
TB_TEST(verified_hard_bit) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  const int rank = tb.build.num_ranks - 1;
  const uint64_t line = line_at(tb, 0, rank, 5, 2, 0x2d3, 17);
  const qz::DramAddr dram = qz::map_line(tb.build, line, false);
  const int subch = dram.subch;
  const qz::Ddr5Loc loc = tb.loc_of(line);

  // Stick a data cell at the opposite of its written value
  const int stuck_device = static_cast<int>(tb.rng() % 4);
  const int beat = static_cast<int>(tb.rng() % 16);
  const int bit = static_cast<int>(tb.rng() % 8);
  const uint8_t mask = static_cast<uint8_t>(1u << bit);
  const bool stuck_value = (tb.rng() & 1) != 0;
  qz::LineData data = tb::random_line(tb.rng);
  uint8_t& byte = data[4 * beat + stuck_device];
  byte = stuck_value ? static_cast<uint8_t>(byte & ~mask) : static_cast<uint8_t>(byte | mask);
  tb.axi.write_line(0, line, data);
  settle(tb);
  tb.stuck_cell(line, stuck_device, beat, mask, stuck_value);
  tb.progress("bit %d of device %d beat %d stuck at %d", bit, stuck_device, beat, stuck_value);

  LineCommands commands;
  commands.loc = loc;
  commands.subch = subch;

  // Read once: five RDs, three corrections, one hard single-bit isolation
  size_t first = tb.log_records.size();
  Counters before = read_counters(tb, dram);
  tb.ddr[subch]->clear_read_counts();
  tb::ReadPtr read = read_line(tb, 1, line);
  run_until(tb, [&] { return tb.axi.idle(); }, 40000, "the read of the stuck line");
  settle(tb);
  uint32_t rds = tb.ddr[subch]->reads_of(loc);
  std::vector<int> results = iso_results(tb, dram, first);
  tb.progress("first read: %u RDs, isolation results %s", rds, list(results).c_str());
  check_data(tb, read, data, "read of the stuck line");
  tb.check(rds == 5, "the line was read %u times, expected 5", rds);
  tb.check(results.size() == 1 && results[0] == tb::reg::kIsoHardBit,
           "isolation results %s, expected one hard single-bit fault (%d)", list(results).c_str(), tb::reg::kIsoHardBit);
  check_hard_records(tb, dram, first, 1, stuck_device, beat, bit);
  check_growth(tb, dram, before, 3, 0, 1, 1);
  check_unmarked(tb, first, "after the first read");
  check_stored(tb, line, data, "the written data");

  // Pick a second device and the bit its error moves the correction to
  const int other_device = (stuck_device + 1 + static_cast<int>(tb.rng() % 3)) % 4;
  std::vector<int> third_devices;
  for (int device = 0; device < 4; ++device)
    if (device != stuck_device && device != other_device) third_devices.push_back(device);
  const int moved_device = third_devices[tb.rng() % third_devices.size()];
  const int moved_bit = 8 * moved_device + static_cast<int>(tb.rng() % 8);
  const uint8_t syndrome =
      static_cast<uint8_t>(tb.ref.ecc().column(8 * stuck_device + bit) ^ tb.ref.ecc().column(moved_bit));
  const uint8_t error = error_with_syndrome(tb, other_device, syndrome);
  tb.check(error != 0, "no error byte of device %d moves the correction to data bit %d", other_device, moved_bit);
  tb.progress("device %d errs with 0x%02x in beat %d on the verified read, which then corrects data bit %d",
              other_device, error, beat, moved_bit);

  // Inject the error for the next RD as the write-back WR of the isolation is issued
  uint64_t inject_cycle = qz::kNever;
  int rds_at_inject = -1;
  tb.on_tick = [&] {
    commands.sample(tb);
    if (commands.wrs == 3 && inject_cycle == qz::kNever) {
      tb.transient(line, other_device, beat, error);
      inject_cycle = tb.cycle;
      rds_at_inject = commands.rds;
    }
  };

  // Read again: the moved correction waits for a second hard single-bit isolation
  first = tb.log_records.size();
  before = read_counters(tb, dram);
  tb.ddr[subch]->clear_read_counts();
  read = read_line(tb, 2, line);
  run_until(tb, [&] { return tb.axi.idle(); }, 40000, "the second read of the stuck line");
  settle(tb);
  tb.on_tick = nullptr;
  rds = tb.ddr[subch]->reads_of(loc);
  results = iso_results(tb, dram, first);
  tb.progress("second read: error injected at cycle %llu after %d RDs, %u RDs in all, isolation results %s",
              static_cast<unsigned long long>(inject_cycle), rds_at_inject, rds, list(results).c_str());
  tb.check(inject_cycle != qz::kNever && rds_at_inject == 4,
           "the error was injected after %d RDs of the line, expected 4", rds_at_inject);
  tb.check(tb.ddr[subch]->pending_transients() == 0, "the injected error was never read");
  check_data(tb, read, data, "second read of the stuck line");
  tb.check(rds == 9, "the line was read %u times, expected 9", rds);
  tb.check(results.size() == 2 && results[0] == tb::reg::kIsoHardBit && results[1] == tb::reg::kIsoHardBit,
           "isolation results %s, expected two hard single-bit faults (%d)", list(results).c_str(),
           tb::reg::kIsoHardBit);
  check_hard_records(tb, dram, first, 2, stuck_device, beat, bit);
  check_growth(tb, dram, before, 5, 0, 2, 2);
  check_unmarked(tb, first, "after the second read");
  check_stored(tb, line, data, "the written data");
  check_log_complete(tb);
}
