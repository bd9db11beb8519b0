// Reference model self-test: registers, log records, ADR bound, recovery rules

#include <cstdio>
#include <string>
#include <vector>

#include "adr_bound.h"
#include "ref_model.h"
#include "ref_regs.h"

using namespace qz;

namespace {

int g_passed = 0;
int g_failed = 0;

void check(bool condition, const std::string& name, const std::string& detail = "") {
  if (condition) {
    ++g_passed;
    std::printf("PASS %s\n", name.c_str());
  } else {
    ++g_failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// Register table and access rules
void test_registers() {
  std::printf("-- registers\n");
  for (const Build& build : {Build::large(), Build::small()}) {
    const std::string which = build.num_subch == 2 ? "large" : "small";
    RegModel regs(build);

    check(regs.read(0x000).data == 0x515A0001u, which + ": ID reset");
    check(regs.read(0x004).data == (build.num_subch == 2 ? 0x00064022u : 0x00062011u), which + ": BUILD reset");
    check(regs.read(0x0a4).data == 3 && find_register(0x0a4) && std::string(find_register(0x0a4)->name) == "T_PD",
          which + ": T_PD at 0x0A4 resets to 3");
    check(regs.read(0x0a0).data == 1248, which + ": T_REFI reset");
    check(regs.read(0x038).data == 0x009C4000u && regs.read(0x034).data == 4096, which + ": RH_WINDOW and RH_THRESHOLD");
    for (uint32_t offset : {0x180u, 0x184u, 0x188u, 0x18cu, 0x190u, 0x194u, 0x198u, 0x00cu, 0x0c4u, 0x0d0u}) {
      const RegExpect expect = regs.read(offset);
      check(!expect.slverr && expect.data == 0 && expect.known == 0xffffffffu,
            which + ": " + find_register(offset)->name + " reads 0 after reset");
    }

    // Unlisted addresses, read-only writes, reserved bits
    for (uint32_t offset : {0x0a8u, 0x0ccu, 0x19cu, 0x1fcu, 0x0b0u}) {
      check(regs.read(offset).slverr && regs.write(offset, 1).slverr,
            which + ": unlisted " + hex(offset) + " gets PSLVERR");
    }
    check(!regs.write(0x198, 0xffffffffu).slverr && regs.read(0x198).data == 0, which + ": RO write ignored");
    check(!regs.write(0x0a4, 0xffffffffu).slverr && regs.read(0x0a4).data == 0xff, which + ": T_PD keeps bits 7:0");
    check(!regs.write(0x020, 0xffffffffu).slverr && regs.read(0x020).data == 0xff1, which + ": REF reserved bits");

    // Locked while enabled
    regs.write(0x008, 1);
    check(regs.enabled(), which + ": CTRL.ENABLE");
    check(regs.write(0x0a4, 5).slverr && regs.read(0x0a4).data == 0xff, which + ": locked T_PD refuses writes");
    check(regs.write(0x100, 0x80001234u).slverr, which + ": locked RH_REMAP refuses writes");
    check(!regs.write(0x0c8, 0x7f).slverr && regs.read(0x0c8).data == 0x7f, which + ": INT_ENABLE writable");
    regs.write(0x008, 2);
    check(!regs.enabled() && regs.read(0x008).data == 2, which + ": START_MODE reads back");
    check(!regs.write(0x014, 0xfffffu).slverr && regs.read(0x014).data == 0xfffffu, which + ": CAPACITY reads back");
    check(!regs.write(0x100, 0xffffffffu).slverr && regs.read(0x100).data == 0x8000ffffu,
          which + ": RH_REMAP logical word fields");

    // DEV_MARK rules
    check(regs.write(0x0c0, 0x0000000du).slverr && regs.read(0x0c0).data == 0, which + ": DEV_MARK device 5 refused");
    check(!regs.write(0x0c0, 0x0b0a090cu).slverr, which + ": DEV_MARK devices 1 to 4");
    const uint32_t marks = build.num_ranks == 2 ? 0x0b0a090cu : 0x0000000cu;
    check(regs.read(0x0c0).data == marks, which + ": DEV_MARK bytes of unbuilt ranks read 0",
          hex(regs.read(0x0c0).data));
    if (build.num_ranks == 1)
      check(!regs.write(0x0c0, 0x0d0d0d0bu).slverr, which + ": device 5 in the bytes of unbuilt ranks is ignored");
    regs.hardware_active();
    const RegExpect status = regs.read(0x00c);
    check(status.known == ~(build.num_subch == 2 ? 0x000fff7fu : 0x0001117fu), which + ": STATUS reserved bits known");
  }
}

// Log record layout and what each record sets
void test_log() {
  std::printf("-- log records\n");
  LogRecord record;
  record.type = int(LogType::kIsolationResult);
  record.subch = 1;
  record.rank = 1;
  record.device = 4;
  record.beat = 15;
  record.syndrome = 0xa5;
  record.result = int(IsoResult::kSkipped);
  record.row = 0xbeef;
  record.bg = 6;
  record.bank = 2;
  record.col = 45;
  const uint32_t data0 = (7u) | (1u << 4) | (1u << 5) | (4u << 6) | (15u << 9) | (0xa5u << 13) | (5u << 21);
  const uint32_t data1 = 0xbeefu | (6u << 16) | (2u << 19) | (45u << 21);
  check(record.data0() == data0 && record.data1() == data1, "LOG_DATA0 and LOG_DATA1 layout",
        hex(record.data0()) + " " + hex(record.data1()));
  const LogRecord back = LogRecord::decode(data0, data1);
  check(back.data0() == data0 && back.data1() == data1 && back.result == 5 && back.type == 7, "record decodes");
  check(LogRecord::decode(12, 0).type == 12 && std::string(log_type_name(12)) == "row-hammer sweep",
        "type 12 is the row-hammer sweep");

  const uint32_t expected_bits[13] = {0, 1, 2, 2, 2, 0, 0, 0x20, 4, 0, 0, 2, 0x40};
  bool bits_ok = true;
  for (int type = 0; type <= 12; ++type) {
    LogRecord r;
    r.type = type;
    bits_ok = bits_ok && r.int_bits() == expected_bits[type];
  }
  check(bits_ok, "INT_STATUS bits of every record type");

  EventCounts counts;
  for (int i = 0; i < 3; ++i) {
    LogRecord r;
    r.type = int(LogType::kIsolationResult);
    r.subch = 1;
    r.result = i == 0 ? int(IsoResult::kHardBit) : int(IsoResult::kTransient);
    counts.add(r);
  }
  LogRecord sweep;
  sweep.type = int(LogType::kRowHammerSweep);
  sweep.subch = 1;
  counts.add(sweep);
  LogRecord corrected;
  corrected.type = int(LogType::kCorrected);
  corrected.rank = 1;
  counts.add(corrected);
  check(counts.iso_count(1) == 0x00010003u && counts.iso_count(0) == 0, "ISO_COUNT halves");
  check(counts.sweep_count() == 0x00010000u, "RH_SWEEP_COUNT of subchannel 1 in bits 31:16");
  check(counts.ce[1] == 1 && counts.ue[1] == 0, "CE_COUNT of subchannel 0 rank 1");
  check(saturating_add(0xffff, 1, 16) == 0xffff && saturating_add(0xfffe, 1, 16) == 0xffff, "16-bit saturation");
}

// ADR drain bound
void test_adr_bound() {
  std::printf("-- ADR drain bound\n");
  DmcSettings settings;
  AdrLoad load;
  load.sweeps = 0;
  const AdrBound base = adr_drain_bound(settings, load);
  base.print();
  uint64_t sum = 0;
  for (const AdrTerm& term : base.terms) sum += term.cycles;
  check(sum == base.total, "terms add up to the total");
  check(base.term("writes") == 64 * 29, "writes of a full queue at the reference timing");
  check(base.term("sweeps") == 0, "no sweep term when none runs");
  const uint64_t isolation = 7 + 29 + 3 * 31 + 22 + 18 + 6;
  check(base.term("isolations") == (5 + 64) * isolation, "five isolations and one per RMW read",
        std::to_string(base.term("isolations")));

  AdrLoad with_sweep = load;
  with_sweep.sweeps = 1;
  const uint64_t one_sweep = adr_drain_bound(settings, with_sweep).term("sweeps");
  check(one_sweep >= 1210000 && one_sweep <= 1220000, "a sweep takes about 1.21 million cycles at the reference timing",
        std::to_string(one_sweep));
  with_sweep.sweeps = -1;
  check(adr_drain_bound(settings, with_sweep).term("sweeps") == 64 * one_sweep, "worst case of 32 sweeps per rank");

  // Count T_RAS and T_RP of a sweep row as at least 3
  DmcSettings short_rows = settings;
  short_rows.t_ras = 1;
  short_rows.t_rp = 1;
  short_rows.t_rc = 2;
  with_sweep.sweeps = 1;
  const uint64_t usable = 1248 - 95 - 1;
  const uint64_t short_sweep = (65536ull * 6 * 1248 + usable - 1) / usable + 128;
  check(adr_drain_bound(short_rows, with_sweep).term("sweeps") == short_sweep,
        "a sweep row takes 6 cycles at T_RAS 1, T_RP 1 and T_RC 2",
        std::to_string(adr_drain_bound(short_rows, with_sweep).term("sweeps")));

  DmcSettings slower = settings;
  check(slower.set_register(0x080, 200) && slower.t_rfc == 200, "T_RFC set by offset");
  check(adr_drain_bound(slower, load).total > base.total, "a longer T_RFC lengthens the bound");
  DmcSettings off = settings;
  off.set_register(0x034, 0);
  check(adr_drain_bound(off, load).term("neighbor refreshes") == 0, "RH_THRESHOLD 0 drops the neighbor refreshes");
  DmcSettings same_bank = settings;
  same_bank.set_register(0x020, 0x441);
  check(same_bank.same_bank_refresh && adr_drain_bound(same_bank, load).term("refreshes") > 0, "same-bank refresh term");
  AdrLoad empty = load;
  empty.write_lines = 0;
  empty.isolations = 0;
  empty.queued_triggers = 0;
  check(adr_drain_bound(settings, empty).total < base.total, "an empty queue has a shorter bound");
}

// Recovery rules of the ECC sections
ReadTxn line_read(RefModel& ref, uint64_t line, uint64_t cycle) {
  ReadTxn txn;
  txn.id = 1;
  txn.addr = line * kLineBytes;
  txn.size = ref.build().data_bytes == 64 ? 6 : 5;
  txn.len = kLineBytes / ref.build().data_bytes - 1;
  txn.burst = Burst::Incr;
  ref.read_accepted(txn, cycle);
  return txn;
}

WriteTxn line_write(const LineData& data, uint64_t line, uint64_t strobes) {
  WriteTxn txn;
  txn.id = 2;
  txn.addr = line * kLineBytes;
  txn.len = 0;
  txn.size = 6;
  txn.burst = Burst::Incr;
  txn.wdata.push_back(std::vector<uint8_t>(data.begin(), data.end()));
  txn.wstrb.push_back(strobes);
  return txn;
}

std::string answer(RefModel& ref, uint64_t line, uint64_t cycle, const LineData& data, bool poison) {
  ReadTxn txn = line_read(ref, line, cycle);
  const std::string result = ref.check_read_beat(txn, 0, data.data(), poison ? kSlvErr : kOkay, poison ? 1 : 0);
  ref.read_done(txn);
  return result;
}

void test_recovery_rules() {
  std::printf("-- recovery rules\n");
  RefModel ref(Build::large());
  ref.set_recovery_rules(true);
  LineData data;
  for (int i = 0; i < kLineBytes; ++i) data[i] = static_cast<uint8_t>(17 * i + 3);
  LineData wrong = data;
  wrong[5] ^= 0x10;
  uint64_t cycle = 10;

  // A dead device (stuck byte) in an unmarked rank
  const uint64_t line = 0x1000;
  WriteTxn write = line_write(data, line, ~0ull);
  ref.write_accepted(write, cycle++);
  ref.write_acked(write, cycle++);
  const DramAddr dram = map_line(ref.build(), line, false);
  Fault dead;
  dead.kind = Fault::Kind::Stuck;
  dead.whole_rank = true;
  dead.subch = dram.subch;
  dead.rank = dram.rank;
  dead.bit_mask = 0xffull << 16;
  dead.value = 0;
  ref.add_fault(dead);
  const LineOutcome before = ref.expect_line(line);
  check(!before.poison && before.poison_allowed && before.data == data, "unmarked dead device: data or poison");
  check(answer(ref, line, cycle++, data, true).empty(), "poison accepted before the mark");
  check(answer(ref, line, cycle++, data, false).empty(), "true data accepted before the mark");
  check(!answer(ref, line, cycle++, wrong, false).empty(), "wrong data with OKAY refused before the mark");

  // A partial write while the device is unmarked is merged, not poisoned
  LineData update = data;
  update[0] = 0xee;
  WriteTxn partial = line_write(update, line, 1);
  ref.write_accepted(partial, cycle++);
  ref.write_acked(partial, cycle++);
  LineData merged = data;
  merged[0] = 0xee;
  const LineOutcome after_partial = ref.expect_line(line);
  check(after_partial.data == merged && after_partial.poison_allowed, "partial write merged over the true bytes");

  // After the mark only the true data with OKAY
  ref.set_device_mark(dram.subch, dram.rank, 2);
  const LineOutcome marked = ref.expect_line(line);
  check(!marked.poison && !marked.poison_allowed && marked.data == merged, "marked rank: true data only");
  check(!answer(ref, line, cycle++, merged, true).empty(), "poison refused after the mark");
  check(answer(ref, line, cycle++, merged, false).empty(), "true data accepted after the mark");

  // A stored double-bit flip cannot be marked, so its line may be stored poisoned
  RefModel flips(Build::large());
  flips.set_recovery_rules(true);
  const uint64_t other = 0x2002;
  WriteTxn full = line_write(data, other, ~0ull);
  flips.write_accepted(full, 1);
  flips.write_acked(full, 2);
  Fault flip;
  flip.kind = Fault::Kind::Flip;
  flip.line = other;
  flip.beat_mask = 1u << 3;
  flip.bit_mask = 0x3ull << 8;
  flips.add_fault(flip);
  const DramAddr other_dram = map_line(flips.build(), other, false);
  flips.set_device_mark(other_dram.subch, other_dram.rank, 1);
  check(flips.expect_line(other).poison_allowed, "stored flip may leave the line poisoned after a later mark");
  WriteTxn over = line_write(update, other, 1);
  flips.write_accepted(over, 3);
  flips.write_acked(over, 4);
  flips.clear_faults();
  check(flips.expect_line(other).poison_allowed, "partial write over it may be stored poisoned");
  WriteTxn replace = line_write(data, other, ~0ull);
  flips.write_accepted(replace, 5);
  flips.write_acked(replace, 6);
  check(!flips.expect_line(other).poison_allowed, "a full write replaces it");

  // Every beat of a line carries one verdict (small build, two beats)
  RefModel small(Build::small());
  small.set_recovery_rules(true);
  Fault small_dead = dead;
  small_dead.subch = 0;
  small_dead.rank = 0;
  small_dead.value = small_dead.bit_mask;
  small.add_fault(small_dead);
  ReadTxn txn = line_read(small, 0x40, 1);
  const std::string first = small.check_read_beat(txn, 0, data.data(), kSlvErr, 1);
  const std::string second = small.check_read_beat(txn, 1, data.data() + 32, kOkay, 0);
  check(first.empty() && !second.empty(), "an OKAY beat after a poison beat of one line is refused", second);

  // Without the rules the single-retry verdict stands
  RefModel plain(Build::large());
  Fault ones = dead;
  ones.value = ones.bit_mask;
  plain.add_fault(ones);
  check(plain.expect_line(line).poison && !plain.expect_line(line).poison_allowed, "rules off: poison after retry");
}

// Lines left undefined by a reset, and older contents that a reset uncovers
void test_undefined_lines() {
  std::printf("-- undefined lines\n");
  RefModel ref(Build::large());
  LineData data;
  for (int i = 0; i < kLineBytes; ++i) data[i] = static_cast<uint8_t>(41 * i + 7);
  LineData other = data;
  other[9] ^= 0x44;
  const uint64_t line = 0x4008;

  // A WR whose data a reset cut off
  WriteTxn first = line_write(data, line, ~0ull);
  ref.write_accepted(first, 1);
  ref.write_acked(first, 2);
  ref.after_reset();
  ref.line_undefined(line);
  const LineOutcome lost = ref.expect_line(line);
  check(lost.undefined && lost.poison_allowed && !lost.poison && lost.known == 0,
        "a lost write leaves the line undefined");
  check(answer(ref, line, 3, other, true).empty() && answer(ref, line, 4, other, false).empty(),
        "an undefined line reads as poison or any data");

  // A full write that the next reset may have lost in its queue
  ref.settled();
  WriteTxn queued = line_write(data, line, ~0ull);
  ref.write_accepted(queued, 5);
  ref.write_acked(queued, 6);
  check(!ref.expect_line(line).poison_allowed, "a queued full write reads back as data");
  ref.after_reset();
  check(ref.expect_line(line).poison_allowed, "a reset that may have lost the full write uncovers the undefined line");

  // A settled full write survives the next reset
  WriteTxn stored = line_write(data, line, ~0ull);
  ref.write_accepted(stored, 7);
  ref.write_acked(stored, 8);
  ref.settled();
  ref.after_reset();
  const LineOutcome kept = ref.expect_line(line);
  check(!kept.poison_allowed && !kept.undefined && kept.known == ~0ull && kept.data == data,
        "a settled full write replaces the undefined line");

  // A line left holding an isolation pattern reads as any data once its rank is marked
  RefModel marked(Build::large());
  marked.set_recovery_rules(true);
  WriteTxn before = line_write(data, line, ~0ull);
  marked.write_accepted(before, 1);
  marked.write_acked(before, 2);
  marked.settled();
  marked.after_reset();
  marked.line_undefined(line);
  const DramAddr dram = map_line(marked.build(), line, false);
  marked.set_device_mark(dram.subch, dram.rank, 3);
  LineData pattern{};
  const LineOutcome cut = marked.expect_line(line);
  check(cut.undefined && cut.poison_allowed && cut.known == 0, "a line whose isolation a reset stopped is undefined");
  check(answer(marked, line, 3, pattern, false).empty() && answer(marked, line, 4, pattern, true).empty(),
        "the pattern line reads as data or poison after a mark");
  LineData update = data;
  update[1] = 0x5c;
  WriteTxn partial = line_write(update, line, 2);
  marked.write_accepted(partial, 5);
  marked.write_acked(partial, 6);
  const LineOutcome merged = marked.expect_line(line);
  check(merged.undefined && merged.known == 2 && merged.data[1] == 0x5c,
        "a partial write over the pattern line keeps only its own bytes known");
}

// Reads of one host read under the re-read rule, and flips cleared by an isolation
void test_recovery_reads() {
  std::printf("-- recovery reads\n");
  RefModel ref(Build::large());
  LineData data;
  for (int i = 0; i < kLineBytes; ++i) data[i] = static_cast<uint8_t>(29 * i + 1);
  const uint64_t line = 0x3004;
  WriteTxn write = line_write(data, line, ~0ull);
  ref.write_accepted(write, 1);
  ref.write_acked(write, 2);

  const RecoveryReads clean = ref.recovery_reads(line);
  check(clean.reads() == 1 && clean.isolations == 0 && clean.corrected_host == 0, "clean line: one read");

  // One flip: read, isolation (its read and two pattern read-backs), one re-read
  Fault flip;
  flip.kind = Fault::Kind::Flip;
  flip.line = line;
  flip.beat_mask = 1u << 6;
  flip.bit_mask = 1ull << 19;
  ref.add_fault(flip);
  const RecoveryReads one = ref.recovery_reads(line);
  check(one.host == 2 && one.isolation == 3 && one.isolations == 1 && one.corrected_host == 1 &&
            one.corrected_isolation == 1 && !one.poison,
        "one flip: 2 host reads, 3 isolation reads, 1 provisional correction",
        std::to_string(one.host) + " " + std::to_string(one.isolation) + " " + std::to_string(one.corrected_host));

  // A marked rank releases the correction at once
  const DramAddr dram = map_line(ref.build(), line, false);
  check(line_of(ref.build(), dram, false) == line && line_of(Build::small(), map_line(Build::small(), 0x1234, true), true) == 0x1234,
        "line_of inverts map_line");
  ref.set_device_mark(dram.subch, dram.rank, 2);
  const RecoveryReads marked = ref.recovery_reads(line);
  check(marked.reads() == 1 && marked.isolations == 0 && marked.corrected_host == 1, "marked rank: one read");
  ref.set_device_mark(dram.subch, dram.rank, -1);

  // Two flips: read and retry, poison, and the isolation that stores poison
  Fault second = flip;
  second.beat_mask = 1u << 11;
  second.bit_mask = 1ull << 3;
  ref.add_fault(second);
  const RecoveryReads two = ref.recovery_reads(line);
  check(two.host == 2 && two.isolation == 3 && two.poison, "two flips: retry, poison and one isolation");
  check(ref.expect_line(line).poison, "two flips: poison expected");

  // A transient result clears the flips, a device-marked result keeps them
  ref.isolation_ended(line, 3);
  check(ref.expect_line(line).poison, "device-marked result keeps the flips");
  ref.isolation_ended(line, 1);
  const LineOutcome repaired = ref.expect_line(line);
  check(!repaired.corrected && repaired.poison, "transient result after an uncorrectable read stores poison");
  WriteTxn again = line_write(data, line, ~0ull);
  ref.write_accepted(again, 3);
  ref.write_acked(again, 4);
  ref.add_fault(flip);
  ref.isolation_ended(line, 1);
  ref.add_fault(second);
  const LineOutcome reflipped = ref.expect_line(line);
  check(reflipped.corrected && !reflipped.poison && reflipped.data == data, "a repaired line flipped again is one flip");
}

// Classification of the pattern test by failing devices and bits
void test_pattern_classes() {
  std::printf("-- pattern classes\n");
  RefModel ref(Build::large());
  ref.set_recovery_rules(true);
  LineData data;
  for (int i = 0; i < kLineBytes; ++i) data[i] = static_cast<uint8_t>(11 * i + 7);
  std::array<uint64_t, kBeatsPerLine> raw;
  ref.ecc().encode_line(data, raw);

  // One stuck data bit opposite to its value: a corrected line, isolated on every read
  const uint64_t line = 0x4008;
  WriteTxn write = line_write(data, line, ~0ull);
  ref.write_accepted(write, 1);
  ref.write_acked(write, 2);
  Fault cell;
  cell.kind = Fault::Kind::Stuck;
  cell.line = line;
  cell.beat_mask = 1u << 4;
  cell.bit_mask = 1ull << 13;
  cell.value = (raw[4] & cell.bit_mask) ^ cell.bit_mask;
  ref.add_fault(cell);
  const RecoveryReads hard = ref.recovery_reads(line);
  check(hard.host == 2 && hard.isolation == 3 && hard.isolations == 1 && hard.corrected_host == 2 && !hard.poison,
        "one stuck bit: isolated, then released verified",
        std::to_string(hard.host) + " " + std::to_string(hard.isolation) + " " + std::to_string(hard.corrected_host));
  const LineOutcome held = ref.expect_line(line);
  check(held.data == data && !held.poison && !held.poison_allowed, "one stuck bit: true data only");

  // A stuck check bit and a stored flip: uncorrectable, and the hard fault stores poison
  const uint64_t other = 0x400a;
  WriteTxn second = line_write(data, other, ~0ull);
  ref.write_accepted(second, 3);
  ref.write_acked(second, 4);
  Fault check_bit = cell;
  check_bit.line = other;
  check_bit.beat_mask = 1u << 2;
  check_bit.bit_mask = 1ull << 35;
  check_bit.value = (raw[2] & check_bit.bit_mask) ^ check_bit.bit_mask;
  ref.add_fault(check_bit);
  Fault flip;
  flip.kind = Fault::Kind::Flip;
  flip.line = other;
  flip.beat_mask = 1u << 9;
  flip.bit_mask = 1ull << 1;
  ref.add_fault(flip);
  const RecoveryReads mixed = ref.recovery_reads(other);
  check(mixed.host == 2 && mixed.isolations == 1 && mixed.poison, "stuck bit and flip: poison, one isolation");
  check(ref.expect_line(other).poison_allowed, "stuck bit and flip: the isolation may store poison");

  // A partial write whose RMW read meets them may be stored poisoned
  RefModel merge(Build::large());
  merge.set_recovery_rules(true);
  WriteTxn base = line_write(data, other, ~0ull);
  merge.write_accepted(base, 1);
  merge.write_acked(base, 2);
  merge.add_fault(check_bit);
  merge.add_fault(flip);
  LineData update = data;
  update[0] ^= 0xff;
  WriteTxn partial = line_write(update, other, 1);
  merge.write_accepted(partial, 3);
  merge.write_acked(partial, 4);
  merge.clear_faults();
  check(merge.expect_line(other).poison_allowed, "partial write over a stuck bit and a flip may be stored poisoned");

  ref.isolation_ended(other, 2);
  check(ref.expect_line(other).poison, "hard single-bit result after an uncorrectable read stores poison");

  // A second device failing makes a corrected line poisonable
  const DramAddr dram = map_line(ref.build(), line, false);
  Fault dead;
  dead.kind = Fault::Kind::Stuck;
  dead.whole_rank = true;
  dead.subch = dram.subch;
  dead.rank = dram.rank;
  dead.bit_mask = 0xffull << 24;
  dead.value = 0;
  ref.add_fault(dead);
  check(ref.expect_line(line).poison_allowed, "stuck bit and a dead device: the isolation may store poison");

  // A device dies with an error that aliases to a bit of another device. Its
  // isolation marks it and stores the signature, so the read may be poison.
  RefModel alias(Build::large());
  alias.set_recovery_rules(true);
  const uint64_t sparse = 0x400c;
  LineData zeros{};
  int target = -1;
  uint8_t error = 0;
  for (int bit = 0; bit < 8 && !error; ++bit)
    for (int e = 1; e < 256; ++e) {
      uint8_t syndrome = 0;
      for (int j = 0; j < 8; ++j)
        if ((e >> j) & 1) syndrome ^= alias.ecc().column(16 + j);
      if (__builtin_popcount(e) >= 3 && syndrome == alias.ecc().column(bit)) {
        target = bit;
        error = static_cast<uint8_t>(e);
        break;
      }
    }
  check(error != 0, "an error byte of device 2 aliases to a bit of device 0");
  zeros[4 * 6 + 2] = error;
  WriteTxn sparse_write = line_write(zeros, sparse, ~0ull);
  alias.write_accepted(sparse_write, 1);
  alias.write_acked(sparse_write, 2);
  const LineOutcome healthy = alias.expect_line(sparse);
  check(!healthy.poison_allowed && !healthy.corrected, "the sparse line reads clean before the device dies");
  const DramAddr sparse_dram = map_line(alias.build(), sparse, false);
  Fault zero;
  zero.kind = Fault::Kind::Stuck;
  zero.whole_rank = true;
  zero.subch = sparse_dram.subch;
  zero.rank = sparse_dram.rank;
  zero.bit_mask = 0xffull << 16;
  zero.value = 0;
  alias.add_fault(zero);
  const LineOutcome aliased = alias.expect_line(sparse);
  check(aliased.corrected && aliased.poison_allowed && !aliased.poison && aliased.data == zeros,
        "a dead device aliasing to bit " + std::to_string(target) + ": written data or poison");
  LineData moved = zeros;
  moved[4 * 6 + 2] = 0;
  moved[4 * 6] ^= static_cast<uint8_t>(1u << target);
  check(!answer(alias, sparse, 3, moved, false).empty(), "the aliased correction with OKAY is refused");
  check(answer(alias, sparse, 4, zeros, true).empty(), "poison accepted for the aliased line");
}

}  // namespace

int main() {
  test_registers();
  test_log();
  test_adr_bound();
  test_recovery_rules();
  test_recovery_reads();
  test_pattern_classes();
  test_undefined_lines();
  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
