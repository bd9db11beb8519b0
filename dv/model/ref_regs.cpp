// Register and log reference

#include "ref_regs.h"

#include <cstdio>

namespace qz {

namespace {

constexpr uint32_t kAll = 0xffffffffu;
constexpr uint32_t kCapacity = 0x014;
constexpr uint32_t kDevMark = 0x0c0;
constexpr uint32_t kWords = 0x200 / 4;

std::vector<RegSpec> build_table() {
  std::vector<RegSpec> table = {
      {0x000, "ID", RegAccess::kRO, 0x515A0001u, 0x515A0001u, kAll, kAll, false},
      {0x004, "BUILD", RegAccess::kRO, 0x00064022u, 0x00062011u, 0x00ffffffu, 0x00ffffffu, false},
      {0x008, "CTRL", RegAccess::kRW, 0, 0, 0x3, 0x3, false},
      {0x00c, "STATUS", RegAccess::kRO, 0, 0, 0x000fff7fu, 0x0001117fu, true},
      {0x010, "MAP", RegAccess::kRWLocked, 0, 0, 0x1, 0x1, false},
      {0x014, "CAPACITY", RegAccess::kRWLocked, 32768, 8192, 0x000fffffu, 0x000fffffu, false},
      {0x018, "PERSIST_BASE", RegAccess::kRWLocked, 0, 0, 0x0fffffffu, 0x0fffffffu, false},
      {0x01c, "PERSIST_LIMIT", RegAccess::kRWLocked, 0, 0, 0x0fffffffu, 0x0fffffffu, false},
      {0x020, "REF", RegAccess::kRWLocked, 0x440, 0x440, 0x00000ff1u, 0x00000ff1u, false},
      {0x024, "SCHED_WM", RegAccess::kRWLocked, 0x1030, 0x1030, 0x00007f7fu, 0x00007f7fu, false},
      {0x028, "SCHED_CAP", RegAccess::kRWLocked, 0x04000100u, 0x04000100u, kAll, kAll, false},
      {0x02c, "PD_IDLE", RegAccess::kRWLocked, 0, 0, 0xffff, 0xffff, false},
      {0x030, "SCRUB_INTERVAL", RegAccess::kRWLocked, 0, 0, kAll, kAll, false},
      {0x034, "RH_THRESHOLD", RegAccess::kRWLocked, 4096, 4096, 0xffff, 0xffff, false},
      {0x038, "RH_WINDOW", RegAccess::kRWLocked, 0x009C4000u, 0x009C4000u, kAll, kAll, false},
      {0x03c, "PERSIST_COUNT", RegAccess::kRO, 0, 0, kAll, kAll, true},
  };

  // Timing registers in address order, then T_REFI and T_PD
  static const char* const kTimingNames[] = {
      "T_RCD",   "T_RP",    "T_RAS",   "T_RC",   "T_RTP",      "T_WR",     "T_RRD_S", "T_RRD_L",
      "T_FAW",   "T_CCD_S", "T_CCD_L", "T_CCD_L_WR", "T_WTR_S", "T_WTR_L", "T_RTW",   "T_RTRS",
      "T_RFC",   "T_RFCSB", "T_REFSBRD", "T_XP", "T_XS",       "T_CKSRE",  "T_CPDED", "T_WL"};
  static const uint32_t kTimingReset[] = {5, 6, 11, 16, 4, 18, 2, 2, 8, 2, 2, 8, 8, 11, 3, 3, 95, 42, 10, 3, 98, 5, 2, 5};
  for (uint32_t i = 0; i < 24; ++i)
    table.push_back({0x040 + 4 * i, kTimingNames[i], RegAccess::kRWLocked, kTimingReset[i], kTimingReset[i], 0xff,
                     0xff, false});
  table.push_back({0x0a0, "T_REFI", RegAccess::kRWLocked, 1248, 1248, 0xffff, 0xffff, false});
  table.push_back({0x0a4, "T_PD", RegAccess::kRWLocked, 3, 3, 0xff, 0xff, false});

  table.push_back({0x0c0, "DEV_MARK", RegAccess::kRW, 0, 0, 0x0f0f0f0fu, 0x0000000fu, false});
  table.push_back({0x0c4, "INT_STATUS", RegAccess::kRW1C, 0, 0, 0x7f, 0x7f, true});
  table.push_back({0x0c8, "INT_ENABLE", RegAccess::kRW, 0, 0, 0x7f, 0x7f, false});
  table.push_back({0x0d0, "LOG_STATUS", RegAccess::kRO, 0, 0, 0x00ff001fu, 0x00ff001fu, true});
  table.push_back({0x0d4, "LOG_POP", RegAccess::kWO, 0, 0, 0, 0, false});
  table.push_back({0x0d8, "LOG_DATA0", RegAccess::kRO, 0, 0, 0x00ffffffu, 0x00ffffffu, true});
  table.push_back({0x0dc, "LOG_DATA1", RegAccess::kRO, 0, 0, 0x07ffffffu, 0x07ffffffu, true});

  // Counters of subchannel s, rank r at 4 (2s + r); unbuilt ones read 0
  static const char* const kCe[] = {"CE_COUNT0", "CE_COUNT1", "CE_COUNT2", "CE_COUNT3"};
  static const char* const kUe[] = {"UE_COUNT0", "UE_COUNT1", "UE_COUNT2", "UE_COUNT3"};
  for (uint32_t i = 0; i < 4; ++i) {
    const uint32_t small = i == 0 ? kAll : 0;
    table.push_back({0x0e0 + 4 * i, kCe[i], RegAccess::kRO, 0, 0, kAll, small, true});
    table.push_back({0x0f0 + 4 * i, kUe[i], RegAccess::kRO, 0, 0, kAll, small, true});
  }

  static const char* const kRemapNames[] = {
      "RH_REMAP0_L",  "RH_REMAP0_P",  "RH_REMAP1_L",  "RH_REMAP1_P",  "RH_REMAP2_L",  "RH_REMAP2_P",
      "RH_REMAP3_L",  "RH_REMAP3_P",  "RH_REMAP4_L",  "RH_REMAP4_P",  "RH_REMAP5_L",  "RH_REMAP5_P",
      "RH_REMAP6_L",  "RH_REMAP6_P",  "RH_REMAP7_L",  "RH_REMAP7_P",  "RH_REMAP8_L",  "RH_REMAP8_P",
      "RH_REMAP9_L",  "RH_REMAP9_P",  "RH_REMAP10_L", "RH_REMAP10_P", "RH_REMAP11_L", "RH_REMAP11_P",
      "RH_REMAP12_L", "RH_REMAP12_P", "RH_REMAP13_L", "RH_REMAP13_P", "RH_REMAP14_L", "RH_REMAP14_P",
      "RH_REMAP15_L", "RH_REMAP15_P"};
  for (uint32_t i = 0; i < 32; ++i) {
    const uint32_t bits = (i % 2 == 0) ? 0x8000ffffu : 0x0000ffffu;
    table.push_back({0x100 + 4 * i, kRemapNames[i], RegAccess::kRWLocked, 0, 0, bits, bits, false});
  }

  table.push_back({0x180, "ISO_COUNT0", RegAccess::kRO, 0, 0, kAll, kAll, true});
  table.push_back({0x184, "ISO_COUNT1", RegAccess::kRO, 0, 0, kAll, 0, true});
  table.push_back({0x188, "SCRUB_COUNT0", RegAccess::kRO, 0, 0, kAll, kAll, true});
  table.push_back({0x18c, "SCRUB_COUNT1", RegAccess::kRO, 0, 0, kAll, 0, true});
  table.push_back({0x190, "RH_MITIG_COUNT0", RegAccess::kRO, 0, 0, kAll, kAll, true});
  table.push_back({0x194, "RH_MITIG_COUNT1", RegAccess::kRO, 0, 0, kAll, 0, true});
  table.push_back({0x198, "RH_SWEEP_COUNT", RegAccess::kRO, 0, 0, kAll, 0xffff, true});
  return table;
}

}  // namespace

// Register table

const std::vector<RegSpec>& register_table() {
  static const std::vector<RegSpec> table = build_table();
  return table;
}

const RegSpec* find_register(uint32_t offset) {
  offset &= 0xffcu;
  for (const RegSpec& spec : register_table())
    if (spec.offset == offset) return &spec;
  return nullptr;
}

const char* access_name(RegAccess access) {
  switch (access) {
    case RegAccess::kRO:
      return "RO";
    case RegAccess::kRW:
      return "RW";
    case RegAccess::kRWLocked:
      return "RW, locked";
    case RegAccess::kRW1C:
      return "RW1C";
    case RegAccess::kWO:
      return "WO";
  }
  return "?";
}

// Register file

RegModel::RegModel(const Build& build) : build_(build) { reset(); }

void RegModel::reset() {
  values_.assign(kWords, 0);
  for (const RegSpec& spec : register_table()) values_[spec.offset / 4] = spec.reset(build_) & spec.bits(build_);
  after_reset_ = true;
}

uint32_t RegModel::value(uint32_t addr) const { return values_[(addr & 0xffcu) / 4 % kWords]; }

RegExpect RegModel::write(uint32_t addr, uint32_t data) {
  RegExpect result;
  addr &= 0xffcu;
  const RegSpec* spec = find_register(addr);
  if (!spec) {
    result.slverr = true;
    return result;
  }
  uint32_t& stored = values_[addr / 4];
  const uint32_t bits = spec->bits(build_);
  switch (spec->access) {
    case RegAccess::kRO:
    case RegAccess::kWO:
      break;
    case RegAccess::kRWLocked:
      if (enabled()) {
        result.slverr = true;
        break;
      }
      // CAPACITY reads back what was written, also above the build maximum
      stored = addr == kCapacity ? data & 0x000fffffu : data & bits;
      break;
    case RegAccess::kRW1C:
      stored &= ~data;
      break;
    case RegAccess::kRW:
      if (addr == kDevMark) {
        // A built byte that names device 5 or above refuses the whole write
        for (int byte = 0; byte < 4; ++byte) {
          const uint32_t field = (data >> (8 * byte)) & 0xff;
          const bool built = (bits >> (8 * byte)) & 0xff;
          if (built && (field & 8) && (field & 7) >= 5) {
            result.slverr = true;
            return result;
          }
          // The specification leaves a device of 5 or above with the valid bit clear open
          if (built && !(field & 8) && (field & 7) >= 5) result.slverr_known = false;
        }
      }
      stored = data & bits;
      break;
  }
  return result;
}

RegExpect RegModel::read(uint32_t addr) const {
  RegExpect result;
  addr &= 0xffcu;
  const RegSpec* spec = find_register(addr);
  if (!spec) {
    result.slverr = true;
    result.known = kAll;
    return result;
  }
  const uint32_t bits = spec->bits(build_);
  if (spec->access == RegAccess::kWO) {
    // The specification does not say what a read of LOG_POP returns
    result.slverr_known = false;
    result.known = 0;
    return result;
  }
  if (spec->dynamic) {
    result.known = after_reset_ ? kAll : ~bits;
    result.data = after_reset_ ? spec->reset(build_) & bits : 0;
    return result;
  }
  result.known = kAll;
  result.data = values_[addr / 4];
  if (addr == kDevMark && !after_reset_) result.known = ~bits;
  return result;
}

void RegModel::hardware_mark(int subch, int rank, int device) {
  uint32_t& stored = values_[kDevMark / 4];
  const int shift = 8 * (2 * subch + rank);
  stored = (stored & ~(0xffu << shift)) | ((8u | static_cast<uint32_t>(device & 7)) << shift);
}

// Log records

const char* log_type_name(int type) {
  static const char* const kNames[] = {"none",           "corrected",        "uncorrectable",   "poison read",
                                       "stored poison",  "stray read data",  "isolation start", "isolation result",
                                       "device marked",  "hard single-bit",  "scrub correction", "scrub poison",
                                       "row-hammer sweep"};
  return (type >= 0 && type <= 12) ? kNames[type] : "reserved";
}

const char* iso_result_name(int result) {
  static const char* const kNames[] = {"clean", "transient", "hard single-bit fault", "device marked",
                                       "several devices", "skipped"};
  return (result >= 0 && result <= 5) ? kNames[result] : "reserved";
}

LogRecord LogRecord::decode(uint32_t data0, uint32_t data1) {
  LogRecord record;
  record.type = static_cast<int>(data0 & 0xf);
  record.subch = static_cast<int>((data0 >> 4) & 1);
  record.rank = static_cast<int>((data0 >> 5) & 1);
  record.device = static_cast<int>((data0 >> 6) & 7);
  record.beat = static_cast<int>((data0 >> 9) & 0xf);
  record.syndrome = static_cast<int>((data0 >> 13) & 0xff);
  record.result = static_cast<int>((data0 >> 21) & 7);
  record.row = static_cast<int>(data1 & 0xffff);
  record.bg = static_cast<int>((data1 >> 16) & 7);
  record.bank = static_cast<int>((data1 >> 19) & 3);
  record.col = static_cast<int>((data1 >> 21) & 0x3f);
  return record;
}

uint32_t LogRecord::data0() const {
  return (static_cast<uint32_t>(type) & 0xf) | ((static_cast<uint32_t>(subch) & 1) << 4) |
         ((static_cast<uint32_t>(rank) & 1) << 5) | ((static_cast<uint32_t>(device) & 7) << 6) |
         ((static_cast<uint32_t>(beat) & 0xf) << 9) | ((static_cast<uint32_t>(syndrome) & 0xff) << 13) |
         ((static_cast<uint32_t>(result) & 7) << 21);
}

uint32_t LogRecord::data1() const {
  return (static_cast<uint32_t>(row) & 0xffff) | ((static_cast<uint32_t>(bg) & 7) << 16) |
         ((static_cast<uint32_t>(bank) & 3) << 19) | ((static_cast<uint32_t>(col) & 0x3f) << 21);
}

std::string LogRecord::text() const {
  char buffer[200];
  std::snprintf(buffer, sizeof buffer,
                "%s subch %d rank %d device %d beat %d syndrome 0x%02x result %s row 0x%x bg %d bank %d col %d",
                log_type_name(type), subch, rank, device, beat, syndrome, iso_result_name(result), row, bg, bank, col);
  return buffer;
}

uint32_t LogRecord::int_bits() const {
  switch (static_cast<LogType>(type)) {
    case LogType::kCorrected:
      return 1u << 0;
    case LogType::kUncorrectable:
    case LogType::kPoisonRead:
    case LogType::kStoredPoison:
    case LogType::kScrubPoison:
      return 1u << 1;
    case LogType::kDeviceMarked:
      return 1u << 2;
    case LogType::kIsolationResult:
      return 1u << 5;
    case LogType::kRowHammerSweep:
      return 1u << 6;
    default:
      return 0;
  }
}

// Event counters

uint32_t saturating_add(uint32_t value, uint32_t increment, int width) {
  const uint64_t limit = width >= 32 ? 0xffffffffull : (1ull << width) - 1;
  const uint64_t sum = static_cast<uint64_t>(value) + increment;
  return static_cast<uint32_t>(sum > limit ? limit : sum);
}

void EventCounts::add(const LogRecord& record) {
  const int s = record.subch & 1;
  const int rank_index = 2 * s + (record.rank & 1);
  switch (static_cast<LogType>(record.type)) {
    case LogType::kIsolationResult:
      iso_all[s] = saturating_add(iso_all[s], 1, 16);
      if (record.result == static_cast<int>(IsoResult::kHardBit))
        iso_hard_bit[s] = saturating_add(iso_hard_bit[s], 1, 16);
      break;
    case LogType::kScrubCorrection:
    case LogType::kScrubPoison:
      scrub_repairs[s] = saturating_add(scrub_repairs[s], 1, 16);
      break;
    case LogType::kRowHammerSweep:
      sweeps[s] = saturating_add(sweeps[s], 1, 16);
      break;
    default:
      break;
  }
  if (record.counts_ce()) ce[rank_index] = saturating_add(ce[rank_index], 1, 32);
  if (record.counts_ue()) ue[rank_index] = saturating_add(ue[rank_index], 1, 32);
}

uint32_t EventCounts::iso_count(int subch) const { return iso_all[subch] | (iso_hard_bit[subch] << 16); }

uint32_t EventCounts::scrub_repair_field(int subch) const { return scrub_repairs[subch] << 16; }

uint32_t EventCounts::sweep_count() const { return sweeps[0] | (sweeps[1] << 16); }

}  // namespace qz
