// Writes cut off by a reset

#include <array>
#include <map>
#include <vector>

#include "adr_util.h"

using namespace tests;

namespace {

using RawLine = std::array<uint64_t, qz::kBeatsPerLine>;

RawLine stored_raw(tb::Tb& tb, uint64_t line) {
  const qz::DramAddr dram = qz::map_line(tb.build, line, tb.ref.bg_hash());
  uint64_t beats[qz::kDdr5BeatsPerBurst];
  tb.ddr[dram.subch]->read_raw(tb.loc_of(line), beats);
  RawLine raw;
  for (int k = 0; k < qz::kBeatsPerLine; ++k) raw[k] = beats[k];
  return raw;
}

qz::Ecc::Verdict stored_verdict(tb::Tb& tb, uint64_t line, qz::LineData* data = nullptr) {
  qz::LineData decoded;
  const qz::Ecc::Verdict verdict = tb.ref.ecc().decode_line(stored_raw(tb, line), -1, decoded);
  if (data) *data = decoded;
  return verdict;
}

// Target line of a WR on the column port in this cycle, or kNever
uint64_t written_target(const tb::Tb& tb, const std::vector<uint64_t>& targets) {
  for (uint64_t line : targets) {
    const qz::DramAddr dram = qz::map_line(tb.build, line, tb.ref.bg_hash());
    const qz::PhyOut& out = tb.phy_pins.out[dram.subch];
    if (out.col_valid && out.col_wr && out.col_rank == dram.rank && out.col_bg == dram.bg &&
        out.col_bank == dram.bank && out.col_col == dram.col)
      return line;
  }
  return qz::kNever;
}

bool all_beats(const tb::ReadPtr& read, int resp, int ruser) {
  if (!read->done || read->rresp.empty()) return false;
  for (size_t n = 0; n < read->rresp.size(); ++n)
    if (read->rresp[n] != resp || read->ruser[n] != ruser) return false;
  return true;
}

qz::LineData read_data(const tb::ReadPtr& read) {
  qz::LineData data{};
  size_t offset = 0;
  for (const std::vector<uint8_t>& beat : read->rdata)
    for (uint8_t byte : beat)
      if (offset < data.size()) data[offset++] = byte;
  return data;
}

// Log records of one type from index first on, at the line or elsewhere in its subchannel
std::vector<tb::LogRecord> records(const tb::Tb& tb, int type, uint64_t line, size_t first, bool at_line = true) {
  const qz::DramAddr dram = qz::map_line(tb.build, line, tb.ref.bg_hash());
  std::vector<tb::LogRecord> found;
  for (size_t i = first; i < tb.log_records.size(); ++i) {
    const tb::LogRecord& record = tb.log_records[i];
    if (record.type == type && record.subch == dram.subch && record.at(dram) == at_line) found.push_back(record);
  }
  return found;
}

}  // namespace

// A reset between a WR and its write data, then a read, a partial write and a
// full write of the line that the WR left undefined
TB_TEST(reset_lost_write) {
  const char* name = "reset_lost_write";
  const int write_latency = static_cast<int>(tb::reg::kTimingReset[tb::reg::kWl]);
  if (!tb.start()) return;

  // Lines in eight banks of subchannel 0 rank 0, one column each
  const int row = 0x2a0 + static_cast<int>(tb.rng() % 256);
  std::vector<uint64_t> targets;
  LineSet lines;
  for (int i = 0; i < 8; ++i) targets.push_back(line_at(tb, 0, 0, i, i % 4, row, 8 + i));
  for (int i = 0; i < 8; ++i) write_full(tb, lines, i, targets[i]);
  tb.drain();
  tb.wait_idle_status();

  int uncorrectable = 0;
  const int rounds = 6;
  for (int round = 0; round < rounds && !tb.stop_requested(); ++round) {
    std::map<uint64_t, RawLine> old;
    for (uint64_t line : targets) old[line] = stored_raw(tb, line);

    // New data for every line, reset 0 to T_WL cycles after the first WR
    std::map<uint64_t, RawLine> fresh;
    for (int i = 0; i < 8; ++i) {
      const qz::LineData data = tb::random_line(tb.rng);
      tb.ref.ecc().encode_line(data, fresh[targets[i]]);
      tb.axi.write_line(i, targets[i], data);
    }
    uint64_t hit = qz::kNever;
    if (!tb.wait_for([&] { return (hit = written_target(tb, targets)) != qz::kNever; }, 4000, "a WR of a target line"))
      return;
    const uint64_t wr_cycle = tb.cycle - 1;
    const int delay = static_cast<int>(tb.rng() % static_cast<uint64_t>(write_latency + 1));
    tb.run(static_cast<uint64_t>(delay));
    tb.progress("%s: round %d, reset %d cycles after the WR of line 0x%llx in cycle %llu", name, round, delay + 1,
                static_cast<unsigned long long>(hit), static_cast<unsigned long long>(wr_cycle));
    tb.reset(4 + static_cast<int>(tb.rng() % 4), true);

    // Let the data cycles of the cut-off WRs pass
    qz::Ddr5Model& device = *tb.ddr[qz::map_line(tb.build, hit, tb.ref.bg_hash()).subch];
    if (!tb.wait_for([&] { return device.lost_writes().empty(); }, 64, "the data cycles of the lost WRs")) return;

    // Beats whose data never came hold neither the old nor the new line
    const RawLine now = stored_raw(tb, hit);
    const int first = delay == write_latency ? qz::kDdr5BeatsPerCycle : 0;
    int old_beats = 0;
    int new_beats = 0;
    for (int k = first; k < qz::kBeatsPerLine; ++k) {
      old_beats += now[k] == old[hit][k];
      new_beats += now[k] == fresh[hit][k];
    }
    tb.check(old_beats == 0 && new_beats == 0,
             "%s: line 0x%llx keeps %d old and %d new beats of the %d whose write data never came", name,
             static_cast<unsigned long long>(hit), old_beats, new_beats, qz::kBeatsPerLine - first);
    if (first) {
      bool first_half = true;
      for (int k = 0; k < first; ++k) first_half = first_half && now[k] == fresh[hit][k];
      tb.check(first_half, "%s: line 0x%llx lost the write data sent before the reset", name,
               static_cast<unsigned long long>(hit));
    }

    // Read the line, or merge a partial write over it
    if (!tb.start()) return;
    qz::LineData decoded;
    const bool broken = stored_verdict(tb, hit, &decoded) == qz::Ecc::Verdict::Uncorrectable;
    uncorrectable += broken;
    const size_t log_from = tb.log_records.size();
    const bool partial = round % 2 == 1;
    if (partial) {
      write_partial(tb, lines, 3, hit);
      tb.drain();
    }
    tb::ReadPtr read = read_line(tb, 2, hit);
    tb.drain();
    tb.wait_idle_status();
    if (!tb.wait_for([&] { return (tb.reg_read(tb::reg::kStatus) & tb::reg::kStatusIsolating) == 0; }, 20000,
                     "STATUS.ISOLATING to clear"))
      return;
    tb.collect_log();
    qz::LineData stored;
    const qz::Ecc::Verdict verdict = stored_verdict(tb, hit, &stored);
    const bool signature = verdict == qz::Ecc::Verdict::Clean && stored == qz::Ecc::poison_signature();
    const std::vector<tb::LogRecord> starts = records(tb, tb::reg::kLogIsoStart, hit, log_from);

    // A clean or corrected line is read back with its decoded bytes
    if (!broken) {
      tb.check(all_beats(read, qz::kOkay, 0) && verdict == qz::Ecc::Verdict::Clean && read_data(read) == stored &&
                   (partial || stored == decoded),
               "%s: line 0x%llx decoded from a lost write did not read back as stored", name,
               static_cast<unsigned long long>(hit));
    }

    // An uncorrectable line reads as poison. The first isolation of the line
    // finds it uncorrectable and no failing bit, so it stores the signature.
    // Only another isolation can keep the line's own from running.
    if (broken) {
      const std::vector<tb::LogRecord> results = records(tb, tb::reg::kLogIsoResult, hit, log_from);
      const bool others = !records(tb, tb::reg::kLogIsoStart, hit, log_from, false).empty();
      tb.check(all_beats(read, qz::kSlvErr, 1), "%s: an uncorrectable line read after a %s gave no poison", name,
               partial ? "partial write" : "reset");
      tb.check(!starts.empty() || (others && !partial), "%s: line 0x%llx returned poison but was never isolated",
               name, static_cast<unsigned long long>(hit));
      tb.check(starts.size() == results.size(), "%s: line 0x%llx has %zu isolation starts and %zu results", name,
               static_cast<unsigned long long>(hit), starts.size(), results.size());
      bool results_ok = true;
      for (size_t n = 0; n < results.size(); ++n)
        results_ok = results_ok && results[n].result == (n == 0 ? tb::reg::kIsoTransient : tb::reg::kIsoClean);
      tb.check(results_ok, "%s: isolation results of line 0x%llx are not transient and then clean", name,
               static_cast<unsigned long long>(hit));
      if (!starts.empty() || partial) {
        tb.check(signature, "%s: line 0x%llx is not stored as the poison signature after its isolation", name,
                 static_cast<unsigned long long>(hit));
        tb.check(!records(tb, tb::reg::kLogPoisonStored, hit, log_from).empty(),
                 "%s: no stored-poison record for line 0x%llx", name, static_cast<unsigned long long>(hit));
      } else {
        tb.check(verdict == qz::Ecc::Verdict::Uncorrectable || signature,
                 "%s: line 0x%llx no longer reads as poison without an isolation", name,
                 static_cast<unsigned long long>(hit));
      }
    }

    // A full write makes the line whole again
    write_full(tb, lines, 4, hit);
    tb.drain();
    tb::ReadPtr again = read_line(tb, 5, hit);
    tb.drain();
    tb.check(all_beats(again, qz::kOkay, 0), "%s: line 0x%llx read with an error after a full write", name,
             static_cast<unsigned long long>(hit));
    read_back(tb, lines);
    tb.wait_idle_status();
    tb.progress("%s: round %d done, line %s, isolated %zu times, %zu log records", name, round,
                broken ? "uncorrectable" : "decodable", starts.size(), tb.log_records.size());
  }
  tb.check(uncorrectable > 0, "%s: no line that a reset cut off read as uncorrectable in %d rounds", name, rounds);
}
