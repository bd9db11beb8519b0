// Register and log reference

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "ref_model.h"

namespace qz {

enum class RegAccess : uint8_t {
  kRO,        // writes ignored without PSLVERR
  kRW,        // read and write at any time
  kRWLocked,  // writes while CTRL.ENABLE is 1 get PSLVERR and change nothing
  kRW1C,      // write 1 to clear
  kWO,        // any write acts, reads return 0
};

// One register of the specification's table
struct RegSpec {
  uint32_t offset;
  const char* name;
  RegAccess access;
  uint32_t reset_large;
  uint32_t reset_small;
  uint32_t bits_large;  // implemented bits; the rest are reserved and read 0
  uint32_t bits_small;
  bool dynamic;         // value set by the hardware, not known from the writes

  uint32_t reset(const Build& build) const { return build.num_subch == 2 ? reset_large : reset_small; }
  uint32_t bits(const Build& build) const { return build.num_subch == 2 ? bits_large : bits_small; }
};

const std::vector<RegSpec>& register_table();
const RegSpec* find_register(uint32_t offset);
const char* access_name(RegAccess access);

// Expected result of one APB access
struct RegExpect {
  bool slverr = false;
  bool slverr_known = true;  // false where the specification leaves PSLVERR open
  uint32_t data = 0;
  uint32_t known = 0;  // bits whose value is predicted; the others are set by the hardware
};

// Register file as software sees it: the values written, the access rules and
// the reset values. Hardware-set registers (STATUS, INT_STATUS, counters, log)
// are predicted only in their reserved bits, which read 0, and right after
// reset, when every one of them is 0 except where the table says otherwise.
class RegModel {
 public:
  explicit RegModel(const Build& build);

  void reset();
  RegExpect write(uint32_t addr, uint32_t data);
  RegExpect read(uint32_t addr) const;

  // Value of a software-written register, or of a field the model tracks
  uint32_t value(uint32_t addr) const;
  bool enabled() const { return (value(0x008) & 1u) != 0; }

  // A device mark set by the recovery engine, which software reads back
  void hardware_mark(int subch, int rank, int device);

  // Dynamic registers are unknown after the first hardware event
  void hardware_active() { after_reset_ = false; }

 private:
  Build build_;
  std::vector<uint32_t> values_;
  bool after_reset_ = true;
};

// Log record types and isolation results of LOG_DATA0
enum class LogType : uint8_t {
  kNone = 0,
  kCorrected = 1,
  kUncorrectable = 2,
  kPoisonRead = 3,
  kStoredPoison = 4,
  kStrayData = 5,
  kIsolationStart = 6,
  kIsolationResult = 7,
  kDeviceMarked = 8,
  kHardBit = 9,
  kScrubCorrection = 10,
  kScrubPoison = 11,
  kRowHammerSweep = 12,
};

enum class IsoResult : uint8_t {
  kClean = 0,
  kTransient = 1,
  kHardBit = 2,
  kDeviceMarked = 3,
  kSeveralDevices = 4,
  kSkipped = 5,
};

const char* log_type_name(int type);
const char* iso_result_name(int result);

// One record as LOG_DATA0 and LOG_DATA1 show it
struct LogRecord {
  int type = 0;
  int subch = 0;
  int rank = 0;
  int device = 0;
  int beat = 0;
  int syndrome = 0;
  int result = 0;
  int row = 0;
  int bg = 0;
  int bank = 0;
  int col = 0;

  static LogRecord decode(uint32_t data0, uint32_t data1);
  uint32_t data0() const;
  uint32_t data1() const;
  std::string text() const;

  // INT_STATUS bits that the record sets when it reaches the log
  uint32_t int_bits() const;

  // Whether the record counts in CE_COUNT or UE_COUNT of its rank
  bool counts_ce() const { return type == int(LogType::kCorrected); }
  bool counts_ue() const { return type == int(LogType::kUncorrectable) || type == int(LogType::kPoisonRead); }
};

// Event counters at 0x180 and above, predicted from the records that were
// popped. The prediction holds only while no record was lost to overflow,
// because the hardware also counts events whose record was lost.
struct EventCounts {
  std::array<uint32_t, 2> iso_all{};
  std::array<uint32_t, 2> iso_hard_bit{};
  std::array<uint32_t, 2> scrub_repairs{};
  std::array<uint32_t, 2> sweeps{};
  std::array<uint32_t, 4> ce{};
  std::array<uint32_t, 4> ue{};

  void add(const LogRecord& record);

  // Register values: ISO_COUNT(s), SCRUB_COUNT(s) without the pass count,
  // RH_SWEEP_COUNT, CE_COUNT(s, r), UE_COUNT(s, r)
  uint32_t iso_count(int subch) const;
  uint32_t scrub_repair_field(int subch) const;
  uint32_t sweep_count() const;
};

// Saturating add of a counter field of the given width
uint32_t saturating_add(uint32_t value, uint32_t increment, int width);

}  // namespace qz
