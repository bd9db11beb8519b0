// Verified reads that wait again

#include "fault_watch.h"
#include "test_util.h"

using namespace tests;

namespace {

// RD and WR commands of one line at the PHY
struct LineCommands {
  qz::Ddr5Loc loc;
  int rds = 0;
  int wrs = 0;
  uint64_t last_rd = qz::kNever;

  void sample(const qz::PhyOut& out, uint64_t cycle) {
    if (!out.col_valid || out.col_rank != loc.rank || out.col_bg != loc.bg || out.col_bank != loc.bank ||
        out.col_col != loc.col)
      return;
    if (out.col_wr) {
      ++wrs;
    } else {
      ++rds;
      last_rd = cycle;
    }
  }
};

// Verdict of the line as the next RD would return it
qz::Ecc::Verdict peek_verdict(tb::Tb& tb, uint64_t line, qz::LineData& decoded) {
  uint64_t peeked[qz::kDdr5BeatsPerBurst];
  tb.ddr[tb.subch_of(line)]->peek_read(tb.loc_of(line), peeked);
  std::array<uint64_t, qz::kBeatsPerLine> raw;
  for (int k = 0; k < qz::kBeatsPerLine; ++k) raw[k] = peeked[k];
  return tb.ref.ecc().decode_line(raw, -1, decoded);
}

// Isolation results logged for a line, in order
std::vector<int> iso_results(const tb::Tb& tb, const qz::DramAddr& dram) {
  std::vector<int> results;
  for (const tb::LogRecord& record : tb.log_records)
    if (record.type == tb::reg::kLogIsoResult && record.at(dram)) results.push_back(record.result);
  return results;
}

std::string list(const std::vector<int>& values) {
  std::string text;
  for (int value : values) text += (text.empty() ? "" : " ") + std::to_string(value);
  return text.empty() ? "none" : text;
}

size_t count_at(const tb::Tb& tb, const qz::DramAddr& dram, int type) {
  return static_cast<size_t>(std::count_if(tb.log_records.begin(), tb.log_records.end(), [&](const tb::LogRecord& record) {
    return record.type == type && record.at(dram);
  }));
}

// Wait for the traffic and every running or queued isolation, then pop the log
bool settle(tb::Tb& tb) {
  if (!tb.drain(60000) || !tb.wait_idle_status()) return false;
  if (!tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating) == 0; }, 20000,
                   "STATUS.ISOLATING to clear"))
    return false;
  tb.run(200);
  tb.collect_log();
  return true;
}

}  // namespace

// One read of a line is released verified by the line's isolation, and its
// re-read meets an uncorrectable pair while another line's isolation runs.
// A verified read whose pair is uncorrectable returns poison and requests
// nothing, so the line keeps its one transient isolation and no mark. The
// pair is then replaced by stuck cells that alias to a single-bit correction.
// A later read of the line is corrected, and its isolation marks the stuck
// device and stores the line poisoned.
TB_TEST(verified_rewait) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const uint64_t line = line_at(tb, 0, tb.build.num_ranks - 1, 2, 1, 0x2a0, 6);
  const uint64_t other = line_at(tb, 0, tb.build.num_ranks - 1, 5, 3, 0x2b0, 13);
  const qz::DramAddr dram = qz::map_line(tb.build, line, false);
  const qz::DramAddr other_dram = qz::map_line(tb.build, other, false);
  const int subch = dram.subch;
  const int rank = dram.rank;

  // Line data with the aliasing bits of device 2 beat 7 clear
  const int device = 2;
  const int beat = 7;
  const uint8_t error = tb.alias_error(device, 5);
  tb.check(error != 0, "no error byte of device %d aliases to a single bit", device);
  qz::LineData data = tb::random_line(tb.rng);
  data[4 * beat + device] &= static_cast<uint8_t>(~error);
  tb.axi.write_line(0, line, data);
  tb.axi.write_line(0, other, tb::random_line(tb.rng));
  tb.drain();
  tb.wait_idle_status();
  tb.collect_log();
  tb.log_records.clear();
  const Counters at_start = read_counters(tb, dram);

  // Stuck cells of two devices in beat 4, each against the stored bit
  const bool pair_low = (data[4 * 4 + 0] & 0x01) == 0;
  const bool pair_high = (data[4 * 4 + 3] & 0x80) == 0;

  // Set the pair after the line's write-back, swap it for the aliasing cells after the re-read's pair
  LineCommands own;
  LineCommands next;
  own.loc = tb.loc_of(line);
  next.loc = tb.loc_of(other);
  tb::ReadPtr read;
  int rds_at_pair = -1;
  uint64_t pair_cycle = qz::kNever;
  uint64_t swap_cycle = qz::kNever;
  uint64_t next_writeback = qz::kNever;
  uint64_t first_rd_after_swap = qz::kNever;
  uint64_t answer_cycle = qz::kNever;
  bool answered_at_swap = false;
  tb.on_tick = [&] {
    const int rds_before = own.rds;
    own.sample(tb.phy_pins.out[subch], tb.cycle);
    next.sample(tb.phy_pins.out[subch], tb.cycle);
    if (next.wrs == 3 && next_writeback == qz::kNever) next_writeback = tb.cycle;
    if (own.wrs == 3 && pair_cycle == qz::kNever) {
      tb.stuck_cell(line, 0, 4, 0x01, pair_low);
      tb.stuck_cell(line, 3, 4, 0x80, pair_high);
      pair_cycle = tb.cycle;
      rds_at_pair = own.rds;
    }
    if (pair_cycle != qz::kNever && swap_cycle == qz::kNever && own.rds >= rds_at_pair + 2 &&
        tb.cycle >= own.last_rd + 8) {
      tb.clear_faults();
      tb.stuck_cell(line, device, beat, error, true);
      swap_cycle = tb.cycle;
      answered_at_swap = read->beats_seen != 0;
    }
    if (swap_cycle != qz::kNever && swap_cycle != tb.cycle && first_rd_after_swap == qz::kNever && own.rds > rds_before)
      first_rd_after_swap = tb.cycle;
    if (read && read->done && answer_cycle == qz::kNever) answer_cycle = tb.cycle;
  };

  // Flip a bit of each line, then read the other line while the first isolation runs
  tb.flip_stored(line, 1, 11, 0x10);
  tb.flip_stored(other, 1, 3, 0x04);
  allow_poison(tb, {line});
  read = read_line(tb, 1, line);
  if (!tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating) != 0; }, 4000,
                   "the isolation of the line"))
    return;
  const tb::ReadPtr other_read = read_line(tb, 2, other);
  tb.progress("line 0x%llx read with a flipped bit, line 0x%llx read during its isolation",
              static_cast<unsigned long long>(line), static_cast<unsigned long long>(other));

  // Wait for the swap and check the aliasing
  if (!tb.wait_for([&] { return swap_cycle != qz::kNever || read->beats_seen != 0; }, 20000,
                   "the uncorrectable pair of the re-read"))
    return;
  if (swap_cycle != qz::kNever) {
    qz::LineData decoded;
    tb.check(peek_verdict(tb, line, decoded) == qz::Ecc::Verdict::Corrected && decoded != data,
             "the stuck cells do not alias to a single-bit correction");
  }
  if (!settle(tb)) return;

  // Report the sequence up to the pair
  const int rds_after_pair = own.rds;
  tb.progress("pair set at cycle %llu after %d RDs and 3 WRs of the line, swapped at cycle %llu with the read %s",
              static_cast<unsigned long long>(pair_cycle), rds_at_pair, static_cast<unsigned long long>(swap_cycle),
              answered_at_swap ? "answered" : "not yet answered");
  tb.progress("read answered at cycle %llu with resp %d, other line written back at cycle %llu, %d RDs of the line",
              static_cast<unsigned long long>(answer_cycle), read->rresp.empty() ? -1 : read->rresp[0],
              static_cast<unsigned long long>(next_writeback), rds_after_pair);
  tb.progress("isolation results: line %s, other line %s, %zu start records",
              list(iso_results(tb, dram)).c_str(), list(iso_results(tb, other_dram)).c_str(),
              tb.count_records(tb::reg::kLogIsoStart, subch));

  // The pair came while the other isolation ran
  tb.check(swap_cycle != qz::kNever, "the re-read of the line met no uncorrectable pair");
  tb.check(next_writeback != qz::kNever && next_writeback > swap_cycle,
           "the other line's isolation was not running at the re-read's pair");

  // The verified read returned poison without a wait or a request
  tb.check(read_poisoned(read), "the verified read of the line did not return poison after its uncorrectable pair");
  tb.check(first_rd_after_swap == qz::kNever && rds_after_pair == rds_at_pair + 2,
           "the line was read %d times after the pair was set (first after the pair at cycle %llu), expected only the pair",
           rds_after_pair - rds_at_pair, static_cast<unsigned long long>(first_rd_after_swap));
  const std::vector<int> first_results = iso_results(tb, dram);
  tb.check(count_at(tb, dram, tb::reg::kLogIsoStart) == 1 && first_results.size() == 1 &&
               first_results[0] == tb::reg::kIsoTransient,
           "%zu isolation starts and results %s for the line, expected one transient isolation",
           count_at(tb, dram, tb::reg::kLogIsoStart), list(first_results).c_str());
  const std::vector<int> next_results = iso_results(tb, other_dram);
  tb.check(next_results.size() == 1 && next_results[0] == tb::reg::kIsoTransient,
           "other line isolation results %s, expected one transient", list(next_results).c_str());
  tb.check(tb.log_lost() == 0, "%u log records lost", tb.log_lost());
  check_growth(tb, dram, at_start, 4, 2, 2, 0);

  // Nothing marked and the line stored clean
  const uint32_t mark = tb.reg_read(tb::reg::kDevMark);
  tb.check(tb::Tb::mark_in(mark, subch, rank) < 0, "DEV_MARK 0x%08x marks subchannel %d rank %d after the pair", mark,
           subch, rank);
  std::array<uint64_t, qz::kBeatsPerLine> encoded;
  tb.ref.ecc().encode_line(data, encoded);
  uint64_t stored[qz::kDdr5BeatsPerBurst];
  tb.ddr[subch]->read_raw(tb.loc_of(line), stored);
  bool stored_clean = true;
  for (int k = 0; k < qz::kBeatsPerLine; ++k) stored_clean = stored_clean && stored[k] == encoded[k];
  tb.check(stored_clean, "the line is not stored as the clean encoding of its data after the pair");
  tb.check(count_at(tb, dram, tb::reg::kLogPoisonStored) == 0, "a stored-poison record for the line after the pair");
  tb.check(read_okay(other_read), "the read of the other line did not return OKAY");

  // Read the line again with the aliasing cells
  tb.on_tick = nullptr;
  watch.failing(subch, rank, device);
  const Counters before_again = read_counters(tb, dram);
  const size_t first_record = tb.log_records.size();
  const tb::ReadPtr line_again = read_line(tb, 3, line);
  if (!settle(tb)) return;
  watch.poll();

  // Its isolation marks the device and stores the line poisoned
  std::vector<int> again_results;
  int marked_device = -1;
  for (size_t n = first_record; n < tb.log_records.size(); ++n) {
    const tb::LogRecord& record = tb.log_records[n];
    if (record.type != tb::reg::kLogIsoResult || !record.at(dram)) continue;
    again_results.push_back(record.result);
    marked_device = record.device;
  }
  tb.progress("isolation results of the line after the swap: %s, device %d", list(again_results).c_str(),
              marked_device);
  tb.check(again_results.size() == 1 && again_results[0] == tb::reg::kIsoDeviceMarked && marked_device == device,
           "line isolation results %s (device %d) after the swap, expected device %d marked",
           list(again_results).c_str(), marked_device, device);
  watch.check_marked(subch, rank);
  const size_t stored_records = count_at(tb, dram, tb::reg::kLogPoisonStored);
  tb.check(stored_records == 1, "%zu stored-poison records for the line, expected 1", stored_records);
  tb.check(tb.log_lost() == 0, "%u log records lost", tb.log_lost());
  tb.check(raw_poisoned(tb, line), "the line is not stored as the poison signature");
  tb.check(read_poisoned(line_again), "the read of the line with the aliasing cells did not return poison");
  check_growth(tb, dram, before_again, 2, -1, 1, 0);

  // The other line reads clean in the degraded rank
  const tb::ReadPtr other_again = read_line(tb, 4, other);
  tb.drain();
  tb.check(read_okay(other_again), "the read of the other line after the mark did not return OKAY");
  const uint64_t line_beats = 2 * (qz::kLineBytes / tb.build.data_bytes);
  tb.check(tb.axi.poison_seen == line_beats, "%llu poisoned beats, expected the %llu of the line",
           static_cast<unsigned long long>(tb.axi.poison_seen), static_cast<unsigned long long>(line_beats));
}
