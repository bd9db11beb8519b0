// Quezon-DMC reference model

#include "ref_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "qz_ecc_cols.inc"

namespace qz {

namespace {

uint64_t full_mask() { return ~0ull; }

std::string hex_bytes(const uint8_t* bytes, int first, int last) {
  std::string text;
  char buffer[4];
  for (int i = last; i >= first; --i) {
    std::snprintf(buffer, sizeof buffer, "%02x", bytes[i]);
    text += buffer;
  }
  return text;
}

// Line whose history is printed, from QZ_WATCH_LINE, for debugging a mismatch
uint64_t watched_line() {
  static const uint64_t line = [] {
    const char* text = std::getenv("QZ_WATCH_LINE");
    return text ? std::strtoull(text, nullptr, 0) : ~0ull;
  }();
  return line;
}

}  // namespace

// Address map

DramAddr map_line(const Build& build, uint64_t line, bool bg_hash) {
  DramAddr dram;
  if (build.num_subch == 2) {
    dram.subch = line & 1;
    dram.bg = (line >> 1) & 7;
    dram.bank = (line >> 4) & 3;
    dram.col = (line >> 6) & 63;
    dram.rank = (line >> 12) & 1;
    dram.row = (line >> 13) & 0xffff;
  } else {
    dram.bg = line & 7;
    dram.bank = (line >> 3) & 3;
    dram.col = (line >> 5) & 63;
    dram.row = (line >> 11) & 0xffff;
  }
  if (bg_hash) dram.bg ^= dram.row & 7;
  return dram;
}

uint64_t line_of(const Build& build, const DramAddr& dram, bool bg_hash) {
  const uint64_t bg = static_cast<uint64_t>(bg_hash ? dram.bg ^ (dram.row & 7) : dram.bg);
  const uint64_t row = static_cast<uint64_t>(dram.row);
  const uint64_t bank = static_cast<uint64_t>(dram.bank);
  const uint64_t col = static_cast<uint64_t>(dram.col);
  if (build.num_subch == 2)
    return static_cast<uint64_t>(dram.subch) | (bg << 1) | (bank << 4) | (col << 6) |
           (static_cast<uint64_t>(dram.rank) << 12) | (row << 13);
  return bg | (bank << 3) | (col << 5) | (row << 11);
}

// Burst address arithmetic

std::vector<BeatLanes> burst_beats(uint64_t addr, int len, int size, Burst burst, int data_bytes) {
  std::vector<BeatLanes> beats;
  const uint64_t bytes = 1ull << size;
  const uint64_t total = bytes * (len + 1);
  const uint64_t aligned = addr & ~(bytes - 1);
  const uint64_t wrap_low = addr & ~(total - 1);
  for (int n = 0; n <= len; ++n) {
    uint64_t beat_addr = addr;
    if (burst == Burst::Incr && n > 0) beat_addr = aligned + n * bytes;
    if (burst == Burst::Wrap) {
      beat_addr = addr + n * bytes;
      if (beat_addr >= wrap_low + total) beat_addr -= total;
    }
    const uint64_t beat_aligned = beat_addr & ~(bytes - 1);
    BeatLanes lanes;
    lanes.addr = beat_addr;
    lanes.first_lane = beat_addr & (data_bytes - 1);
    lanes.last_lane = (beat_aligned & (data_bytes - 1)) + bytes - 1;
    beats.push_back(lanes);
  }
  return beats;
}

bool burst_legal(uint64_t addr, int len, int size, Burst burst, int data_bytes) {
  const uint64_t bytes = 1ull << size;
  if (bytes > static_cast<uint64_t>(data_bytes) || len < 0 || len > 255) return false;
  if (addr >> 40) return false;
  if (burst == Burst::Fixed) return len <= 15;
  if (burst == Burst::Wrap) {
    if (len != 1 && len != 3 && len != 7 && len != 15) return false;
    return (addr & (bytes - 1)) == 0;
  }
  const uint64_t aligned = addr & ~(bytes - 1);
  const uint64_t last = aligned + bytes * (len + 1) - 1;
  return (addr >> 12) == (last >> 12) && (last >> 40) == 0;
}

// ECC

Ecc::Ecc() {
  for (int bit = 0; bit < kBeatBits; ++bit) columns_[bit] = kEccColumns[bit];
  single_bit_.fill(-1);
  for (int bit = 0; bit < kBeatBits; ++bit) single_bit_[columns_[bit]] = bit;

  // Invert each device block by its full table of 256 syndromes
  for (int device = 0; device < kDevices; ++device) {
    std::array<int, 256> error_of;
    error_of.fill(-1);
    for (int error = 0; error < 256; ++error) {
      uint8_t syndrome = 0;
      for (int j = 0; j < 8; ++j)
        if ((error >> j) & 1) syndrome ^= columns_[8 * device + j];
      error_of[syndrome] = error;
    }
    for (int j = 0; j < 8; ++j) inverse_[device][j] = static_cast<uint8_t>(error_of[1 << j] < 0 ? 0 : error_of[1 << j]);
  }
}

uint8_t Ecc::check_bits(uint32_t data) const {
  uint8_t check = 0;
  for (int bit = 0; bit < 32; ++bit)
    if ((data >> bit) & 1) check ^= columns_[bit];
  return check;
}

uint8_t Ecc::syndrome(uint64_t beat) const {
  uint8_t syndrome = 0;
  for (int bit = 0; bit < kBeatBits; ++bit)
    if ((beat >> bit) & 1) syndrome ^= columns_[bit];
  return syndrome;
}

uint64_t Ecc::encode_beat(uint32_t data) const { return data | (static_cast<uint64_t>(check_bits(data)) << 32); }

Ecc::Beat Ecc::decode_beat(uint64_t& beat, int mark) const {
  const uint8_t syn = syndrome(beat);
  if (syn == 0) return Beat::Clean;
  if (mark >= 0) {
    // The inverse maps each unit syndrome to its error byte, so the error is their XOR
    uint8_t error = 0;
    for (int j = 0; j < 8; ++j)
      if ((syn >> j) & 1) error ^= inverse_[mark][j];
    beat ^= static_cast<uint64_t>(error) << (8 * mark);
    return Beat::Single;
  }
  const int bit = single_bit_[syn];
  if (bit < 0) return Beat::Uncorrectable;
  beat ^= 1ull << bit;
  return Beat::Single;
}

void Ecc::encode_line(const LineData& data, std::array<uint64_t, kBeatsPerLine>& raw) const {
  for (int k = 0; k < kBeatsPerLine; ++k) {
    uint32_t word = 0;
    for (int b = 0; b < 4; ++b) word |= static_cast<uint32_t>(data[4 * k + b]) << (8 * b);
    raw[k] = encode_beat(word);
  }
}

Ecc::Verdict Ecc::decode_line(const std::array<uint64_t, kBeatsPerLine>& raw, int mark, LineData& data) const {
  int singles = 0;
  bool uncorrectable = false;
  for (int k = 0; k < kBeatsPerLine; ++k) {
    uint64_t beat = raw[k];
    const Beat result = decode_beat(beat, mark);
    if (result == Beat::Single) ++singles;
    if (result == Beat::Uncorrectable) uncorrectable = true;
    for (int b = 0; b < 4; ++b) data[4 * k + b] = static_cast<uint8_t>(beat >> (8 * b));
  }
  if (mark >= 0) return singles ? Verdict::Corrected : Verdict::Clean;
  if (uncorrectable || singles > 1) return Verdict::Uncorrectable;
  return singles ? Verdict::Corrected : Verdict::Clean;
}

int Ecc::minimum_distance_at_least_4() const {
  // Distance 4 needs nonzero distinct columns and no column equal to the sum of two others
  for (int i = 0; i < kBeatBits; ++i) {
    if (columns_[i] == 0) return 0;
    for (int j = i + 1; j < kBeatBits; ++j) {
      if (columns_[i] == columns_[j]) return 0;
      const uint8_t sum = columns_[i] ^ columns_[j];
      for (int k = 0; k < kBeatBits; ++k)
        if (k != i && k != j && columns_[k] == sum) return 0;
    }
  }
  return 1;
}

bool Ecc::device_blocks_invertible() const {
  for (int device = 0; device < kDevices; ++device) {
    std::array<bool, 256> seen{};
    for (int error = 0; error < 256; ++error) {
      uint8_t syndrome = 0;
      for (int j = 0; j < 8; ++j)
        if ((error >> j) & 1) syndrome ^= columns_[8 * device + j];
      if (seen[syndrome]) return false;
      seen[syndrome] = true;
    }
  }
  return true;
}

const LineData& Ecc::poison_signature() {
  static const LineData signature = [] {
    LineData data{};
    for (int k = 0; k < kBeatsPerLine; ++k) {
      const uint32_t word = static_cast<uint32_t>(0x9E3779B9ull * (k + 1));
      for (int b = 0; b < 4; ++b) data[4 * k + b] = static_cast<uint8_t>(word >> (8 * b));
    }
    return data;
  }();
  return signature;
}

// Model settings

RefModel::RefModel(const Build& build) : build_(build) { set_capacity_mib(build.max_capacity_mib()); }

void RefModel::set_capacity_mib(uint64_t mib) {
  capacity_bytes_ = std::min(mib, build_.max_capacity_mib()) << 20;
}

void RefModel::set_device_mark(int subch, int rank, int device) { marks_[2 * subch + rank] = device; }

int RefModel::mark_of(uint64_t line) const {
  const DramAddr dram = map_line(build_, line, bg_hash_);
  return marks_[2 * dram.subch + dram.rank];
}

void RefModel::add_fault(const Fault& fault) {
  if (fault.kind == Fault::Kind::Flip) {
    // Flips live in the stored line, so they belong to its newest version
    History& hist = history(fault.line);
    Version& version = hist.versions.back();
    if (version.flips.empty()) version.flips.assign(kBeatsPerLine, 0);
    for (int k = 0; k < kBeatsPerLine; ++k)
      if ((fault.beat_mask >> k) & 1) version.flips[k] ^= fault.bit_mask;
    return;
  }
  faults_.push_back(fault);
}

void RefModel::clear_faults() {
  faults_.clear();
  for (auto& entry : lines_)
    for (auto& version : entry.second.versions) version.flips.clear();
}

void RefModel::after_reset() {
  for (auto& entry : lines_) {
    History& hist = entry.second;
    Version kept = hist.versions.back();
    // Writes after the last idle point may or may not have reached DRAM
    if (kept.serial > settled_serial_) {
      kept.known = 0;
      kept.flips.clear();

      // Keep poison allowed while an older poisoned or undefined line may still be stored
      size_t first = 0;
      for (size_t i = 0; i < hist.versions.size(); ++i)
        if (hist.versions[i].serial <= settled_serial_) first = i;
      bool open = hist.open_until > settled_serial_;
      for (size_t i = first; i < hist.versions.size(); ++i) open = open || reads_open(hist.versions[i]);
      kept.undefined = kept.undefined || open;
    }
    kept.acked_cycle = 0;
    kept.writer = nullptr;
    hist.versions.clear();
    hist.versions.push_back(kept);
    hist.readers = 0;
    hist.open_until = 0;
  }
}

void RefModel::line_undefined(uint64_t line) {
  if (line_decerr(line)) return;
  Version& stored = history(line).versions.back();
  stored.undefined = true;
  stored.known = 0;
  stored.poison = false;
  stored.flips.clear();
}

bool RefModel::line_persistent(uint64_t line) const {
  const uint64_t page = (line * kLineBytes) >> 12;
  return persist_base_ <= page && page < persist_limit_;
}

// Line history

RefModel::History& RefModel::history(uint64_t line) {
  auto found = lines_.find(line);
  if (found != lines_.end()) return found->second;
  History& hist = lines_[line];
  Version initial;
  initial.serial = 0;
  initial.data.fill(0);
  initial.known = unwritten_zero_ ? full_mask() : 0;
  initial.poison = false;
  initial.acked_cycle = 0;
  initial.writer = nullptr;
  hist.versions.push_back(initial);
  return hist;
}

void RefModel::prune(uint64_t line, History& hist) {
  (void)line;
  if (hist.readers) return;
  while (hist.versions.size() > 1 && hist.versions[1].acked_cycle != kNever) {
    if (reads_open(hist.versions[0])) hist.open_until = std::max(hist.open_until, hist.versions[1].serial);
    hist.versions.pop_front();
  }
}

bool RefModel::reads_open(const Version& version) { return version.poison || version.may_poison || version.undefined; }

void RefModel::apply_faults(uint64_t line, const Version& version, std::array<uint64_t, kBeatsPerLine>& raw,
                            bool with_transient) const {
  const DramAddr dram = map_line(build_, line, bg_hash_);
  if (!version.flips.empty())
    for (int k = 0; k < kBeatsPerLine; ++k) raw[k] ^= version.flips[k];
  for (const Fault& fault : faults_) {
    const bool hit = fault.whole_rank ? (fault.subch == dram.subch && fault.rank == dram.rank) : fault.line == line;
    if (!hit) continue;
    for (int k = 0; k < kBeatsPerLine; ++k) {
      if (!((fault.beat_mask >> k) & 1)) continue;
      if (fault.kind == Fault::Kind::Stuck) raw[k] = (raw[k] & ~fault.bit_mask) | (fault.value & fault.bit_mask);
      if (fault.kind == Fault::Kind::Transient && with_transient) raw[k] ^= fault.bit_mask;
    }
  }
}

// Failing bits of the pattern test per beat. A stuck bit fails one of the
// two patterns, a stored flip is overwritten.
std::array<uint64_t, kBeatsPerLine> RefModel::failing_bits(uint64_t line) const {
  const DramAddr dram = map_line(build_, line, bg_hash_);
  std::array<uint64_t, kBeatsPerLine> failing{};
  for (const Fault& fault : faults_) {
    if (fault.kind != Fault::Kind::Stuck) continue;
    const bool hit = fault.whole_rank ? (fault.subch == dram.subch && fault.rank == dram.rank) : fault.line == line;
    if (!hit) continue;
    for (int k = 0; k < kBeatsPerLine; ++k)
      if ((fault.beat_mask >> k) & 1) failing[k] |= fault.bit_mask;
  }
  return failing;
}

void RefModel::pattern_failures(uint64_t line, unsigned& devices, int& bits) const {
  const std::array<uint64_t, kBeatsPerLine> failing = failing_bits(line);
  devices = 0;
  bits = 0;
  for (int k = 0; k < kBeatsPerLine; ++k) {
    bits += __builtin_popcountll(failing[k]);
    for (int device = 0; device < kDevices; ++device)
      if ((failing[k] >> (8 * device)) & 0xff) devices |= 1u << device;
  }
}

// Beat and bit of the single-bit correction of a line under normal decoding,
// as beat * 64 + bit, or -1 when no beat has a single-bit error
int RefModel::corrected_bit(const std::array<uint64_t, kBeatsPerLine>& raw) const {
  for (int k = 0; k < kBeatsPerLine; ++k) {
    const uint8_t syndrome = ecc_.syndrome(raw[k]);
    if (syndrome == 0) continue;
    for (int bit = 0; bit < kBeatBits; ++bit)
      if (ecc_.column(bit) == syndrome) return 64 * k + bit;
    return -1;
  }
  return -1;
}

// An isolation of the line writes the poison signature when its pattern test
// finds two or more failing devices, after an uncorrectable read when it finds
// no failing bit or exactly one, and when the device it marks can explain the
// corrected bit of another device
bool RefModel::isolation_may_poison(uint64_t line, const Version& version) const {
  std::array<uint64_t, kBeatsPerLine> raw;
  ecc_.encode_line(version.data, raw);
  apply_faults(line, version, raw, false);
  LineData data;
  const Ecc::Verdict verdict = ecc_.decode_line(raw, -1, data);
  if (verdict == Ecc::Verdict::Clean) return false;

  unsigned failing = 0;
  int bits = 0;
  pattern_failures(line, failing, bits);
  const int devices = __builtin_popcount(failing);
  if (devices >= 2 || (bits <= 1 && verdict == Ecc::Verdict::Uncorrectable)) return true;

  // Try every error within the failing bits of the marked device in the corrected beat
  if (devices != 1 || bits < 2 || verdict != Ecc::Verdict::Corrected) return false;
  const int device = __builtin_ctz(failing);
  const int corrected = corrected_bit(raw);
  if (corrected < 0 || (corrected % 64) / 8 == device) return false;
  const int beat = corrected / 64;
  const uint8_t lanes = static_cast<uint8_t>(failing_bits(line)[beat] >> (8 * device));
  for (unsigned error = lanes; error != 0; error = (error - 1) & lanes) {
    uint8_t syndrome = 0;
    for (int j = 0; j < 8; ++j)
      if ((error >> j) & 1) syndrome ^= ecc_.column(8 * device + j);
    if (syndrome == ecc_.column(corrected % 64)) return true;
  }
  return false;
}

LineOutcome RefModel::recovery_outcome(uint64_t line, const Version& version) {
  LineOutcome result;
  result.serial = version.serial;
  result.known = version.known;
  std::array<uint64_t, kBeatsPerLine> raw;
  ecc_.encode_line(version.data, raw);
  std::array<uint64_t, kBeatsPerLine> first = raw;
  apply_faults(line, version, first, true);
  const int mark = mark_of(line);
  const bool may_poison = version.may_poison || isolation_may_poison(line, version);

  // A marked rank is erasure-decoded and has no detection left
  if (mark >= 0) {
    result.corrected = ecc_.decode_line(first, mark, result.data) == Ecc::Verdict::Corrected;
    result.poison = result.data == Ecc::poison_signature();
    result.poison_allowed = may_poison;
    return result;
  }

  // Without a mark only the true data is released, after the retry or the isolation
  LineData decoded;
  Ecc::Verdict verdict = ecc_.decode_line(first, -1, decoded);
  if (verdict == Ecc::Verdict::Uncorrectable) {
    std::array<uint64_t, kBeatsPerLine> second = raw;
    apply_faults(line, version, second, false);
    verdict = ecc_.decode_line(second, -1, decoded);
    result.poison_allowed = verdict == Ecc::Verdict::Uncorrectable;
  }
  result.corrected = verdict == Ecc::Verdict::Corrected;
  result.data = version.data;
  result.poison = version.data == Ecc::poison_signature();
  result.poison_allowed = result.poison_allowed || may_poison;
  return result;
}

LineOutcome RefModel::outcome(uint64_t line, const Version& version, bool consume) {
  LineOutcome result;
  if (recovery_rules_) {
    result = recovery_outcome(line, version);
  } else {
    result.serial = version.serial;
    result.known = version.known;
    std::array<uint64_t, kBeatsPerLine> raw;
    ecc_.encode_line(version.data, raw);
    std::array<uint64_t, kBeatsPerLine> first = raw;
    apply_faults(line, version, first, true);
    const int mark = mark_of(line);
    Ecc::Verdict verdict = ecc_.decode_line(first, mark, result.data);

    // Retry once when the first read is uncorrectable
    if (verdict == Ecc::Verdict::Uncorrectable) {
      std::array<uint64_t, kBeatsPerLine> second = raw;
      apply_faults(line, version, second, false);
      verdict = ecc_.decode_line(second, mark, result.data);
    }
    result.corrected = verdict == Ecc::Verdict::Corrected;
    result.poison = verdict == Ecc::Verdict::Uncorrectable || result.data == Ecc::poison_signature();
  }
  if (consume) {
    faults_.erase(std::remove_if(faults_.begin(), faults_.end(),
                                 [&](const Fault& fault) {
                                   return fault.kind == Fault::Kind::Transient && !fault.whole_rank &&
                                          fault.line == line;
                                 }),
                  faults_.end());
  }

  // A lost write's bytes decode to anything, poison included
  if (version.undefined) {
    result.undefined = true;
    result.poison = false;
    result.poison_allowed = true;
    result.corrected = false;
    result.known = version.known;
  }

  // Faults on bytes nobody wrote leave the outcome open
  if (result.known != full_mask()) {
    bool touched = !version.flips.empty();
    const DramAddr dram = map_line(build_, line, bg_hash_);
    for (const Fault& fault : faults_)
      if (fault.whole_rank ? (fault.subch == dram.subch && fault.rank == dram.rank) : fault.line == line)
        touched = true;
    if (touched) {
      result.known = 0;
      result.poison = false;
      result.poison_allowed = result.poison_allowed || recovery_rules_;
    }
  }
  return result;
}

LineOutcome RefModel::expect_line(uint64_t line) {
  LineOutcome result;
  if (line_decerr(line)) {
    result.decerr = true;
    return result;
  }
  History& hist = history(line);
  const Version* newest = &hist.versions.front();
  for (const Version& version : hist.versions)
    if (version.acked_cycle != kNever) newest = &version;
  return outcome(line, *newest, false);
}

// Recovery of one host read

RecoveryReads RefModel::recovery_reads(uint64_t line) const {
  RecoveryReads cost;
  if (line_decerr(line)) return cost;
  auto found = lines_.find(line);
  Version stored{};
  if (found == lines_.end()) {
    stored.data.fill(0);
  } else {
    for (const Version& version : found->second.versions)
      if (version.acked_cycle != kNever) stored = version;
  }
  std::array<uint64_t, kBeatsPerLine> raw;
  ecc_.encode_line(stored.data, raw);
  std::array<uint64_t, kBeatsPerLine> held = raw;
  apply_faults(line, stored, held, false);
  std::array<uint64_t, kBeatsPerLine> first = raw;
  apply_faults(line, stored, first, true);

  // Failing devices and bits of the pattern test, from the stuck faults
  unsigned failing = 0;
  int failing_count = 0;
  pattern_failures(line, failing, failing_count);
  int hard_found = -1;
  if (failing_count == 1) {
    const std::array<uint64_t, kBeatsPerLine> bits = failing_bits(line);
    for (int k = 0; k < kBeatsPerLine; ++k)
      if (bits[k]) hard_found = 64 * k + __builtin_ctzll(bits[k]);
  }

  int mark = mark_of(line);
  bool verified = false;
  int hard_bit = -1;
  LineData data;
  for (int pass = 0; pass < 4; ++pass) {
    // First read, and the retry of an uncorrectable one
    ++cost.host;
    const std::array<uint64_t, kBeatsPerLine>& seen = pass == 0 ? first : held;
    Ecc::Verdict verdict = ecc_.decode_line(seen, mark, data);
    int corrected = verdict == Ecc::Verdict::Corrected && mark < 0 ? corrected_bit(seen) : -1;
    if (verdict == Ecc::Verdict::Uncorrectable) {
      ++cost.host;
      verdict = ecc_.decode_line(held, mark, data);
      corrected = verdict == Ecc::Verdict::Corrected && mark < 0 ? corrected_bit(held) : -1;
    }
    if (verdict == Ecc::Verdict::Clean) break;
    if (verdict == Ecc::Verdict::Corrected) {
      ++cost.corrected_host;
      if (mark >= 0 || (verified && hard_bit >= 0 && corrected == hard_bit)) break;
    }
    verified = false;
    hard_bit = -1;

    // The isolation reads the line, and runs the pattern test unless it is clean
    ++cost.isolations;
    ++cost.isolation;
    LineData saved_data;
    const Ecc::Verdict step2 = ecc_.decode_line(held, -1, saved_data);
    if (step2 == Ecc::Verdict::Corrected) ++cost.corrected_isolation;
    if (verdict == Ecc::Verdict::Uncorrectable) cost.poison = true;
    if (step2 == Ecc::Verdict::Clean) {
      verified = true;
      continue;
    }
    cost.isolation += 2;

    // Write-back of the classified line. A mark writes the raw line back, a
    // hard single-bit fault writes the corrected data as a transient does.
    const int devices = __builtin_popcount(failing);
    hard_bit = hard_found;
    std::array<uint64_t, kBeatsPerLine> written = raw;
    if (devices == 1 && failing_count >= 2) {
      mark = __builtin_ctz(failing);
      written = held;
    } else if (devices >= 2 || step2 == Ecc::Verdict::Uncorrectable) {
      ecc_.encode_line(Ecc::poison_signature(), written);
    }
    held = written;
    Version bare{};
    apply_faults(line, bare, held, false);
    if (verdict == Ecc::Verdict::Uncorrectable) break;
    verified = true;
  }
  return cost;
}

void RefModel::isolation_ended(uint64_t line, int result) {
  // Results of LOG_DATA0 that write the line back from data
  constexpr int kTransient = 1;
  constexpr int kHardBit = 2;
  constexpr int kSeveralDevices = 4;
  if (result != kTransient && result != kHardBit && result != kSeveralDevices) return;
  auto found = lines_.find(line);
  if (found == lines_.end()) return;

  // The stored line is the newest acknowledged version. An uncorrectable
  // step-2 read or several failing devices store the poison signature.
  Version* stored = nullptr;
  for (Version& version : found->second.versions)
    if (version.acked_cycle != kNever) stored = &version;
  if (stored) {
    std::array<uint64_t, kBeatsPerLine> raw;
    ecc_.encode_line(stored->data, raw);
    apply_faults(line, *stored, raw, false);
    LineData data;
    if (result == kSeveralDevices ||
        (!stored->undefined && ecc_.decode_line(raw, -1, data) == Ecc::Verdict::Uncorrectable)) {
      stored->data = Ecc::poison_signature();
      stored->known = full_mask();
      stored->poison = true;
      stored->undefined = false;
    }
  }
  for (Version& version : found->second.versions) version.flips.clear();
}

// Writes

std::vector<RefModel::LineWrite> RefModel::merge_write(const WriteTxn& txn) const {
  std::vector<LineWrite> lines;
  const auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst, build_.data_bytes);
  const uint64_t bus_mask = ~static_cast<uint64_t>(build_.data_bytes - 1);
  for (size_t n = 0; n < beats.size(); ++n) {
    const uint64_t bus_base = beats[n].addr & bus_mask;
    const uint64_t line = beats[n].addr / kLineBytes;
    if (lines.empty() || lines.back().line != line) {
      auto found = std::find_if(lines.begin(), lines.end(), [&](const LineWrite& w) { return w.line == line; });
      if (found == lines.end()) {
        LineWrite fresh;
        fresh.line = line;
        fresh.mask = 0;
        fresh.data.fill(0);
        lines.push_back(fresh);
      } else {
        // A WRAP burst can come back to its first line; keep that line in one place
        LineWrite moved = *found;
        lines.erase(found);
        lines.push_back(moved);
      }
    }
    LineWrite& target = lines.back();
    for (int lane = beats[n].first_lane; lane <= beats[n].last_lane; ++lane) {
      if (!((txn.wstrb[n] >> lane) & 1)) continue;
      const uint64_t byte_addr = bus_base + lane;
      const int offset = byte_addr % kLineBytes;
      target.data[offset] = txn.wdata[n][lane];
      target.mask |= 1ull << offset;
      if (line == watched_line() && txn.b_cycle == kNever)
        std::printf("watch   beat %zu byte %d = %02x\n", n, offset, txn.wdata[n][lane]);
    }
  }
  return lines;
}

bool RefModel::write_decerr(uint64_t addr, int len, int size, Burst burst) const {
  if (addr >= capacity_bytes_) return true;
  for (const auto& beat : burst_beats(addr, len, size, burst, build_.data_bytes))
    if (line_decerr(beat.addr / kLineBytes)) return true;
  return false;
}

void RefModel::write_accepted(WriteTxn& txn, uint64_t cycle) {
  txn.aw_cycle = cycle;
  if (txn.fence) {
    txn.expected_resp = kOkay;
    return;
  }
  if (write_decerr(txn.addr, txn.len, txn.size, txn.burst)) {
    txn.expected_resp = kDecErr;
    return;
  }
  txn.expected_resp = kOkay;
  const auto writes = merge_write(txn);
  txn.lines = static_cast<int>(writes.size());
  for (const LineWrite& write : writes) {
    if (line_persistent(write.line)) {
      txn.persistent = true;
      ++persistent_lines_;
    }
    if (write.mask == 0) continue;
    History& hist = history(write.line);
    const Version& base = hist.versions.back();
    Version next;
    next.serial = next_serial_++;
    next.acked_cycle = kNever;
    next.writer = &txn;
    if (write.mask == full_mask()) {
      next.data = write.data;
      next.known = full_mask();
    } else {
      // A partial write merges over the old line as its RMW read would decode it
      LineOutcome old = outcome(write.line, base, false);
      LineData merged = base.data;
      uint64_t known = base.known;
      bool stored_error = !base.flips.empty();
      for (const Fault& fault : faults_)
        if (fault.kind != Fault::Kind::Transient) stored_error = true;

      // An RMW read of a stored-poisoned line keeps the line poisoned. A
      // partial write that merges into a queued write of the signature would
      // not, which no test does.
      if (!stored_error && old.known == full_mask() && old.poison) {
        next.data = Ecc::poison_signature();
        next.known = full_mask();
        next.poison = true;
        hist.versions.push_back(next);
        continue;
      }
      if (stored_error && old.known == full_mask()) {
        merged = old.data;
        if (old.poison) {
          next.data = Ecc::poison_signature();
          next.known = full_mask();
          next.poison = true;
          hist.versions.push_back(next);
          continue;
        }
      }
      for (int i = 0; i < kLineBytes; ++i)
        if ((write.mask >> i) & 1) merged[i] = write.data[i];
      next.data = merged;
      next.known = known | write.mask;
      next.undefined = base.undefined;

      // The RMW read may meet an isolation that cannot mark a single device
      if (recovery_rules_)
        next.may_poison = base.may_poison || (stored_error && isolation_may_poison(write.line, base));
    }
    next.poison = next.data == Ecc::poison_signature();
    if (write.line == watched_line())
      std::printf("watch %llu write serial %llu id %d addr 0x%llx len %d size %d burst %d mask 0x%016llx data %s\n",
                  static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(next.serial), txn.id,
                  static_cast<unsigned long long>(txn.addr), txn.len, txn.size, static_cast<int>(txn.burst),
                  static_cast<unsigned long long>(write.mask), hex_bytes(next.data.data(), 0, kLineBytes - 1).c_str());
    hist.versions.push_back(next);
  }
}

void RefModel::write_acked(WriteTxn& txn, uint64_t cycle) {
  txn.b_cycle = cycle;
  if (txn.fence || txn.expected_resp != kOkay) return;
  for (const LineWrite& write : merge_write(txn)) {
    auto found = lines_.find(write.line);
    if (found == lines_.end()) continue;
    for (Version& version : found->second.versions)
      if (version.writer == &txn) {
        if (write.line == watched_line())
          std::printf("watch %llu acked serial %llu\n", static_cast<unsigned long long>(cycle),
                      static_cast<unsigned long long>(version.serial));
        version.acked_cycle = cycle;
        version.writer = nullptr;
      }
    prune(write.line, found->second);
  }
}

// Reads

void RefModel::read_accepted(ReadTxn& txn, uint64_t cycle) {
  txn.ar_cycle = cycle;
  txn.beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst, build_.data_bytes);
  txn.group.clear();
  txn.groups.clear();
  txn.decerr = txn.addr >= capacity_bytes_;
  for (const auto& beat : txn.beats)
    if (line_decerr(beat.addr / kLineBytes)) txn.decerr = true;
  for (size_t n = 0; n < txn.beats.size(); ++n) {
    const uint64_t line = txn.beats[n].addr / kLineBytes;
    const bool fresh = txn.groups.empty() || txn.burst == Burst::Fixed || txn.groups.back().line != line;
    if (fresh) {
      ReadTxn::Group group;
      group.line = line;
      if (!txn.decerr) {
        History& hist = history(line);
        for (const Version& version : hist.versions)
          if (version.acked_cycle != kNever && version.acked_cycle <= cycle) group.base_serial = version.serial;
        ++hist.readers;
        if (line == watched_line())
          std::printf("watch %llu read id %d addr 0x%llx len %d size %d burst %d base serial %llu\n",
                      static_cast<unsigned long long>(cycle), txn.id, static_cast<unsigned long long>(txn.addr),
                      txn.len, txn.size, static_cast<int>(txn.burst),
                      static_cast<unsigned long long>(group.base_serial));
      }
      txn.groups.push_back(group);
    }
    txn.group.push_back(static_cast<int>(txn.groups.size()) - 1);
  }
  txn.rdata.assign(txn.beats.size(), {});
  txn.rresp.assign(txn.beats.size(), -1);
  txn.ruser.assign(txn.beats.size(), -1);
}

std::string RefModel::check_read_beat(ReadTxn& txn, int beat, const uint8_t* rdata, int resp, int ruser) {
  char text[512];
  const BeatLanes& lanes = txn.beats[beat];
  txn.rdata[beat].assign(rdata, rdata + build_.data_bytes);
  txn.rresp[beat] = resp;
  txn.ruser[beat] = ruser;

  if (txn.decerr) {
    for (int lane = lanes.first_lane; lane <= lanes.last_lane; ++lane)
      if (rdata[lane]) {
        std::snprintf(text, sizeof text, "DECERR beat %d carries data in lane %d", beat, lane);
        return text;
      }
    if (resp != kDecErr || ruser != 0) {
      std::snprintf(text, sizeof text, "beat %d: expected DECERR ruser 0, seen resp %d ruser %d", beat, resp, ruser);
      return text;
    }
    return "";
  }

  ReadTxn::Group& group = txn.groups[txn.group[beat]];
  if (!group.started) {
    group.started = true;
    History& hist = history(group.line);
    for (const Version& version : hist.versions)
      if (version.serial >= group.base_serial) group.options.push_back(outcome(group.line, version, false));
    outcome(group.line, hist.versions.back(), true);
    for (const LineOutcome& option : group.options) {
      if (option.corrected) ++corrected_reads_;
      if (option.poison) ++poisoned_reads_;
      break;
    }
  }

  const uint64_t bus_base = lanes.addr & ~static_cast<uint64_t>(build_.data_bytes - 1);
  // Keep the versions whose verdict matches the beat
  const bool poisoned = resp == kSlvErr && ruser == 1;
  const bool okay = resp == kOkay && ruser == 0;
  // Every beat of a line carries the same verdict
  if ((poisoned || okay) && group.poisoned >= 0 && group.poisoned != static_cast<int>(poisoned)) {
    std::snprintf(text, sizeof text, "read id %d addr 0x%llx beat %d line 0x%llx: %s beat in a line whose earlier beats were %s",
                  txn.id, static_cast<unsigned long long>(txn.addr), beat, static_cast<unsigned long long>(group.line),
                  poisoned ? "poison" : "OKAY", group.poisoned ? "poison" : "OKAY");
    return text;
  }
  if (poisoned || okay) group.poisoned = poisoned ? 1 : 0;
  std::vector<LineOutcome> kept;
  for (const LineOutcome& option : group.options)
    if (option.poison ? poisoned : (okay || (option.poison_allowed && poisoned))) kept.push_back(option);

  // Each byte of a clean beat must come from one of those versions. A read that
  // meets an unacknowledged write may hold some of its bytes and not others.
  if (okay && !kept.empty()) {
    for (int lane = lanes.first_lane; lane <= lanes.last_lane; ++lane) {
      const int offset = (bus_base + lane) % kLineBytes;
      bool byte_ok = false;
      for (const LineOutcome& option : kept)
        if (!((option.known >> offset) & 1) || option.data[offset] == rdata[lane]) byte_ok = true;
      if (!byte_ok) {
        kept.clear();
        break;
      }
    }
  }
  if (kept.empty()) {
    const LineOutcome& want = group.options.back();
    const int first = static_cast<int>((bus_base + lanes.first_lane) % kLineBytes);
    const int last = static_cast<int>((bus_base + lanes.last_lane) % kLineBytes);
    std::snprintf(text, sizeof text,
                  "read id %d addr 0x%llx beat %d line 0x%llx: expected %s data %s (%zu versions allowed), "
                  "seen resp %d ruser %d data %s",
                  txn.id, static_cast<unsigned long long>(txn.addr), beat,
                  static_cast<unsigned long long>(group.line), want.poison ? "SLVERR poison" : "OKAY",
                  want.poison ? "-" : hex_bytes(want.data.data(), first, last).c_str(), group.options.size(), resp,
                  ruser, hex_bytes(rdata, lanes.first_lane, lanes.last_lane).c_str());
    return text;
  }
  group.options = kept;
  return "";
}

void RefModel::read_done(ReadTxn& txn) {
  txn.done = true;
  if (txn.decerr) return;
  for (const auto& group : txn.groups) {
    auto found = lines_.find(group.line);
    if (found == lines_.end()) continue;
    --found->second.readers;
    prune(group.line, found->second);
  }
}

}  // namespace qz
