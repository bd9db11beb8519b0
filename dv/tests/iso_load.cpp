// Isolations under a load of corrected reads

#include <string>

#include "adr_bound.h"
#include "fault_watch.h"
#include "test_util.h"

using namespace tests;

namespace {

// Cycles of one isolation at the reference timing, as the ADR drain bound counts it
uint64_t isolation_cycles() {
  qz::DmcSettings settings;
  qz::AdrLoad load;
  load.write_lines = 0;
  load.rmw_lines = 0;
  load.queued_triggers = 0;
  load.table_entries = 0;
  load.sweeps = 0;
  load.isolations = 1;
  load.power_down = false;
  return qz::adr_drain_bound(settings, load).term("isolations");
}

// Stored bit of a line under the device, beat and bit, check byte included
bool stored_bit(const tb::Tb& tb, const qz::LineData& data, int device, int beat, int bit) {
  std::array<uint64_t, qz::kBeatsPerLine> raw;
  tb.ref.ecc().encode_line(data, raw);
  return (raw[beat] >> (8 * device + bit)) & 1;
}

// Data byte of weight two, whose error gives an even syndrome that no single bit explains
uint8_t weight_two_byte(std::mt19937_64& rng) {
  const int low = static_cast<int>(rng() % 8);
  const int high = (low + 1 + static_cast<int>(rng() % 7)) % 8;
  return static_cast<uint8_t>((1u << low) | (1u << high));
}

}  // namespace

// Ten host IDs keep reading lines with stuck cells, whose corrected reads
// request an isolation each, while the lines of a failing device are read
// every 500 cycles. The failing device must be marked and its lines must then
// return their data.
TB_TEST(iso_dead_device_load) {
  if (!tb.start()) return;
  tb.mirror_faults = false;
  tb::FaultWatch watch(tb);
  const bool two_ranks = tb.build.num_ranks == 2;
  const int subch = static_cast<int>(tb.rng() % tb.build.num_subch);
  const int stuck_rank = 0;
  const int dead_rank = tb.build.num_ranks - 1;
  const int device = two_ranks ? static_cast<int>(tb.rng() % 5) : static_cast<int>(tb.rng() % 4);

  // Write the lines that get a stuck cell
  const int stuck_count = 6 + static_cast<int>(tb.rng() % 4);
  std::vector<uint64_t> stuck_lines;
  std::vector<qz::LineData> stuck_data;
  for (int i = 0; i < stuck_count; ++i) {
    stuck_lines.push_back(line_at(tb, subch, stuck_rank, i % 8, (i / 2) % 4, 0x220 + i, 3 * i + 1));
    stuck_data.push_back(tb::random_line(tb.rng));
    tb.axi.write_line(0, stuck_lines.back(), stuck_data.back());
  }

  // Write the lines of the failing device. With one rank only these lines
  // fail, and their bytes of weight two make a stuck-at-0 byte uncorrectable
  // in every beat.
  std::vector<uint64_t> dead_lines;
  for (int i = 0; i < 4; ++i) {
    dead_lines.push_back(line_at(tb, subch, dead_rank, (i + 3) % 8, (i + 1) % 4, 0x260 + i, 5 * i + 2));
    qz::LineData data = tb::random_line(tb.rng);
    if (!two_ranks)
      for (int k = 0; k < qz::kBeatsPerLine; ++k) data[4 * k + device] = weight_two_byte(tb.rng);
    tb.axi.write_line(0, dead_lines.back(), data);
  }
  tb.drain();
  tb.wait_idle_status();

  // Stick one cell of each line at the opposite of its stored bit
  for (int i = 0; i < stuck_count; ++i) {
    const int cell_device = two_ranks ? static_cast<int>(tb.rng() % 5) : device;
    const int beat = static_cast<int>(tb.rng() % 16);
    const int bit = static_cast<int>(tb.rng() % 8);
    const bool value = !stored_bit(tb, stuck_data[i], cell_device, beat, bit);
    tb.stuck_cell(stuck_lines[i], cell_device, beat, static_cast<uint8_t>(1u << bit), value);
  }
  tb.progress("subchannel %d: %d lines with a stuck cell in rank %d, device %d fails in rank %d", subch, stuck_count,
              stuck_rank, device, dead_rank);

  // Keep one read outstanding on each of ten IDs
  const int loaders = 10;
  std::vector<tb::ReadPtr> loads(loaders);
  std::vector<tb::ReadPtr> finished;
  bool loading = true;
  tb.on_tick = [&] {
    for (int id = 0; id < loaders; ++id) {
      if (loads[id] && !loads[id]->done) continue;
      if (loads[id]) finished.push_back(loads[id]);
      loads[id] = loading ? read_line(tb, id, stuck_lines[tb.rng() % stuck_lines.size()]) : nullptr;
    }
  };
  tb.run(2000);

  // Let the device fail
  if (two_ranks) {
    tb.dead_device(subch, dead_rank, device, qz::DeadMode::kRandom);
  } else {
    for (uint64_t line : dead_lines)
      for (int k = 0; k < qz::kBeatsPerLine; ++k) tb.stuck_cell(line, device, k, 0xff, false);
  }
  watch.failing(subch, dead_rank, device);

  // Read a failing line every 500 cycles until four reads follow the mark
  const uint64_t per_isolation = isolation_cycles();
  const uint64_t bound = 6 * per_isolation + 1000;
  const uint64_t give_up = 12000;
  std::vector<tb::ReadPtr> dead_reads;
  uint64_t first_ar = qz::kNever;
  uint64_t mark_cycle = qz::kNever;
  uint64_t next_read = tb.cycle;
  int after_mark = 0;
  while (!tb.stop_requested() && after_mark < 4) {
    if (tb.cycle >= next_read) {
      dead_reads.push_back(read_line(tb, 12, dead_lines[dead_reads.size() % dead_lines.size()]));
      next_read = tb.cycle + 500;
      if (mark_cycle != qz::kNever) ++after_mark;
    }
    if (first_ar == qz::kNever && dead_reads.front()->ar_cycle != qz::kNever) first_ar = dead_reads.front()->ar_cycle;
    tb.run(64);
    watch.poll();
    if (mark_cycle == qz::kNever && watch.marked(subch, dead_rank)) mark_cycle = tb.cycle;
    if (mark_cycle == qz::kNever && first_ar != qz::kNever && tb.cycle > first_ar + give_up) break;
  }
  const size_t dead_poisoned =
      std::count_if(dead_reads.begin(), dead_reads.end(), [](const tb::ReadPtr& read) { return read_poisoned(read); });
  const uint32_t iso_count = tb.reg_read(tb::reg::iso_count(subch));
  const std::string mark_text = mark_cycle == qz::kNever ? "never" : "at cycle " + std::to_string(mark_cycle);
  tb.progress("first failing-line read accepted at cycle %llu, mark seen %s, bound %llu cycles "
              "(6 isolations of %llu cycles and 1000)",
              static_cast<unsigned long long>(first_ar), mark_text.c_str(), static_cast<unsigned long long>(bound),
              static_cast<unsigned long long>(per_isolation));
  tb.progress("%zu failing-line reads issued, %zu of the finished ones poisoned, %zu loader reads done, "
              "ISO_COUNT 0x%08x",
              dead_reads.size(), dead_poisoned, finished.size(), iso_count);
  tb.check(mark_cycle != qz::kNever, "device %d of subchannel %d rank %d not marked within %llu cycles of the first read",
           device, subch, dead_rank, static_cast<unsigned long long>(give_up));
  tb.check(mark_cycle == qz::kNever || mark_cycle <= first_ar + bound,
           "device %d marked %llu cycles after the first read of a failing line, bound %llu", device,
           static_cast<unsigned long long>(mark_cycle - first_ar), static_cast<unsigned long long>(bound));

  // Stop the load and let every read end
  loading = false;
  if (!tb.drain(60000)) return;
  tb.on_tick = nullptr;
  if (mark_cycle != qz::kNever) watch.check_marked(subch, dead_rank);

  // Check the failing-line reads accepted after the mark
  int late = 0;
  for (const tb::ReadPtr& read : dead_reads) {
    if (mark_cycle == qz::kNever || read->ar_cycle < mark_cycle) continue;
    ++late;
    tb.check(read_okay(read), "read of failing line 0x%llx accepted at cycle %llu after the mark did not return OKAY",
             static_cast<unsigned long long>(read->addr / qz::kLineBytes),
             static_cast<unsigned long long>(read->ar_cycle));
  }
  tb.check(mark_cycle == qz::kNever || late >= 4, "%d failing-line reads after the mark, expected 4", late);

  // Check that every stuck-line read ended with its data
  int stuck_bad = 0;
  for (const tb::ReadPtr& read : finished)
    if (!read_okay(read) && ++stuck_bad <= 5)
      tb.error("read of stuck line 0x%llx accepted at cycle %llu did not return OKAY",
               static_cast<unsigned long long>(read->addr / qz::kLineBytes),
               static_cast<unsigned long long>(read->ar_cycle));
  tb.check(stuck_bad == 0, "%d of %zu stuck-line reads did not return OKAY", stuck_bad, finished.size());

  // Read the failing lines once more
  std::vector<tb::ReadPtr> last;
  for (uint64_t line : dead_lines) last.push_back(read_line(tb, 13, line));
  tb.drain();
  for (const tb::ReadPtr& read : last)
    tb.check(mark_cycle == qz::kNever || read_okay(read), "final read of failing line 0x%llx did not return OKAY",
             static_cast<unsigned long long>(read->addr / qz::kLineBytes));
}

// ISO_COUNT read back to back while the isolations of a line with a stuck cell
// and of a flipped line run. Both halves step in the same cycle, so the hard
// half never runs ahead of the isolation-end half.
TB_TEST(iso_count_steps) {
  if (!tb.start()) return;
  no_backpressure(tb);
  const int subch = 0;
  const uint64_t stuck = line_at(tb, subch, 0, 2, 1, 0x1a0, 12);
  const uint64_t flipped = line_at(tb, subch, 0, 6, 3, 0x1a4, 40);
  const qz::LineData data = tb::random_line(tb.rng);
  tb.axi.write_line(0, stuck, data);
  tb.axi.write_line(0, flipped, tb::random_line(tb.rng));
  tb.drain();
  tb.wait_idle_status();

  // Stick a data cell of device 2 at the opposite of its value
  const int beat = static_cast<int>(tb.rng() % 16);
  const int bit = static_cast<int>(tb.rng() % 8);
  const bool value = !((data[4 * beat + 2] >> bit) & 1);
  tb.stuck_cell(stuck, 2, beat, static_cast<uint8_t>(1u << bit), value);
  tb.progress("line 0x%llx: device 2 beat %d bit %d stuck at %d", static_cast<unsigned long long>(stuck), beat, bit,
              value);

  // Read the stuck line (hard single-bit fault) and the flipped line (transient) in turn
  const bool rounds[] = {true, false, true, true, false, true};
  const uint32_t before = tb.reg_read(tb::reg::iso_count(subch));
  uint32_t want_all = 0;
  uint32_t want_hard = 0;
  uint64_t samples = 0;
  int bad = 0;
  for (size_t round = 0; round < sizeof rounds / sizeof rounds[0] && !tb.stop_requested(); ++round) {
    const bool hard = rounds[round];
    if (!hard) tb.flip_stored(flipped, 3, static_cast<int>(tb.rng() % 16), static_cast<uint8_t>(1u << (tb.rng() % 8)));
    const tb::ReadPtr read = read_line(tb, 1, hard ? stuck : flipped);
    ++want_all;
    if (hard) ++want_hard;

    // Sample until the isolation has counted and the read has ended
    const uint64_t start = tb.cycle;
    uint32_t all = 0;
    uint32_t hard_count = 0;
    uint64_t round_samples = 0;
    while (!tb.stop_requested()) {
      const uint32_t now = tb.reg_read(tb::reg::iso_count(subch));
      all = ((now & 0xffff) - (before & 0xffff)) & 0xffff;
      hard_count = ((now >> 16) - (before >> 16)) & 0xffff;
      ++round_samples;
      if (hard_count > all && ++bad <= 5)
        tb.error("round %zu: ISO_COUNT 0x%08x at cycle %llu counts %u hard faults in %u isolations", round, now,
                 static_cast<unsigned long long>(tb.cycle), hard_count, all);

      // Check the round's own step: one isolation, a hard fault with it or none
      const uint32_t step_all = all - (want_all - 1);
      const uint32_t step_hard = hard_count - (want_hard - (hard ? 1 : 0));
      if ((step_all > 1 || step_hard != (hard ? step_all : 0)) && ++bad <= 5)
        tb.error("round %zu: ISO_COUNT 0x%08x at cycle %llu steps by %u isolations and %u hard faults in a %s round",
                 round, now, static_cast<unsigned long long>(tb.cycle), step_all, step_hard,
                 hard ? "hard-fault" : "transient");
      if (read->done && all >= want_all) break;
      if (tb.cycle - start > 20000) {
        tb.error("round %zu: ISO_COUNT 0x%08x, %u isolations counted after 20000 cycles, expected %u", round, now, all,
                 want_all);
        break;
      }
    }
    samples += round_samples;
    tb.progress("round %zu (%s): %llu samples over %llu cycles, ISO_COUNT grew by %u isolations and %u hard faults",
                round, hard ? "stuck cell" : "flipped bit", static_cast<unsigned long long>(round_samples),
                static_cast<unsigned long long>(tb.cycle - start), all, hard_count);
    tb.check(read_okay(read), "round %zu: the read did not return OKAY", round);
    tb.collect_log();
  }

  // Check that both halves agree at the end
  tb.run(500);
  const uint32_t after = tb.reg_read(tb::reg::iso_count(subch));
  const uint32_t all = ((after & 0xffff) - (before & 0xffff)) & 0xffff;
  const uint32_t hard = ((after >> 16) - (before >> 16)) & 0xffff;
  tb.progress("ISO_COUNT 0x%08x after 0x%08x, %llu samples", after, before, static_cast<unsigned long long>(samples));
  tb.check(all == want_all && hard == want_hard, "ISO_COUNT grew by %u isolations and %u hard faults, expected %u and %u",
           all, hard, want_all, want_hard);
  tb.check(bad == 0, "%d ISO_COUNT samples off the steps of the isolations", bad);
}
