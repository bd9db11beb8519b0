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
