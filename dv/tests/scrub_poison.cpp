// Patrol scrub of an uncorrectable line

#include "test_util.h"

using namespace tests;

namespace {

constexpr int kResultTransient = 1;

void settle(tb::Tb& tb) {
  tb.drain();
  tb.wait_idle_status();
}

// Poll a register until a condition holds
bool wait_reg(tb::Tb& tb, uint32_t addr, const std::function<bool(uint32_t)>& done, uint64_t limit, const char* what) {
  const uint64_t start = tb.cycle;
  while (!tb.stop_requested()) {
    if (done(tb.reg_read(addr))) return true;
    if (tb.cycle - start > limit) {
      tb.error("timeout after %llu cycles waiting for %s", static_cast<unsigned long long>(limit), what);
      return false;
    }
    tb.run(32);
  }
  return false;
}

size_t records_at(const tb::Tb& tb, int type, const qz::DramAddr& dram) {
  size_t count = 0;
  for (const tb::LogRecord& record : tb.log_records)
    if (record.type == type && record.at(dram)) ++count;
  return count;
}

uint32_t ue_count(tb::Tb& tb, int subch, int rank) {
  return tb.reg_read(tb::reg::kUeCountBase + 4 * (2 * subch + rank));
}

}  // namespace

// Stored flips in two devices of a line that no host reads make the scrub
// isolation store it poisoned with a scrub-poison record
TB_TEST(scrub_poison) {
  tb::StartConfig config;
  config.scrub_interval = 8;
  config.capacity_mib = 1;
  if (!tb.start(config)) return;

  // Pick scrub position 1673 (row 0, bank group 6, bank 2, column 9), reached well after this setup
  const uint64_t line = line_at(tb, 0, 0, 6, 2, 0, 9);
  const qz::DramAddr dram = qz::map_line(tb.build, line, false);
  const qz::Ddr5Loc loc = tb.loc_of(line);

  // Write the line, its neighbours on the scrub walk and the same place in every other rank
  std::vector<uint64_t> others = {line_at(tb, 0, 0, 6, 2, 0, 8), line_at(tb, 0, 0, 6, 2, 0, 10),
                                  line_at(tb, 0, 0, 6, 2, 1, 9), line_at(tb, 0, 0, 2, 0, 0, 3)};
  for (int subch = 0; subch < tb.build.num_subch; ++subch)
    for (int rank = 0; rank < tb.build.num_ranks; ++rank)
      if (subch || rank) others.push_back(line_at(tb, subch, rank, 6, 2, 0, 9));
  tb.axi.write_line(0, line, tb::random_line(tb.rng));
  for (uint64_t other : others) tb.axi.write_line(1, other, tb::random_line(tb.rng));
  settle(tb);

  // Clear the log, the interrupts and the read counts before the flips
  tb.collect_log();
  tb.log_records.clear();
  tb.reg_write(tb::reg::kIntStatus, ~0u);
  for (auto& model : tb.ddr) model->clear_read_counts();
  const uint32_t iso_before = tb.reg_read(tb::reg::iso_count(0));
  const uint32_t scrub_before = tb.reg_read(tb::reg::scrub_count(0));
  const uint32_t ue_before = ue_count(tb, 0, 0);

  // Flip one bit in each of two devices of one beat
  tb.flip_stored(line, 1, 6, 0x04);
  tb.flip_stored(line, 3, 6, 0x40);
  tb.check(tb.ref.expect_line(line).poison, "reference model does not expect the flipped line to be uncorrectable");
  tb.progress("flipped two devices of line 0x%llx at cycle %llu", static_cast<unsigned long long>(line),
              static_cast<unsigned long long>(tb.cycle));

  // Wait for the scrub to reach the line and its isolation to end
  const auto scrub_moved = [&](uint32_t value) { return (value >> 16) != (scrub_before >> 16); };
  if (!wait_reg(tb, tb::reg::scrub_count(0), scrub_moved, 200000, "a scrub poison in SCRUB_COUNT"))
    return;
  tb.run(200);
  tb.collect_log();
  tb.progress("scrub isolation ended by cycle %llu, %zu log records", static_cast<unsigned long long>(tb.cycle),
              tb.log_records.size());

  // Check the records of the line, with the retry ahead of the isolation start
  size_t uncorrectable_before_start = 0;
  bool start_seen = false;
  for (const tb::LogRecord& record : tb.log_records) {
    tb.progress("record type %d subch %d rank %d result %d row 0x%x bg %d bank %d col %d", record.type, record.subch,
                record.rank, record.result, record.row, record.bg, record.bank, record.col);
    if (record.type == tb::reg::kLogStray) continue;
    if (!record.at(dram)) {
      tb.error("log record type %d for a clean line (subchannel %d rank %d row 0x%x bg %d bank %d col %d)",
               record.type, record.subch, record.rank, record.row, record.bg, record.bank, record.col);
      continue;
    }
    if (record.type == tb::reg::kLogIsoStart) start_seen = true;
    if (record.type == tb::reg::kLogUncorrectable && !start_seen) ++uncorrectable_before_start;
    if (record.type == tb::reg::kLogIsoResult)
      tb.check(record.result == kResultTransient, "isolation result %d, expected transient (%d)", record.result,
               kResultTransient);
  }
  tb.check(tb.log_lost() == 0, "%u log records lost", tb.log_lost());
  tb.check(uncorrectable_before_start == 2, "%zu uncorrectable records before the isolation start, expected 2",
           uncorrectable_before_start);
  tb.check(records_at(tb, tb::reg::kLogUncorrectable, dram) == 3,
           "%zu uncorrectable records of the line, expected 3 (scrub read, retry, isolation read)",
           records_at(tb, tb::reg::kLogUncorrectable, dram));
  tb.check(records_at(tb, tb::reg::kLogIsoStart, dram) == 1, "%zu isolation-start records of the line, expected 1",
           records_at(tb, tb::reg::kLogIsoStart, dram));
  tb.check(records_at(tb, tb::reg::kLogIsoResult, dram) == 1, "%zu isolation-result records of the line, expected 1",
           records_at(tb, tb::reg::kLogIsoResult, dram));
  tb.check(records_at(tb, tb::reg::kLogScrubPoison, dram) == 1, "%zu scrub-poison records of the line, expected 1",
           records_at(tb, tb::reg::kLogScrubPoison, dram));
  tb.check(records_at(tb, tb::reg::kLogPoisonStored, dram) == 0,
           "stored-poison record for an isolation that the scrubber requested");
  tb.check(tb.count_records(tb::reg::kLogDeviceMarked) == 0, "device-marked record");
  tb.check(tb.count_records(tb::reg::kLogHardBit) == 0, "hard single-bit fault record");
  tb.check(tb.count_records(tb::reg::kLogScrubCorrected) == 0, "scrub-correction record");
  tb.check(tb.count_records(tb::reg::kLogCorrected) == 0, "corrected record");

  // Count the scrub read, its retry, the isolation read and the two pattern reads
  const uint32_t reads = tb.ddr[0]->reads_of(loc);
  tb.check(reads == 5, "line read %u times by the scrub and its isolation, expected 5", reads);

  // Check counters, interrupts and marks
  const uint32_t iso_after = tb.reg_read(tb::reg::iso_count(0));
  const uint32_t scrub_after = tb.reg_read(tb::reg::scrub_count(0));
  tb.check((iso_after & 0xffff) - (iso_before & 0xffff) == 1, "ISO_COUNT grew by %u isolations, expected 1",
           (iso_after & 0xffff) - (iso_before & 0xffff));
  tb.check((iso_after >> 16) == (iso_before >> 16), "ISO_COUNT counted a hard single-bit fault (0x%08x)", iso_after);
  tb.check((scrub_after >> 16) - (scrub_before >> 16) == 1,
           "SCRUB_COUNT grew by %u corrections and poisons, expected 1", (scrub_after >> 16) - (scrub_before >> 16));
  const uint32_t ue_after = ue_count(tb, 0, 0);
  tb.check(ue_after - ue_before == 3, "UE_COUNT of the rank grew by %u, expected 3", ue_after - ue_before);
  for (int subch = 0; subch < tb.build.num_subch; ++subch)
    for (int rank = 0; rank < tb.build.num_ranks; ++rank) {
      if (subch || rank)
        tb.check(ue_count(tb, subch, rank) == 0, "UE_COUNT of subchannel %d rank %d not 0", subch, rank);
      const uint32_t corrected = tb.reg_read(tb::reg::kCeCountBase + 4 * (2 * subch + rank));
      tb.check(corrected == 0, "CE_COUNT of subchannel %d rank %d is %u", subch, rank, corrected);
    }
  const uint32_t interrupts = tb.reg_read(tb::reg::kIntStatus);
  tb.check(interrupts & tb::reg::kIntUe, "INT_STATUS.UE not set by the scrub poison (0x%08x)", interrupts);
  tb.check(interrupts & tb::reg::kIntIsolation, "INT_STATUS.ISOLATION not set (0x%08x)", interrupts);
  tb.check(!(interrupts & tb::reg::kIntDegraded), "INT_STATUS.DEGRADED set (0x%08x)", interrupts);
  tb.check(!(interrupts & tb::reg::kIntCe), "INT_STATUS.CE set (0x%08x)", interrupts);
  const uint32_t marks = tb.reg_read(tb::reg::kDevMark);
  tb.check(marks == 0, "DEV_MARK 0x%08x after a transient result", marks);
  const uint32_t status = tb.reg_read(tb::reg::kStatus);
  tb.check(((status >> tb::reg::kStatusDegradedShift) & 15) == 0, "STATUS.DEGRADED set (0x%08x)", status);

  // Compare the stored line with the encoded poison signature
  std::array<uint64_t, qz::kBeatsPerLine> encoded;
  tb.ref.ecc().encode_line(qz::Ecc::poison_signature(), encoded);
  uint64_t beats[qz::kDdr5BeatsPerBurst];
  tb.ddr[0]->read_raw(loc, beats);
  for (int k = 0; k < qz::kBeatsPerLine; ++k)
    if (beats[k] != encoded[k]) {
      tb.error("beat %d is stored as 0x%010llx, poison signature 0x%010llx", k,
               static_cast<unsigned long long>(beats[k]), static_cast<unsigned long long>(encoded[k]));
      break;
    }
  tb.check(tb.ref.expect_line(line).poison, "reference model does not expect poison after the scrub isolation");

  // Read the line from the host
  tb.log_records.clear();
  const uint64_t poison_before = tb.axi.poison_seen;
  const tb::ReadPtr read = read_line(tb, 2, line);
  if (!tb.drain()) return;
  tb.check(read->done, "host read of the poisoned line did not finish");
  for (size_t beat = 0; beat < read->rresp.size(); ++beat)
    tb.check(read->rresp[beat] == qz::kSlvErr && read->ruser[beat] == 1,
             "beat %zu of the poisoned line: resp %d ruser %d, expected SLVERR with poison", beat, read->rresp[beat],
             read->ruser[beat]);
  tb.check(!read->rresp.empty(), "host read of the poisoned line returned no beats");
  tb.check(tb.axi.poison_seen > poison_before, "no poisoned beat returned for the line");
  tb.run(100);
  tb.collect_log();
  tb.check(records_at(tb, tb::reg::kLogPoisonRead, dram) == 1, "%zu poison-read records for the host read, expected 1",
           records_at(tb, tb::reg::kLogPoisonRead, dram));
  tb.check(ue_count(tb, 0, 0) - ue_after == 1, "UE_COUNT grew by %u for the host read, expected 1",
           ue_count(tb, 0, 0) - ue_after);
  tb.progress("host read of line 0x%llx returned %zu poisoned beats", static_cast<unsigned long long>(line),
              read->rresp.size());

  // Check and read back the other lines
  for (uint64_t other : others) {
    std::string why;
    if (!tb.line_stored(other, 0, &why)) tb.error("%s", why.c_str());
  }
  for (size_t i = 0; i < others.size(); ++i) read_line(tb, 3 + static_cast<int>(i % 4), others[i]);
  tb.drain();
  tb.progress("%zu other lines read back, SCRUB_COUNT 0x%08x, ISO_COUNT 0x%08x", others.size(),
              tb.reg_read(tb::reg::scrub_count(0)), tb.reg_read(tb::reg::iso_count(0)));
}
