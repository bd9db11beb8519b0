// Register offsets for the testbench

#pragma once

#include <cstdint>

#include "qz_dmc_regs.h"

namespace tb::reg {

constexpr uint32_t kId = QZ_DMC_ID;
constexpr uint32_t kBuild = QZ_DMC_BUILD;
constexpr uint32_t kCtrl = QZ_DMC_CTRL;
constexpr uint32_t kStatus = QZ_DMC_STATUS;
constexpr uint32_t kMap = QZ_DMC_MAP;
constexpr uint32_t kCapacity = QZ_DMC_CAPACITY;
constexpr uint32_t kPersistBase = QZ_DMC_PERSIST_BASE;
constexpr uint32_t kPersistLimit = QZ_DMC_PERSIST_LIMIT;
constexpr uint32_t kRef = QZ_DMC_REF;
constexpr uint32_t kSchedWm = QZ_DMC_SCHED_WM;
constexpr uint32_t kSchedCap = QZ_DMC_SCHED_CAP;
constexpr uint32_t kPersistCount = QZ_DMC_PERSIST_COUNT;
constexpr uint32_t kTimingBase = QZ_DMC_T_RCD;
constexpr uint32_t kRefi = QZ_DMC_T_REFI;
constexpr uint32_t kDevMark = QZ_DMC_DEV_MARK;
constexpr uint32_t kIntStatus = QZ_DMC_INT_STATUS;
constexpr uint32_t kIntEnable = QZ_DMC_INT_ENABLE;
constexpr uint32_t kLogStatus = QZ_DMC_LOG_STATUS;
constexpr uint32_t kLogPop = QZ_DMC_LOG_POP;
constexpr uint32_t kLogData0 = QZ_DMC_LOG_DATA0;
constexpr uint32_t kLogData1 = QZ_DMC_LOG_DATA1;
constexpr uint32_t kCeCountBase = QZ_DMC_CE_COUNT_BASE;
constexpr uint32_t kUeCountBase = QZ_DMC_UE_COUNT_BASE;

constexpr uint32_t kCtrlEnable = QZ_DMC_CTRL_ENABLE_MASK;
constexpr uint32_t kCtrlResume = QZ_DMC_CTRL_START_MODE_MASK;
constexpr uint32_t kStatusRunning = QZ_DMC_STATUS_RUNNING_MASK;
constexpr uint32_t kStatusIdle = QZ_DMC_STATUS_IDLE_MASK;
constexpr uint32_t kRefSameBank = QZ_DMC_REF_SAMEBANK_MASK;
constexpr uint32_t kRefReset = QZ_DMC_REF_RESET;
constexpr uint32_t kIntCe = QZ_DMC_INT_CE_MASK;
constexpr uint32_t kIntUe = QZ_DMC_INT_UE_MASK;
constexpr uint32_t kIdReset = QZ_DMC_ID_RESET;

// Recovery, scrub, tracker and power-down registers
constexpr uint32_t kPdIdle = QZ_DMC_PD_IDLE;
constexpr uint32_t kScrubInterval = QZ_DMC_SCRUB_INTERVAL;
constexpr uint32_t kRhThreshold = QZ_DMC_RH_THRESHOLD;
constexpr uint32_t kRhThresholdReset = QZ_DMC_RH_THRESHOLD_RESET;
constexpr uint32_t kStatusIsolating = QZ_DMC_STATUS_ISOLATING_MASK;
constexpr uint32_t kStatusAdrDone = QZ_DMC_STATUS_ADR_DONE_MASK;
constexpr int kStatusDegradedShift = QZ_DMC_STATUS_DEGRADED_SHIFT;
constexpr uint32_t kIntDegraded = QZ_DMC_INT_DEGRADED_MASK;
constexpr uint32_t kIntIsolation = QZ_DMC_INT_ISOLATION_MASK;
constexpr uint32_t kIntAdrDone = QZ_DMC_INT_ADR_DONE_MASK;
constexpr uint32_t kLogCountMask = QZ_DMC_LOG_STATUS_COUNT_MASK;
constexpr uint32_t kLogLostMask = QZ_DMC_LOG_STATUS_LOST_MASK;
constexpr int kLogLostShift = QZ_DMC_LOG_STATUS_LOST_SHIFT;
inline constexpr uint32_t iso_count(int subch) { return QZ_DMC_ISO_COUNT(subch); }
inline constexpr uint32_t scrub_count(int subch) { return QZ_DMC_SCRUB_COUNT(subch); }
inline constexpr uint32_t rh_mitig_count(int subch) { return QZ_DMC_RH_MITIG_COUNT(subch); }

// Log record types and isolation results
enum LogType {
  kLogCorrected = QZ_DMC_LOG_TYPE_CORRECTED,
  kLogUncorrectable = QZ_DMC_LOG_TYPE_UNCORR,
  kLogPoisonRead = QZ_DMC_LOG_TYPE_POISON_READ,
  kLogPoisonStored = QZ_DMC_LOG_TYPE_POISON_SET,
  kLogStray = QZ_DMC_LOG_TYPE_STRAY_DATA,
  kLogIsoStart = QZ_DMC_LOG_TYPE_ISO_START,
  kLogIsoResult = QZ_DMC_LOG_TYPE_ISO_RESULT,
  kLogDeviceMarked = QZ_DMC_LOG_TYPE_DEV_MARKED,
  kLogHardBit = QZ_DMC_LOG_TYPE_HARD_BIT,
  kLogScrubCorrected = QZ_DMC_LOG_TYPE_SCRUB_CORRECTED,
  kLogScrubPoison = QZ_DMC_LOG_TYPE_SCRUB_POISON,
  kLogRhSweep = QZ_DMC_LOG_TYPE_RH_SWEEP,
};
enum IsoResult {
  kIsoClean = QZ_DMC_ISO_RESULT_CLEAN,
  kIsoTransient = QZ_DMC_ISO_RESULT_TRANSIENT,
  kIsoHardBit = QZ_DMC_ISO_RESULT_HARD_BIT,
  kIsoDeviceMarked = QZ_DMC_ISO_RESULT_DEV_MARKED,
  kIsoSeveral = QZ_DMC_ISO_RESULT_SEVERAL,
  kIsoSkipped = QZ_DMC_ISO_RESULT_SKIPPED,
};

// Timing registers in address order, from T_RCD
enum Timing {
  kRcd, kRp, kRas, kRc, kRtp, kWr, kRrdS, kRrdL, kFaw, kCcdS, kCcdL, kCcdLWr, kWtrS, kWtrL,
  kRtw, kRtrs, kRfc, kRfcsb, kRefsbrd, kXp, kXs, kCksre, kCpded, kWl, kTimingCount
};

// The published timing set, which is the reset values of the specification's table
constexpr uint32_t kTimingReset[kTimingCount] = {5, 6, 11, 16, 4, 18, 2, 2, 8, 2, 2, 8,
                                                 8, 11, 3, 3, 95, 42, 10, 3, 98, 5, 2, 5};
constexpr const char* kTimingName[kTimingCount] = {
    "T_RCD", "T_RP", "T_RAS", "T_RC", "T_RTP", "T_WR", "T_RRD_S", "T_RRD_L", "T_FAW", "T_CCD_S", "T_CCD_L", "T_CCD_L_WR",
    "T_WTR_S", "T_WTR_L", "T_RTW", "T_RTRS", "T_RFC", "T_RFCSB", "T_REFSBRD", "T_XP", "T_XS", "T_CKSRE", "T_CPDED", "T_WL"};
constexpr uint32_t kRefiReset = 1248;

static_assert(QZ_DMC_T_WL == kTimingBase + 4 * kWl, "timing registers are contiguous");
static_assert(QZ_DMC_T_RCD_RESET == 5 && QZ_DMC_T_WL_RESET == 5 && QZ_DMC_T_RFC_RESET == 95, "timing reset values");
static_assert(QZ_DMC_T_REFI_RESET == kRefiReset, "T_REFI reset value");

}  // namespace tb::reg
