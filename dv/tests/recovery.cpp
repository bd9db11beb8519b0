// Isolation, device marking and scrub tests

#include "fault_watch.h"
#include "test_util.h"

using namespace tests;

namespace {

void settle(tb::Tb& tb) {
  tb.drain();
  tb.wait_idle_status();
}

uint32_t iso_all(tb::Tb& tb) {
  uint32_t sum = 0;
  for (int s = 0; s < tb.build.num_subch; ++s) sum += tb.reg_read(tb::reg::iso_count(s)) & 0xffff;
  return sum;
}

int last_rank(const tb::Tb& tb) { return tb.build.num_ranks - 1; }

// Rank (subch, rank) of index i among the built ranks
void rank_of(const tb::Tb& tb, int index, int& subch, int& rank) {
  const int count = tb.build.num_subch * tb.build.num_ranks;
  index %= count;
  subch = index / tb.build.num_ranks;
  rank = index % tb.build.num_ranks;
}

// Poll a register until a condition holds
bool wait_reg(tb::Tb& tb, uint32_t addr, const std::function<bool(uint32_t)>& done, uint64_t limit, const char* what,
              uint64_t step = 32) {
  const uint64_t start = tb.cycle;
  while (!tb.stop_requested()) {
    if (done(tb.reg_read(addr))) return true;
    if (tb.cycle - start > limit) {
      tb.error("timeout after %llu cycles waiting for %s", static_cast<unsigned long long>(limit), what);
      return false;
    }
    tb.run(step);
  }
  return false;
}

// Wait for a RD of a location on the PHY
bool wait_rd(tb::Tb& tb, int subch, const qz::Ddr5Loc& loc, uint64_t limit, const char* what) {
  return tb.wait_for([&] {
    const qz::PhyOut& out = tb.phy_pins.out[subch];
    return out.col_valid && !out.col_wr && out.col_rank == loc.rank && out.col_bg == loc.bg &&
           out.col_bank == loc.bank && out.col_col == loc.col;
  }, limit, what);
}

// Raw stored line equals the normal encoding of the expected data
void check_raw_clean(tb::Tb& tb, uint64_t line) {
  const qz::LineOutcome want = tb.ref.expect_line(line);
  std::array<uint64_t, qz::kBeatsPerLine> encoded;
  tb.ref.ecc().encode_line(want.data, encoded);
  uint64_t beats[qz::kDdr5BeatsPerBurst];
  tb.ddr[tb.subch_of(line)]->read_raw(tb.loc_of(line), beats);
  for (int k = 0; k < qz::kBeatsPerLine; ++k)
    if (beats[k] != encoded[k]) {
      tb.error("line 0x%llx beat %d is stored as 0x%010llx, clean encoding 0x%010llx",
               static_cast<unsigned long long>(line), k, static_cast<unsigned long long>(beats[k]),
               static_cast<unsigned long long>(encoded[k]));
      return;
    }
}

// Log records of one type that name a line
int records_at(const tb::Tb& tb, int type, const qz::DramAddr& dram) {
  int count = 0;
  for (const tb::LogRecord& record : tb.log_records)
    if (record.type == type && record.at(dram)) ++count;
  return count;
}

}  // namespace

// A stuck device that disturbs one beat of a sparse line aliases to a single-bit
// syndrome of another device. The isolation marks the stuck device and stores
// the line poisoned, because the stuck lanes explain the syndrome as well.
TB_TEST(r7_alias_stuck_device) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const int rank = last_rank(tb);
  const int device = 2;
  const int target_bit = 8 * 0 + 5;
  const uint8_t error = tb.alias_error(device, target_bit);
  tb.check(error != 0, "no error byte of device %d aliases to bit %d", device, target_bit);
  tb.progress("error 0x%02x in device %d has the syndrome of bit %d", error, device, target_bit);

  // Sparse line with the disturbed bits set in one beat only
  const uint64_t sparse = line_at(tb, 0, rank, 3, 1, 0x40, 9);
  qz::LineData data{};
  const int beat = 7;
  data[4 * beat + device] = error;
  data[4 * 2 + 1] = 0x81;
  data[4 * 12 + 3] = 0x10;
  tb.axi.write_line(0, sparse, data);
  std::vector<uint64_t> others;
  for (int i = 0; i < 8; ++i) others.push_back(line_at(tb, 0, rank, i, 2, 0x41 + i, 3 * i));
  for (uint64_t line : others) tb.axi.write_line(1, line, tb::random_line(tb.rng));
  settle(tb);

  // Stick the device's lanes of the error bits at 0
  for (int dq = 0; dq < 8; ++dq)
    if ((error >> dq) & 1) tb.stuck_lane(0, rank, device, dq, false);
  watch.failing(0, rank, device);

  // The fault must alias before the controller sees it
  uint64_t peeked[qz::kDdr5BeatsPerBurst];
  tb.ddr[0]->peek_read(tb.loc_of(sparse), peeked);
  std::array<uint64_t, qz::kBeatsPerLine> raw;
  for (int k = 0; k < qz::kBeatsPerLine; ++k) raw[k] = peeked[k];
  qz::LineData decoded;
  const qz::Ecc::Verdict verdict = tb.ref.ecc().decode_line(raw, -1, decoded);
  tb.check(verdict == qz::Ecc::Verdict::Corrected && decoded != data,
           "the stuck lanes do not alias to a single-bit correction");

  // Every read of the sparse line returns poison
  allow_poison(tb, {sparse});
  std::vector<tb::ReadPtr> sparse_reads;
  for (int i = 0; i < 3; ++i) sparse_reads.push_back(read_line(tb, 2 + i, sparse));
  tb.drain();
  tb.run(200);
  sparse_reads.push_back(read_line(tb, 5, sparse));
  tb.drain();
  watch.poll();
  tb.check(watch.marked(0, rank), "device %d not marked after the sparse line was read", device);
  watch.check_marked(0, rank);
  const qz::DramAddr sparse_dram = qz::map_line(tb.build, sparse, false);
  bool result = false;
  for (const tb::LogRecord& record : tb.log_records)
    if (record.type == tb::reg::kLogIsoResult && record.result == tb::reg::kIsoDeviceMarked &&
        record.device == device && record.at(sparse_dram))
      result = true;
  tb.check(result || tb.log_lost() > 0, "no isolation result 'device marked' for the sparse line");
  const int stored_records = records_at(tb, tb::reg::kLogPoisonStored, sparse_dram);
  tb.check(stored_records == 1 || (stored_records == 0 && tb.log_lost() > 0),
           "%d stored-poison records for the sparse line, expected 1", stored_records);
  tb.check(raw_poisoned(tb, sparse), "the sparse line is not stored as the poison signature");

  // The rest of the rank is erasure-decoded and the sparse line stays poisoned
  std::vector<tb::ReadPtr> other_reads;
  for (uint64_t line : others) other_reads.push_back(read_line(tb, 6, line));
  sparse_reads.push_back(read_line(tb, 7, sparse));
  tb.drain();
  for (size_t i = 0; i < sparse_reads.size(); ++i)
    tb.check(read_poisoned(sparse_reads[i]), "read %zu of the sparse line did not return poison", i);
  for (size_t i = 0; i < other_reads.size(); ++i)
    tb.check(read_okay(other_reads[i]), "line 0x%llx of the marked rank did not return OKAY",
             static_cast<unsigned long long>(others[i]));
  const uint64_t sparse_beats = sparse_reads.size() * (qz::kLineBytes / tb.build.data_bytes);
  tb.progress("%zu reads of the sparse line poisoned, %zu other lines read", sparse_reads.size(), other_reads.size());
  tb.check(tb.axi.poison_seen == sparse_beats, "%llu poisoned beats, expected the %llu of the sparse line",
           static_cast<unsigned long long>(tb.axi.poison_seen), static_cast<unsigned long long>(sparse_beats));
}

// A full write acknowledged while an earlier read of its line waits for recovery survives
TB_TEST(iso_write_race) {
  if (!tb.start()) return;
  const uint32_t iso_before = iso_all(tb);
  const int trials = 12;
  for (int trial = 0; trial < trials && !tb.stop_requested(); ++trial) {
    const int subch = trial % tb.build.num_subch;
    const int rank = (trial / 2) % tb.build.num_ranks;
    const uint64_t line = line_at(tb, subch, rank, trial % 8, trial % 4, 0x80 + trial, 4 + trial);
    tb.axi.write_line(0, line, tb::random_line(tb.rng));
    settle(tb);
    tb.flip_stored(line, trial % 5, static_cast<int>(tb.rng() % 16), static_cast<uint8_t>(1u << (trial % 8)));

    // Write the line a few cycles after the read was accepted
    tb::ReadPtr read = read_line(tb, 1, line);
    if (!tb.wait_for([&] { return read->ar_cycle != qz::kNever; }, 2000, "the read's AR")) return;
    const uint64_t delay = 5ull * trial;
    tb.run(delay);
    const qz::LineData fresh = tb::random_line(tb.rng);
    tb::WritePtr write = tb.axi.write_line(2, line, fresh);
    tb.drain(60000);
    const uint32_t iso_now = iso_all(tb);
    tb.progress("trial %d: write %llu cycles after the AR, B at %llu, read done, %u isolations so far", trial,
                static_cast<unsigned long long>(delay), static_cast<unsigned long long>(write->b_cycle),
                iso_now - iso_before);

    // The written data reads back, from the queue and from DRAM
    read_line(tb, 3, line);
    settle(tb);
    read_line(tb, 4, line);
    tb.drain();
    std::string why;
    if (!tb.line_stored(line, 0, &why)) tb.error("%s", why.c_str());
  }
  const uint32_t isolations = iso_all(tb) - iso_before;
  tb.progress("iso_write_race: %u isolations in %d trials", isolations, trials);
  tb.check(isolations > 0, "no isolation ran, so no write met a recovery");
}

// A device dies under random traffic in each dead mode; reads are correct or
// poisoned until the hardware mark, and correct after it
TB_TEST(dead_device_random) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const qz::DeadMode modes[] = {qz::DeadMode::kZeros, qz::DeadMode::kOnes, qz::DeadMode::kRandom};
  const char* const names[] = {"zeros", "ones", "random"};
  for (int m = 0; m < 3 && !tb.stop_requested(); ++m) {
    int subch = 0;
    int rank = 0;
    rank_of(tb, m, subch, rank);
    const int device = (2 * m + 1) % 5;
    tb.reg_write(tb::reg::kIntStatus, 0xffffffffu);

    // Lines in the failing rank and in every other rank
    std::vector<uint64_t> lines;
    for (int i = 0; i < 48; ++i) {
      int s = subch;
      int r = rank;
      if (i % 2) rank_of(tb, m + 1 + i / 2, s, r);
      lines.push_back(line_at(tb, s, r, i % 8, (i / 8) % 4, 0x500 + 16 * m + i % 5, (7 * i) % 64));
    }
    for (uint64_t line : lines) tb.axi.write_line(0, line, tb::random_line(tb.rng));
    settle(tb);

    const int ops = 360;
    for (int op = 0; op < ops && !tb.stop_requested(); ++op) {
      if (op == ops / 3) {
        tb.progress("mode %s: device %d of subchannel %d rank %d dies", names[m], device, subch, rank);
        tb.dead_device(subch, rank, device, modes[m]);
        watch.failing(subch, rank, device);
      }
      const uint64_t line = lines[tb.rng() % lines.size()];
      const int id = static_cast<int>(tb.rng() % 8);
      const int kind = static_cast<int>(tb.rng() % 10);
      if (kind < 5) {
        read_line(tb, id, line);
      } else if (kind < 7) {
        tb.axi.write_line(id, line, tb::random_line(tb.rng));
      } else {
        const int offset = static_cast<int>(tb.rng() % 60);
        tb.axi.write_bytes(id, line * 64 + offset, tb::random_bytes(tb.rng, 1 + tb.rng() % (64 - offset)));
      }
      if (op % 16 == 15) {
        tb.run(40);
        watch.poll();
        tb.collect_log();
      }
      while (tb.axi.reads_outstanding() + tb.axi.writes_outstanding() > 24 && !tb.stop_requested()) tb.run(8);
    }
    tb.drain(100000);

    // Make sure a read of the rank has met the dead device
    if (!watch.marked(subch, rank)) {
      for (uint64_t line : lines)
        if (qz::map_line(tb.build, line, false).subch == subch && qz::map_line(tb.build, line, false).rank == rank)
          read_line(tb, 9, line);
      tb.drain(100000);
      watch.wait_mark(subch, rank, 20000);
    }
    watch.check_marked(subch, rank);

    // After the mark every read is clean, also over partial writes
    for (uint64_t line : lines) read_line(tb, 10, line);
    for (uint64_t line : lines) tb.axi.write_bytes(11, line * 64 + tb.rng() % 32, tb::random_bytes(tb.rng, 9));
    for (uint64_t line : lines) read_line(tb, 12, line);
    tb.drain(100000);
    tb.progress("mode %s done: %llu poisoned beats before the mark", names[m],
                static_cast<unsigned long long>(tb.axi.poison_excused));

    // Rewrite the rank's lines clean, then drop the fault and the mark
    for (uint64_t line : lines) tb.axi.write_line(13, line, tb::random_line(tb.rng));
    settle(tb);
    tb.clear_faults();
    tb.set_device_mark(subch, rank, -1);
    watch.healed(subch, rank);
    tb.collect_log();
    tb.log_records.clear();
  }
}

// Reads in flight when a device is marked, by software and by the isolation,
// return correct data, apart from the line whose isolation stored it poisoned
TB_TEST(mark_in_flight) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const int rank = last_rank(tb);
  for (auto& model : tb.ddr) model->set_read_latency(24, 4);

  // Software mark while reads of a failing device are at the PHY. The device
  // model takes read data at the RD, so the fault is there before the reads.
  std::vector<uint64_t> lines;
  for (int i = 0; i < 32; ++i) lines.push_back(line_at(tb, 0, rank, i % 8, i % 4, 0x600 + i / 8, 2 * i));
  for (uint64_t line : lines) tb.axi.write_line(0, line, tb::random_line(tb.rng));
  settle(tb);
  const uint32_t ue_address = tb::reg::kUeCountBase + 4 * rank;
  for (int trial = 0; trial < 4 && !tb.stop_requested(); ++trial) {
    const int device = trial;
    const uint32_t ue_before = tb.reg_read(ue_address);
    for (int dq = 0; dq < 8; dq += 3) tb.stuck_lane(0, rank, device, dq, (tb.rng() & 1) != 0);
    uint64_t data_cycles = 0;
    tb.on_tick = [&] {
      if (tb.phy_pins.in[0].rddata_valid) ++data_cycles;
    };
    for (uint64_t line : lines) read_line(tb, trial % 4, line);
    if (!tb.wait_for([&] { return tb.ddr[0]->reads_in_flight() >= 8; }, 4000, "reads at the PHY")) return;
    const size_t in_flight = tb.ddr[0]->reads_in_flight();
    tb.reg_write(tb::reg::kDevMark, (8u | static_cast<uint32_t>(device)) << (8 * rank));
    tb.ref.set_device_mark(0, rank, device);
    tb.on_tick = nullptr;
    const uint64_t before_mark = (data_cycles + 1) / 2;
    tb.drain();

    // Only lines whose data came back before the mark may count as uncorrectable
    const uint32_t failed = tb.reg_read(ue_address) - ue_before;
    tb.progress("software mark of device %d with %zu reads at the PHY: %llu lines returned before it, %u uncorrectable",
                device, in_flight, static_cast<unsigned long long>(before_mark), failed);
    tb.check(failed <= before_mark + 1, "%u uncorrectable lines, but only %llu returned before the mark", failed,
             static_cast<unsigned long long>(before_mark));
    tb.clear_faults();
    tb.set_device_mark(0, rank, -1);
  }
  tb.check(tb.axi.poison_seen == 0, "poison returned around a software mark");

  // Hardware mark: aliasing stuck cells in one device of many lines, read at once
  int subch = 0;
  int hw_rank = 0;
  rank_of(tb, 2, subch, hw_rank);
  const int device = 3;
  std::vector<uint64_t> sparse;
  for (int i = 0; i < 12; ++i) {
    const uint64_t line = line_at(tb, subch, hw_rank, (i + 3) % 8, (i + 1) % 4, 0x640 + i, 5 * i);
    const int target_bit = 8 * (i % 3) + (i % 8);
    const uint8_t error = tb.alias_error(device, target_bit);
    const int beat = i % 16;
    qz::LineData data = tb::random_line(tb.rng);
    data[4 * beat + device] &= static_cast<uint8_t>(~error);
    tb.axi.write_line(0, line, data);
    sparse.push_back(line);
    settle(tb);
    tb.stuck_cell(line, device, beat, error, true);
  }
  watch.failing(subch, hw_rank, device);
  allow_poison(tb, sparse);
  tb.collect_log();
  const uint32_t lost_before = tb.log_lost();
  std::vector<std::vector<tb::ReadPtr>> reads(sparse.size());
  for (int pass = 0; pass < 2; ++pass)
    for (size_t i = 0; i < sparse.size(); ++i) reads[i].push_back(read_line(tb, 4 + pass, sparse[i]));

  // Pop the log while the reads run, because their corrected records alone fill it
  const uint64_t reads_start = tb.cycle;
  while (!tb.axi.idle() && !tb.stop_requested() && tb.cycle - reads_start < 60000) {
    tb.collect_log();
    tb.run(1);
  }
  tb.drain(60000);
  watch.poll();
  tb.check(watch.marked(subch, hw_rank), "aliasing stuck cells did not mark device %d", device);
  watch.check_marked(subch, hw_rank);

  // The isolation that sets the mark stores its line poisoned, and the later
  // isolations of the rank skip, so every other line keeps its encoding
  int poisoned = -1;
  int poisoned_lines = 0;
  for (size_t i = 0; i < sparse.size(); ++i) {
    if (!raw_poisoned(tb, sparse[i])) {
      check_raw_clean(tb, sparse[i]);
      continue;
    }
    poisoned = static_cast<int>(i);
    ++poisoned_lines;
  }
  tb.check(poisoned_lines == 1, "%d aliasing lines stored as the poison signature, expected 1", poisoned_lines);
  if (poisoned_lines != 1) poisoned = -1;
  int poisoned_records = 0;
  for (size_t i = 0; i < sparse.size(); ++i) {
    const qz::DramAddr dram = qz::map_line(tb.build, sparse[i], false);
    int marked_results = 0;
    for (const tb::LogRecord& record : tb.log_records)
      if (record.type == tb::reg::kLogIsoResult && record.result == tb::reg::kIsoDeviceMarked && record.at(dram) &&
          record.device == device)
        ++marked_results;
    const int stored_records = records_at(tb, tb::reg::kLogPoisonStored, dram);
    const int want = static_cast<int>(i) == poisoned ? 1 : 0;
    const bool lost = want == 1 && tb.log_lost() > lost_before;
    tb.check(marked_results == want || (lost && marked_results == 0),
             "line %zu: %d isolation results 'device marked', expected %d", i, marked_results, want);
    tb.check(stored_records == want || (lost && stored_records == 0),
             "line %zu: %d stored-poison records, expected %d", i, stored_records, want);
    if (want == 1) poisoned_records = marked_results + stored_records;
  }
  tb.progress("line %d of %zu stored poisoned by the isolation that marked device %d, %d of its 2 records seen, "
              "%u records lost meanwhile",
              poisoned, sparse.size(), device, poisoned_records, tb.log_lost() - lost_before);

  // Only the poisoned line returns poison, before and after the mark
  for (size_t i = 0; i < sparse.size(); ++i) reads[i].push_back(read_line(tb, 6, sparse[i]));
  tb.drain();
  for (size_t i = 0; i < sparse.size(); ++i)
    for (size_t n = 0; n < reads[i].size(); ++n) {
      if (static_cast<int>(i) == poisoned)
        tb.check(read_poisoned(reads[i][n]), "read %zu of poisoned line %zu did not return poison", n, i);
      else
        tb.check(read_okay(reads[i][n]), "read %zu of line %zu did not return OKAY", n, i);
    }
  const uint64_t poisoned_beats =
      poisoned < 0 ? 0 : reads[poisoned].size() * (qz::kLineBytes / tb.build.data_bytes);
  tb.check(tb.axi.poison_seen == poisoned_beats, "%llu poisoned beats around a hardware mark, expected %llu",
           static_cast<unsigned long long>(tb.axi.poison_seen), static_cast<unsigned long long>(poisoned_beats));
}

// Partial writes to a rank marked by the isolation merge over erasure-corrected old bytes
TB_TEST(partial_write_marked_rank) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const int rank = last_rank(tb);
  const int device = 1;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 24; ++i) lines.push_back(line_at(tb, 0, rank, i % 8, (i / 8) % 4, 0x700 + i % 3, 11 + i));
  for (uint64_t line : lines) tb.axi.write_line(0, line, tb::random_line(tb.rng));
  settle(tb);
  tb.dead_device(0, rank, device, qz::DeadMode::kRandom);
  watch.failing(0, rank, device);
  read_line(tb, 1, lines[0]);
  tb.drain();
  if (!watch.wait_mark(0, rank, 20000)) return;
  watch.check_marked(0, rank);
  const uint64_t poison_before = tb.axi.poison_seen;

  // Byte writes, then random narrow strobes, each read back
  for (uint64_t line : lines) tb.axi.write_bytes(2, line * 64 + tb.rng() % 48, tb::random_bytes(tb.rng, 1 + tb.rng() % 16));
  tb.drain();
  for (uint64_t line : lines) read_line(tb, 3, line);
  tb.drain();
  for (uint64_t line : lines) {
    BurstShape shape;
    shape.addr = line * 64;
    shape.size = full_size(tb);
    shape.len = 64 / tb.build.data_bytes - 1;
    random_write(tb, 4, shape, 40);
  }
  settle(tb);
  for (uint64_t line : lines) read_line(tb, 5, line);
  tb.drain();
  tb.check(tb.axi.poison_seen == poison_before, "poison returned from the marked rank");
}

// A line repaired by its isolation and flipped again is corrected and isolated again
TB_TEST(iso_reflip) {
  if (!tb.start()) return;
  const int ranks = tb.build.num_subch * tb.build.num_ranks;
  for (int index = 0; index < ranks && !tb.stop_requested(); ++index) {
    int subch = 0;
    int rank = 0;
    rank_of(tb, index, subch, rank);
    const uint64_t line = line_at(tb, subch, rank, 2 + index, index % 4, 0x180 + index, 5 + 3 * index);
    const qz::DramAddr dram = qz::map_line(tb.build, line, false);
    tb.axi.write_line(0, line, tb::random_line(tb.rng));
    settle(tb);

    // First flip, one in another device and beat, then the first bit again
    const int device = index % 5;
    const int beat = static_cast<int>(tb.rng() % 16);
    const uint8_t mask = static_cast<uint8_t>(1u << (tb.rng() % 8));
    const int flips[3][3] = {{device, beat, mask}, {(device + 2) % 5, (beat + 7) % 16, 0x40}, {device, beat, mask}};
    for (int round = 0; round < 3 && !tb.stop_requested(); ++round) {
      tb.flip_stored(line, flips[round][0], flips[round][1], static_cast<uint8_t>(flips[round][2]));
      const qz::LineOutcome want = tb.ref.expect_line(line);
      tb.check(want.corrected && !want.poison,
               "rank %d round %d: the reference model expects %s after one flip of a repaired line", index, round,
               want.poison ? "poison" : "a clean line");

      const uint32_t iso_before = tb.reg_read(tb::reg::iso_count(subch)) & 0xffff;
      const uint32_t ce_address = tb::reg::kCeCountBase + 4 * (2 * subch + rank);
      const uint32_t ce_before = tb.reg_read(ce_address);
      const size_t records_before = tb.log_records.size();
      read_line(tb, 1 + round, line);
      tb.drain();

      // Wait for the isolation-result record of the line
      int result = -1;
      for (int tries = 0; tries < 50 && result < 0 && !tb.stop_requested(); ++tries) {
        tb.collect_log();
        for (size_t n = records_before; n < tb.log_records.size(); ++n)
          if (tb.log_records[n].type == tb::reg::kLogIsoResult && tb.log_records[n].at(dram))
            result = tb.log_records[n].result;
        if (result < 0) tb.run(100);
      }
      const uint32_t isolations = (tb.reg_read(tb::reg::iso_count(subch)) & 0xffff) - iso_before;
      const uint32_t corrections = tb.reg_read(ce_address) - ce_before;
      tb.progress("subchannel %d rank %d round %d: isolation result %d, %u isolations, %u corrections", subch, rank,
                  round, result, isolations, corrections);
      tb.check(result == tb::reg::kIsoTransient || (result < 0 && tb.log_lost() > 0),
               "round %d: isolation result %d for the flipped line, expected transient", round, result);
      tb.check(isolations == 1, "round %d: %u isolations for one flipped line", round, isolations);
      tb.check(corrections >= 1, "round %d: CE_COUNT did not count the correction", round);
      check_raw_clean(tb, line);
    }
    read_line(tb, 4, line);
    tb.drain();
  }
  tb.check(tb.axi.poison_seen == 0, "%llu poisoned beats for single flips", static_cast<unsigned long long>(tb.axi.poison_seen));
}

// A second failing line and reads of both lines during one isolation all finish
TB_TEST(two_failing_lines) {
  if (!tb.start()) return;
  for (int trial = 0; trial < 4 && !tb.stop_requested(); ++trial) {
    const uint64_t line_a = line_at(tb, 0, 0, 1, 0, 0x300 + trial, 2);
    const uint64_t line_b = line_at(tb, 0, 0, 4, 2, 0x310 + trial, 7);
    tb.axi.write_line(0, line_a, tb::random_line(tb.rng));
    tb.axi.write_line(0, line_b, tb::random_line(tb.rng));
    settle(tb);
    const uint32_t iso_before = tb.reg_read(tb::reg::iso_count(0)) & 0xffff;
    tb.flip_stored(line_a, trial % 5, 3, 0x08);
    // The last trial's second line is uncorrectable and ends poisoned
    tb.flip_stored(line_b, (trial + 2) % 5, 12, trial == 3 ? 0x41 : 0x02);

    read_line(tb, 1, line_a);
    if (!wait_reg(tb, tb::reg::kStatus, [](uint32_t v) { return (v & tb::reg::kStatusIsolating) != 0; }, 4000,
                  "STATUS.ISOLATING after the read of line A", 0))
      return;
    read_line(tb, 2, line_b);
    read_line(tb, 3, line_a);
    read_line(tb, 4, line_b);
    if (!tb.drain(40000)) return;
    read_line(tb, 5, line_a);
    read_line(tb, 6, line_b);
    tb.drain();
    const uint32_t isolations = (tb.reg_read(tb::reg::iso_count(0)) & 0xffff) - iso_before;
    tb.progress("trial %d: %u isolations", trial, isolations);
    tb.check(isolations >= 2, "trial %d: %u isolations for two failing lines", trial, isolations);
  }
}

// Flipped lines read at once overflow the isolation queue, and every refused read still ends
TB_TEST(iso_queue_full) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const int lines = 12;
  for (int subch = 0; subch < tb.build.num_subch && !tb.stop_requested(); ++subch) {
    std::vector<uint64_t> flipped;
    for (int i = 0; i < lines; ++i)
      flipped.push_back(line_at(tb, subch, i % tb.build.num_ranks, i % 8, (i / 8) % 4, 0x1c0 + i % 3, 2 * i + 1));
    for (uint64_t line : flipped) tb.axi.write_line(0, line, tb::random_line(tb.rng));
    settle(tb);
    for (int i = 0; i < lines; ++i)
      tb.flip_stored(flipped[i], i % 5, static_cast<int>(tb.rng() % 16), static_cast<uint8_t>(1u << (i % 8)));

    // All reads at once, so more lines wait than one running and three queued isolations hold
    const uint32_t iso_before = tb.reg_read(tb::reg::iso_count(subch)) & 0xffff;
    const uint64_t start = tb.cycle;
    for (int i = 0; i < lines; ++i) read_line(tb, i % 8, flipped[i]);
    if (!tb.drain(60000)) return;
    const uint32_t isolations = (tb.reg_read(tb::reg::iso_count(subch)) & 0xffff) - iso_before;
    tb.progress("subchannel %d: %d flipped lines read at once, done after %llu cycles, %u isolations", subch, lines,
                static_cast<unsigned long long>(tb.cycle - start), isolations);
    tb.check(isolations == static_cast<uint32_t>(lines), "subchannel %d: %u isolations for %d flipped lines", subch,
             isolations, lines);
    for (uint64_t line : flipped) check_raw_clean(tb, line);
  }
  tb.check(tb.axi.poison_seen == 0, "%llu poisoned beats for single flips", static_cast<unsigned long long>(tb.axi.poison_seen));
}

// The scrubber corrects a flipped bit of a line that no host reads
TB_TEST(scrub_corrects) {
  tb::StartConfig config;
  config.scrub_interval = 8;
  if (!tb.start(config)) return;

  // Scrub position 1351 (row 0, bank group 5, bank 1, column 7) is reached well after this setup
  const uint64_t line = line_at(tb, 0, 0, 5, 1, 0, 7);
  const qz::DramAddr dram = qz::map_line(tb.build, line, false);
  tb.axi.write_line(0, line, tb::random_line(tb.rng));
  settle(tb);
  tb.flip_stored(line, 3, 9, 0x20);
  tb.progress("flipped a bit of line 0x%llx", static_cast<unsigned long long>(line));
  if (!wait_reg(tb, tb::reg::scrub_count(0), [](uint32_t v) { return (v >> 16) != 0; }, 60000,
                "a scrub correction in SCRUB_COUNT"))
    return;
  tb.run(100);
  tb.collect_log();
  bool found = false;
  for (const tb::LogRecord& record : tb.log_records) {
    if (record.type == tb::reg::kLogScrubCorrected && record.at(dram)) found = true;
    if (record.type != tb::reg::kLogStray && !record.at(dram))
      tb.error("log record type %d for subchannel %d rank %d row 0x%x bg %d bank %d col %d, a clean line",
               record.type, record.subch, record.rank, record.row, record.bg, record.bank, record.col);
  }
  tb.check(found, "no scrub-correction record for the flipped line");
  tb.check((tb.reg_read(tb::reg::iso_count(0)) & 0xffff) >= 1, "ISO_COUNT did not count the scrub isolation");
  check_raw_clean(tb, line);
  read_line(tb, 1, line);
  tb.drain();
}

// A host write meets a scrub of the same line and its data stays
TB_TEST(scrub_host_race) {
  tb::StartConfig config;
  config.scrub_interval = 8;
  if (!tb.start(config)) return;

  // Lines on the scrub walk of subchannel 0 rank 0, from bank group 3 on
  std::vector<uint64_t> lines;
  for (int i = 0; i < 10; ++i) lines.push_back(line_at(tb, 0, 0, 3 + i / 4, i % 4, 0, 10 + 3 * i));
  for (uint64_t line : lines) tb.axi.write_line(0, line, tb::random_line(tb.rng));
  settle(tb);
  for (size_t i = 0; i < lines.size(); ++i)
    tb.flip_stored(lines[i], static_cast<int>(i % 5), static_cast<int>(i % 16), static_cast<uint8_t>(1u << (i % 8)));

  for (size_t i = 0; i < lines.size() && !tb.stop_requested(); ++i) {
    // Trigger on the scrub RD of the line, or of the column before it
    qz::Ddr5Loc trigger = tb.loc_of(lines[i]);
    if (i % 2) trigger.col -= 1;
    if (!wait_rd(tb, 0, trigger, 60000, "the scrub read")) return;
    tb.run(i % 4);
    tb.axi.write_line(1, lines[i], tb::random_line(tb.rng));
    tb.drain();
    tb.progress("host write of line %zu %s its scrub read", i, i % 2 ? "just before" : "right after");
  }
  settle(tb);
  tb.run(2000);
  for (uint64_t line : lines) {
    std::string why;
    if (!tb.line_stored(line, 0, &why)) tb.error("%s", why.c_str());
  }
  for (uint64_t line : lines) read_line(tb, 2, line);
  tb.drain();
  tb.progress("SCRUB_COUNT 0x%08x, ISO_COUNT 0x%08x", tb.reg_read(tb::reg::scrub_count(0)),
              tb.reg_read(tb::reg::iso_count(0)));
}

// A scrub read of a dead device starts the isolation that marks it
TB_TEST(scrub_finds_dead_device) {
  tb::StartConfig config;
  config.scrub_interval = 8;
  if (!tb.start(config)) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const int rank = last_rank(tb);
  const int device = 2;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 16; ++i) lines.push_back(line_at(tb, 0, rank, i % 8, i % 4, 0x900 + i, 3 * i));
  for (uint64_t line : lines) tb.axi.write_line(0, line, tb::random_line(tb.rng));
  settle(tb);
  tb.collect_log();
  tb.log_records.clear();

  // No host read reaches the rank until the mark
  tb.dead_device(0, rank, device, qz::DeadMode::kOnes);
  watch.failing(0, rank, device);
  if (!watch.wait_mark(0, rank, 40000)) return;
  watch.check_marked(0, rank);
  tb.check(tb.count_records(tb::reg::kLogIsoStart, 0) > 0 || tb.log_lost() > 0, "no isolation-start record");
  for (uint64_t line : lines) read_line(tb, 1, line);
  tb.drain();
  tb.check(tb.axi.poison_seen == 0, "poison returned after the scrub marked the device");
}
