// Register offsets for the testbench

#pragma once

#include <cstdint>

namespace tb::reg {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kMap = 0x010;
constexpr uint32_t kCapacity = 0x014;
constexpr uint32_t kPersistBase = 0x018;
constexpr uint32_t kPersistLimit = 0x01C;
constexpr uint32_t kRef = 0x020;
constexpr uint32_t kSchedWm = 0x024;
constexpr uint32_t kSchedCap = 0x028;
constexpr uint32_t kPdIdle = 0x02C;
constexpr uint32_t kScrubInterval = 0x030;
constexpr uint32_t kRhThreshold = 0x034;
constexpr uint32_t kRhWindow = 0x038;
constexpr uint32_t kPersistCount = 0x03C;
constexpr uint32_t kTimingBase = 0x040;
constexpr uint32_t kRefi = 0x0A0;
constexpr uint32_t kDevMark = 0x0C0;
constexpr uint32_t kIntStatus = 0x0C4;
constexpr uint32_t kIntEnable = 0x0C8;
constexpr uint32_t kLogStatus = 0x0D0;
constexpr uint32_t kLogPop = 0x0D4;
constexpr uint32_t kLogData0 = 0x0D8;
constexpr uint32_t kLogData1 = 0x0DC;
constexpr uint32_t kCeCount = 0x0E0;
constexpr uint32_t kUeCount = 0x0F0;
constexpr uint32_t kRhRemap = 0x100;

constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlResume = 1u << 1;
constexpr uint32_t kStatusRunning = 1u << 0;
constexpr uint32_t kStatusInitDone = 1u << 1;
constexpr uint32_t kStatusIdle = 1u << 2;
constexpr uint32_t kRefSameBank = 1u << 0;
constexpr uint32_t kIntCe = 1u << 0;
constexpr uint32_t kIntUe = 1u << 1;

// Timing registers in address order, from 0x040
enum Timing {
  kRcd, kRp, kRas, kRc, kRtp, kWr, kRrdS, kRrdL, kFaw, kCcdS, kCcdL, kCcdLWr, kWtrS, kWtrL,
  kRtw, kRtrs, kRfc, kRfcsb, kRefsbrd, kXp, kXs, kCksre, kCpded, kWl, kTimingCount
};

// Reset values, the published timing set
constexpr uint32_t kTimingReset[kTimingCount] = {5, 6, 11, 16, 4, 18, 2, 2, 8, 2, 2, 8,
                                                 8, 11, 3, 3, 95, 42, 10, 3, 98, 5, 2, 5};
constexpr const char* kTimingName[kTimingCount] = {
    "T_RCD", "T_RP", "T_RAS", "T_RC", "T_RTP", "T_WR", "T_RRD_S", "T_RRD_L", "T_FAW", "T_CCD_S", "T_CCD_L", "T_CCD_L_WR",
    "T_WTR_S", "T_WTR_L", "T_RTW", "T_RTRS", "T_RFC", "T_RFCSB", "T_REFSBRD", "T_XP", "T_XS", "T_CKSRE", "T_CPDED", "T_WL"};
constexpr uint32_t kRefiReset = 1248;

}  // namespace tb::reg
