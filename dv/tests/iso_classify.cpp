// Isolation classification and log record tests

#include "test_util.h"

using namespace tests;

namespace {

// Wait for the traffic, then for every running or queued isolation
void settle(tb::Tb& tb) {
  tb.drain();
  tb.wait_idle_status();
  tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating) == 0; }, 20000,
              "STATUS.ISOLATING to clear");
}

int last_rank(const tb::Tb& tb) { return tb.build.num_ranks - 1; }

qz::DramAddr dram_of(const tb::Tb& tb, uint64_t line) { return qz::map_line(tb.build, line, tb.ref.bg_hash()); }

// Log records of one type at a line, from index first on
std::vector<tb::LogRecord> records_at(const tb::Tb& tb, uint64_t line, int type, size_t first) {
  std::vector<tb::LogRecord> found;
  const qz::DramAddr dram = dram_of(tb, line);
  for (size_t n = first; n < tb.log_records.size(); ++n)
    if (tb.log_records[n].type == type && tb.log_records[n].at(dram)) found.push_back(tb.log_records[n]);
  return found;
}

// Pop the log until an isolation of the line has logged its result
int wait_iso_result(tb::Tb& tb, uint64_t line, size_t first, uint64_t limit = 8000) {
  const uint64_t start = tb.cycle;
  while (!tb.stop_requested()) {
    tb.collect_log();
    const std::vector<tb::LogRecord> results = records_at(tb, line, tb::reg::kLogIsoResult, first);
    if (!results.empty()) return results.front().result;
    if (tb.cycle - start > limit) {
      tb.error("no isolation result for line 0x%llx within %llu cycles", static_cast<unsigned long long>(line),
               static_cast<unsigned long long>(limit));
      return -1;
    }
    tb.run(100);
  }
  return -1;
}

// Every beat of a finished read is poison
void check_poison(tb::Tb& tb, const tb::ReadPtr& read, const char* what) {
  tb.check(read->done, "%s did not finish", what);
  for (size_t n = 0; n < read->rresp.size(); ++n)
    tb.check(read->rresp[n] == qz::kSlvErr && read->ruser[n] == 1, "%s beat %zu: RRESP %d RUSER %d, expected poison",
             what, n, read->rresp[n], read->ruser[n]);
}

// Every beat of a finished line read is OKAY with the expected bytes
void check_data(tb::Tb& tb, const tb::ReadPtr& read, const qz::LineData& data, const char* what) {
  tb.check(read->done, "%s did not finish", what);
  const int width = tb.build.data_bytes;
  for (size_t n = 0; n < read->rresp.size(); ++n) {
    tb.check(read->rresp[n] == qz::kOkay && read->ruser[n] == 0, "%s beat %zu: RRESP %d RUSER %d, expected OKAY", what,
             n, read->rresp[n], read->ruser[n]);
    for (int lane = 0; lane < width && n < read->rdata.size(); ++lane) {
      const int offset = static_cast<int>(n) * width + lane;
      if (read->rdata[n][lane] != data[offset]) {
        tb.error("%s byte %d reads 0x%02x, written 0x%02x", what, offset, read->rdata[n][lane], data[offset]);
        break;
      }
    }
  }
}

// No device mark and no degraded rank
void check_unmarked(tb::Tb& tb, const char* when) {
  const uint32_t marks = tb.reg_read(tb::reg::kDevMark);
  tb.check(marks == 0, "DEV_MARK 0x%08x %s", marks, when);
  const uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.check(((status >> tb::reg::kStatusDegradedShift) & 15) == 0, "STATUS 0x%08x shows a degraded rank %s", status,
           when);
  tb.check(tb.count_records(tb::reg::kLogDeviceMarked) == 0, "device-marked record %s", when);
}

// One hard single-bit record at the line with the failing bit's fields
void check_hard_record(tb::Tb& tb, uint64_t line, size_t first, int device, int beat, int bit) {
  const std::vector<tb::LogRecord> hard = records_at(tb, line, tb::reg::kLogHardBit, first);
  const int syndrome = tb.ref.ecc().column(8 * device + (bit & 7));
  tb.check(hard.size() == 1, "%zu hard single-bit records for line 0x%llx, expected 1", hard.size(),
           static_cast<unsigned long long>(line));
  for (const tb::LogRecord& record : hard)
    tb.check(record.device == device && record.beat == beat && record.syndrome == syndrome,
             "hard single-bit record names device %d beat %d syndrome 0x%02x, expected device %d beat %d syndrome 0x%02x",
             record.device, record.beat, record.syndrome, device, beat, syndrome);
}

void check_log_complete(tb::Tb& tb) { tb.check(tb.log_lost() == 0, "%u log records lost", tb.log_lost()); }

// Isolation counts of a subchannel grown by the given amounts
void check_iso_count(tb::Tb& tb, int subch, uint32_t before, uint32_t all, uint32_t hard, const char* when) {
  const uint32_t now = tb.reg_read(tb::reg::iso_count(subch));
  const uint32_t grown_all = ((now & 0xffff) - (before & 0xffff)) & 0xffff;
  const uint32_t grown_hard = ((now >> 16) - (before >> 16)) & 0xffff;
  tb.progress("ISO_COUNT 0x%08x %s", now, when);
  tb.check(grown_all == all && grown_hard == hard,
           "ISO_COUNT went from 0x%08x to 0x%08x %s, expected %u more isolations and %u more hard faults", before, now,
           when, all, hard);
}

// A flip in another line of the rank is corrected and isolated as transient
void check_flip_corrected(tb::Tb& tb, uint64_t line, const qz::LineData& data, int device, int beat, int bit) {
  tb.flip_stored(line, device, beat, static_cast<uint8_t>(1u << bit));
  tb.collect_log();
  const size_t first = tb.log_records.size();
  tb::ReadPtr read = read_line(tb, 2, line);
  tb.drain();
  check_data(tb, read, data, "read of the flipped line");
  const int result = wait_iso_result(tb, line, first);
  tb.progress("flipped line: isolation result %d", result);
  tb.check(result == tb::reg::kIsoTransient, "isolation result %d for the flipped line, expected transient", result);
  check_stored(tb, line, data, "its data");
}

}  // namespace

// A stuck check bit and a stored flip in one line are one failing bit: a hard
// single-bit fault that stores poison, marks nothing and leaves the rank's
// single-bit corrections intact
TB_TEST(iso_stuck_check_flip) {
  if (!tb.start()) return;
  const uint64_t line_a = line_at(tb, 0, 0, 2, 1, 0x220, 4);
  const uint64_t line_b = line_at(tb, 0, 0, 6, 3, 0x231, 17);
  const qz::LineData data_a = tb::random_line(tb.rng);
  const qz::LineData data_b = tb::random_line(tb.rng);
  tb.axi.write_line(0, line_a, data_a);
  tb.axi.write_line(0, line_b, data_b);
  settle(tb);

  // Stick a check bit of beat 2 at the opposite of its value, flip a data bit of beat 9
  std::array<uint64_t, qz::kBeatsPerLine> encoded;
  tb.ref.ecc().encode_line(data_a, encoded);
  const int check_bit = static_cast<int>(tb.rng() % 8);
  const bool written = (encoded[2] >> (32 + check_bit)) & 1;
  const int data_bit = static_cast<int>(tb.rng() % 8);
  tb.stuck_cell(line_a, 4, 2, static_cast<uint8_t>(1u << check_bit), !written);
  tb.flip_stored(line_a, 0, 9, static_cast<uint8_t>(1u << data_bit));
  tb.progress("line A: check bit %d of beat 2 stuck at %d, data bit %d of beat 9 flipped", check_bit, !written, data_bit);

  // Read A: uncorrectable twice, poison, then the isolation
  const uint32_t iso_before = tb.reg_read(tb::reg::iso_count(0));
  tb.collect_log();
  const size_t first = tb.log_records.size();
  tb::ReadPtr read = read_line(tb, 1, line_a);
  tb.drain();
  check_poison(tb, read, "read of line A");
  const int result = wait_iso_result(tb, line_a, first);
  tb.progress("line A: isolation result %d", result);
  tb.check(result == tb::reg::kIsoHardBit, "isolation result %d for line A, expected hard single-bit fault", result);
  settle(tb);
  tb.collect_log();
  check_iso_count(tb, 0, iso_before, 1, 1, "after the isolation of line A");
  check_unmarked(tb, "after the isolation of line A");
  check_hard_record(tb, line_a, first, 4, 2, check_bit);
  const size_t stored = records_at(tb, line_a, tb::reg::kLogPoisonStored, first).size();
  tb.check(stored == 1, "%zu stored-poison records for line A, expected 1", stored);
  check_stored(tb, line_a, qz::Ecc::poison_signature(), "the poison signature");
  check_log_complete(tb);

  // A single-bit flip in line B of the same rank is corrected normally
  check_flip_corrected(tb, line_b, data_b, static_cast<int>(tb.rng() % 4), 5, static_cast<int>(tb.rng() % 8));
  check_unmarked(tb, "after the read of line B");

  // A stays poisoned
  read = read_line(tb, 3, line_a);
  tb.drain();
  check_poison(tb, read, "second read of line A");
  settle(tb);
  tb.collect_log();
  check_unmarked(tb, "at the end");
  check_log_complete(tb);
}

// A line left holding pattern A, as after a reset in step 3 of an isolation,
// with one stuck cell: the isolation finds a hard single-bit fault and stores
// poison, and nothing is marked
TB_TEST(iso_pattern_stuck_cell) {
  if (!tb.start()) return;
  const uint64_t line_p = line_at(tb, 0, 0, 3, 2, 0x241, 9);
  const uint64_t line_q = line_at(tb, 0, 0, 5, 0, 0x242, 21);
  const qz::LineData zeros{};
  const qz::LineData data_q = tb::random_line(tb.rng);
  tb.axi.write_line(0, line_p, zeros);
  tb.axi.write_line(0, line_q, data_q);
  settle(tb);

  // Turn the zero line into pattern A (data 0, check byte 0x03 in every beat)
  for (int k = 0; k < qz::kBeatsPerLine; ++k) tb.flip_stored(line_p, 4, k, 0x03);
  uint64_t beats[qz::kDdr5BeatsPerBurst];
  tb.ddr[tb.subch_of(line_p)]->read_raw(tb.loc_of(line_p), beats);
  for (int k = 0; k < qz::kBeatsPerLine; ++k)
    tb.check(beats[k] == 0x03ull << 32, "beat %d of the pattern line is 0x%010llx", k,
             static_cast<unsigned long long>(beats[k]));

  // One data cell stuck at 1
  const int device = 1 + static_cast<int>(tb.rng() % 3);
  const int beat = static_cast<int>(tb.rng() % 16);
  const int bit = static_cast<int>(tb.rng() % 8);
  tb.stuck_cell(line_p, device, beat, static_cast<uint8_t>(1u << bit), true);
  tb.progress("pattern line: bit %d of device %d beat %d stuck at 1", bit, device, beat);

  const uint32_t iso_before = tb.reg_read(tb::reg::iso_count(0));
  tb.collect_log();
  const size_t first = tb.log_records.size();
  tb::ReadPtr read = read_line(tb, 1, line_p);
  tb.drain();
  check_poison(tb, read, "read of the pattern line");
  const int result = wait_iso_result(tb, line_p, first);
  tb.progress("pattern line: isolation result %d", result);
  tb.check(result == tb::reg::kIsoHardBit, "isolation result %d for the pattern line, expected hard single-bit fault",
           result);
  settle(tb);
  tb.collect_log();
  check_iso_count(tb, 0, iso_before, 1, 1, "after the isolation of the pattern line");
  check_unmarked(tb, "after the isolation of the pattern line");
  check_hard_record(tb, line_p, first, device, beat, bit);
  const size_t stored = records_at(tb, line_p, tb::reg::kLogPoisonStored, first).size();
  tb.check(stored == 1, "%zu stored-poison records for the pattern line, expected 1", stored);
  check_stored(tb, line_p, qz::Ecc::poison_signature(), "the poison signature");
  check_log_complete(tb);

  // Another line of the rank is corrected normally, and the pattern line stays poisoned
  check_flip_corrected(tb, line_q, data_q, (device + 2) % 4, static_cast<int>(tb.rng() % 16), static_cast<int>(tb.rng() % 8));
  read = read_line(tb, 3, line_p);
  tb.drain();
  check_poison(tb, read, "second read of the pattern line");
  settle(tb);
  tb.collect_log();
  check_unmarked(tb, "at the end");
  check_log_complete(tb);
}

// A hard single-bit fault releases no correction: every corrected read of its
// line is isolated, and a dead device whose error aliases to the stuck bit's
// syndrome returns poison
TB_TEST(hard_bit_dead_alias) {
  if (!tb.start()) return;
  tb.ref.set_recovery_rules(true);
  const int rank = last_rank(tb);
  const uint64_t line = line_at(tb, 0, rank, 4, 2, 0x2a0, 13);
  const int stuck_device = static_cast<int>(tb.rng() % 4);
  const int dead_device = (stuck_device + 1 + static_cast<int>(tb.rng() % 3)) % 4;
  const int beat = static_cast<int>(tb.rng() % 16);
  const int bit = static_cast<int>(tb.rng() % 8);
  const uint8_t mask = static_cast<uint8_t>(1u << bit);
  const bool stuck_value = (tb.rng() & 1) != 0;
  const uint8_t error = tb.alias_error(dead_device, 8 * stuck_device + bit);
  tb.progress("bit %d of device %d beat %d stuck at %d, device %d dies with error 0x%02x in that beat", bit,
              stuck_device, beat, stuck_value, dead_device, error);
  tb.check(__builtin_popcount(error) >= 3, "error 0x%02x of device %d does not alias to bit %d of device %d", error,
           dead_device, bit, stuck_device);

  // Written opposite to the stuck value
  qz::LineData first_data = tb::random_line(tb.rng);
  uint8_t& first_byte = first_data[4 * beat + stuck_device];
  first_byte = stuck_value ? static_cast<uint8_t>(first_byte & ~mask) : static_cast<uint8_t>(first_byte | mask);
  tb.axi.write_line(0, line, first_data);
  settle(tb);
  tb.stuck_cell(line, stuck_device, beat, mask, stuck_value);

  // The first and the second corrected read each cost an isolation
  const uint32_t iso_before = tb.reg_read(tb::reg::iso_count(0));
  for (int pass = 0; pass < 2 && !tb.stop_requested(); ++pass) {
    tb.collect_log();
    const size_t first = tb.log_records.size();
    tb::ReadPtr read = read_line(tb, 1 + pass, line);
    tb.drain();
    check_data(tb, read, first_data, pass ? "second read of the stuck line" : "first read of the stuck line");
    const int result = wait_iso_result(tb, line, first);
    tb.progress("read %d of the stuck line: isolation result %d", pass + 1, result);
    tb.check(result == tb::reg::kIsoHardBit, "read %d: isolation result %d, expected hard single-bit fault", pass + 1,
             result);
    settle(tb);
    tb.collect_log();
    check_hard_record(tb, line, first, stuck_device, beat, bit);
    check_iso_count(tb, 0, iso_before, pass + 1, pass + 1, pass ? "after the second read" : "after the first read");
    check_unmarked(tb, "after a hard single-bit fault");
    check_stored(tb, line, first_data, "the written data");
  }
  const uint32_t iso_hard = tb.reg_read(tb::reg::iso_count(0));

  // Rewrite with the stuck value and a sparse byte of the device that dies
  qz::LineData second_data = tb::random_line(tb.rng);
  uint8_t& second_byte = second_data[4 * beat + stuck_device];
  second_byte = stuck_value ? static_cast<uint8_t>(second_byte | mask) : static_cast<uint8_t>(second_byte & ~mask);
  for (int k = 0; k < qz::kBeatsPerLine; ++k) second_data[4 * k + dead_device] = k == beat ? error : 0;
  tb.axi.write_line(3, line, second_data);
  settle(tb);
  tb.dead_device(0, rank, dead_device, qz::DeadMode::kZeros);

  // The dead device must look like a correction of the stuck bit before the controller reads it
  uint64_t peeked[qz::kDdr5BeatsPerBurst];
  tb.ddr[0]->peek_read(tb.loc_of(line), peeked);
  std::array<uint64_t, qz::kBeatsPerLine> raw;
  for (int k = 0; k < qz::kBeatsPerLine; ++k) raw[k] = peeked[k];
  qz::LineData decoded;
  const qz::Ecc::Verdict verdict = tb.ref.ecc().decode_line(raw, -1, decoded);
  tb.check(verdict == qz::Ecc::Verdict::Corrected && (decoded[4 * beat + stuck_device] ^ second_byte) == mask,
           "the dead device does not alias to a correction of the stuck bit");

  // The read waits for an isolation that finds two devices and stores poison
  tb.collect_log();
  const size_t first = tb.log_records.size();
  tb::ReadPtr read = read_line(tb, 4, line);
  tb.drain();
  check_poison(tb, read, "read after the device died");
  const int result = wait_iso_result(tb, line, first);
  tb.progress("dead device: isolation result %d", result);
  tb.check(result == tb::reg::kIsoSeveral, "isolation result %d after the device died, expected several devices",
           result);
  settle(tb);
  tb.collect_log();
  for (const tb::LogRecord& record : records_at(tb, line, tb::reg::kLogIsoResult, first))
    tb.check(record.result == tb::reg::kIsoSeveral, "isolation result %d after the device died", record.result);
  const size_t stored = records_at(tb, line, tb::reg::kLogPoisonStored, first).size();
  tb.check(stored >= 1, "no stored-poison record after the device died");
  tb.check(records_at(tb, line, tb::reg::kLogHardBit, first).empty(), "hard single-bit record after the device died");
  const uint32_t iso_now = tb.reg_read(tb::reg::iso_count(0));
  tb.check((iso_now >> 16) == (iso_hard >> 16), "ISO_COUNT 0x%08x counted a hard fault after the device died (0x%08x)",
           iso_now, iso_hard);
  check_unmarked(tb, "after the device died");
  check_stored(tb, line, qz::Ecc::poison_signature(), "the poison signature");
  check_log_complete(tb);
}

// Uncorrectable records name device 0 and the lowest failing beat; corrected
// records name the device of the flipped bit
TB_TEST(ue_record_device) {
  if (!tb.start()) return;
  for (int trial = 0; trial < 4 && !tb.stop_requested(); ++trial) {
    const int rank = trial % tb.build.num_ranks;
    const uint64_t line = line_at(tb, 0, rank, trial, trial % 4, 0x260 + trial, 3 + 5 * trial);
    const uint64_t single = line_at(tb, 0, rank, 7 - trial, (trial + 1) % 4, 0x270 + trial, 40 + trial);
    const qz::LineData data = tb::random_line(tb.rng);
    const qz::LineData single_data = tb::random_line(tb.rng);
    tb.axi.write_line(0, line, data);
    tb.axi.write_line(0, single, single_data);
    settle(tb);

    // Lowest failing beat in device 1 to 4, the last trial with check bit 5 (syndrome 0x20)
    const int device = 1 + trial;
    const int bit = trial == 3 ? 5 : static_cast<int>(tb.rng() % 8);
    const int low = static_cast<int>(tb.rng() % 8);
    const int high = low + 1 + static_cast<int>(tb.rng() % (15 - low));
    const int syndrome = tb.ref.ecc().column(8 * device + bit);
    tb.flip_stored(line, device, low, static_cast<uint8_t>(1u << bit));
    tb.flip_stored(line, static_cast<int>(tb.rng() % 5), high, static_cast<uint8_t>(1u << (tb.rng() % 8)));
    tb.collect_log();
    size_t first = tb.log_records.size();
    tb::ReadPtr read = read_line(tb, 1, line);
    tb.drain();
    check_poison(tb, read, "read of the line with two flipped beats");
    wait_iso_result(tb, line, first);
    settle(tb);
    tb.collect_log();
    const std::vector<tb::LogRecord> failed = records_at(tb, line, tb::reg::kLogUncorrectable, first);
    tb.progress("trial %d: flips in beats %d (device %d, syndrome 0x%02x) and %d, %zu uncorrectable records", trial, low,
                device, syndrome, high, failed.size());
    tb.check(failed.size() >= 2, "trial %d: %zu uncorrectable records, expected the read and its retry", trial,
             failed.size());
    for (const tb::LogRecord& record : failed)
      tb.check(record.device == 0 && record.beat == low && record.syndrome == syndrome,
               "trial %d: uncorrectable record names device %d beat %d syndrome 0x%02x, expected device 0 beat %d "
               "syndrome 0x%02x",
               trial, record.device, record.beat, record.syndrome, low, syndrome);

    // One flip in the same device and beat gives corrected records with that device
    tb.flip_stored(single, device, low, static_cast<uint8_t>(1u << bit));
    first = tb.log_records.size();
    read = read_line(tb, 2, single);
    tb.drain();
    check_data(tb, read, single_data, "read of the line with one flip");
    wait_iso_result(tb, single, first);
    settle(tb);
    tb.collect_log();
    const std::vector<tb::LogRecord> corrected = records_at(tb, single, tb::reg::kLogCorrected, first);
    tb.check(!corrected.empty(), "trial %d: no corrected record", trial);
    for (const tb::LogRecord& record : corrected)
      tb.check(record.device == device && record.beat == low && record.syndrome == syndrome,
               "trial %d: corrected record names device %d beat %d syndrome 0x%02x, expected device %d beat %d "
               "syndrome 0x%02x",
               trial, record.device, record.beat, record.syndrome, device, low, syndrome);
  }
  check_log_complete(tb);
}

// A partial write over a stored-poisoned line stores the signature with a stored-poison record
TB_TEST(rmw_poison_record) {
  if (!tb.start()) return;
  for (int trial = 0; trial < 2 && !tb.stop_requested(); ++trial) {
    const int rank = trial % tb.build.num_ranks;
    const uint64_t line = line_at(tb, 0, rank, 4 - trial, 1 + trial, 0x280 + trial, 12 + trial);
    const qz::DramAddr dram = dram_of(tb, line);
    tb.axi.write_line(0, line, qz::Ecc::poison_signature());
    settle(tb);
    tb.collect_log();
    const size_t first = tb.log_records.size();
    const uint32_t ue_address = tb::reg::kUeCountBase + 4 * (2 * dram.subch + dram.rank);
    const uint32_t ue_before = tb.reg_read(ue_address);
    tb.reg_write(tb::reg::kIntStatus, 0xffffffffu);

    // The RMW read returns stored poison
    tb::WritePtr write = tb.axi.write_bytes(1, line * 64 + 20 + 8 * trial, tb::random_bytes(tb.rng, 3 + trial));
    settle(tb);
    tb.check(write->bresp == qz::kOkay, "partial write over the poisoned line: BRESP %d", write->bresp);
    tb.collect_log();
    const size_t reads = records_at(tb, line, tb::reg::kLogPoisonRead, first).size();
    const size_t stored = records_at(tb, line, tb::reg::kLogPoisonStored, first).size();
    const size_t failed = records_at(tb, line, tb::reg::kLogUncorrectable, first).size();
    const uint32_t ue_grown = tb.reg_read(ue_address) - ue_before;
    tb.progress("trial %d: %zu poison-read, %zu stored-poison records, UE_COUNT +%u", trial, reads, stored, ue_grown);
    tb.check(reads == 1, "trial %d: %zu poison-read records from the RMW read, expected 1", trial, reads);
    tb.check(stored == 1, "trial %d: %zu stored-poison records, expected 1", trial, stored);
    tb.check(failed == 0, "trial %d: %zu uncorrectable records", trial, failed);
    tb.check(ue_grown == 1, "trial %d: UE_COUNT grew by %u, expected 1", trial, ue_grown);
    const uint32_t flags = tb.reg_read(tb::reg::kIntStatus);
    tb.check(flags & tb::reg::kIntUe, "trial %d: INT_STATUS 0x%08x without UE", trial, flags);
    check_stored(tb, line, qz::Ecc::poison_signature(), "the poison signature");

    // Reads return poison until a full-line write replaces the line
    tb::ReadPtr read = read_line(tb, 2, line);
    tb.drain();
    check_poison(tb, read, "read after the partial write");
    const qz::LineData fresh = tb::random_line(tb.rng);
    tb.axi.write_line(3, line, fresh);
    tb.drain();
    read = read_line(tb, 4, line);
    tb.drain();
    check_data(tb, read, fresh, "read after the full-line write");
  }
  check_log_complete(tb);
}
