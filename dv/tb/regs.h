#pragma once

#include <cstdint>

namespace sbm {
namespace reg {

// ADDRESSES
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kPolicy = 0x010;
constexpr uint32_t kWatermark = 0x014;
constexpr uint32_t kBatch = 0x018;
constexpr uint32_t kPortWeight = 0x01c;
constexpr uint32_t kPortQos = 0x020;
constexpr uint32_t kRefresh = 0x024;
constexpr uint32_t kPower = 0x028;
constexpr uint32_t kTiming = 0x040;     // + 4i, i = 0 to 22
constexpr uint32_t kMapSel = 0x0c0;     // + 4k, k = 0 to 6
constexpr uint32_t kMapHash = 0x0e0;    // + 4i, i = 0 to 3
constexpr uint32_t kMapCtrl = 0x0f0;
constexpr uint32_t kInit = 0x100;       // + 8e word 0, + 8e + 4 word 1
constexpr uint32_t kCntCycleLo = 0x200;
constexpr uint32_t kCntCycleHi = 0x204;
constexpr uint32_t kCntBypass = 0x210;  // + 16c
constexpr uint32_t kCntDisable = 0x214; // + 16c
constexpr uint32_t kCntBusy = 0x218;    // + 16c
constexpr uint32_t kEccCtrl = 0x240;
constexpr uint32_t kEccStatus = 0x244;
constexpr uint32_t kEccLogAddr = 0x248;
constexpr uint32_t kEccLogInfo = 0x24c;
constexpr uint32_t kEccInject = 0x250;
constexpr uint32_t kScrubInterval = 0x254;
constexpr uint32_t kCntEccCe = 0x260;   // + 16c
constexpr uint32_t kCntEccUe = 0x264;   // + 16c
constexpr uint32_t kCntScrub = 0x268;   // + 16c
constexpr uint32_t kCntScrubWb = 0x26c; // + 16c
constexpr uint32_t kCntHoldPre = 0x21c; // + 16c
constexpr uint32_t kTimingRfm = 0x09c;  // TIMING[23], tRFM
constexpr uint32_t kRhCtrl = 0x280;
constexpr uint32_t kRhThreshold = 0x284;
constexpr uint32_t kRhWindow = 0x288;
constexpr uint32_t kRhStatus = 0x28c;
constexpr uint32_t kCntRfm = 0x290;     // + 8c
constexpr uint32_t kCntRhOverflow = 0x294; // + 8c
constexpr uint32_t kCntAct = 0x400;     // + 64c + 4b
constexpr uint32_t kCntHit = 0x500;     // + 64c + 4b

constexpr uint32_t kIdValue = 0x53420100;

// FIELDS
constexpr uint32_t kCtrlInitStart = 1u << 0;
constexpr uint32_t kCtrlSrReq = 1u << 1;
constexpr uint32_t kCtrlCntClear = 1u << 2;
constexpr uint32_t kCtrlCntFreeze = 1u << 3;

constexpr uint32_t kStatusInitStarted = 1u << 0;
constexpr uint32_t kStatusInitDone = 1u << 1;
constexpr uint32_t kStatusPdActive = 1u << 2;
constexpr uint32_t kStatusSrActive = 1u << 3;

constexpr uint32_t kEccCtrlEn = 1u << 0;
constexpr uint32_t kEccCtrlCeIrqEn = 1u << 4;
constexpr uint32_t kEccCtrlUeIrqEn = 1u << 5;

constexpr uint32_t kEccStatusCe = 1u << 0;
constexpr uint32_t kEccStatusUe = 1u << 1;
constexpr uint32_t kEccStatusLogValid = 1u << 2;

constexpr uint32_t kRhCtrlEn = 1u << 0;
constexpr uint32_t kRhCtrlOvfIrqEn = 1u << 4;
constexpr uint32_t kRhStatusOverflow = 3u << 0;   // bit c for PCc

constexpr uint32_t kRhThresholdMin = 2;
constexpr uint32_t kRhThresholdMax = 16383;
constexpr uint32_t kRhThresholdReset = 10500;
constexpr uint32_t kRhWindowMax = 65535;
constexpr uint32_t kRhWindowReset = 8192;
constexpr unsigned kTimingRfmWidth = 10;
constexpr uint32_t kTimingRfmReset = 230;

inline uint32_t rh_ctrl(bool enable, bool overflow_irq) { return uint32_t(enable) | uint32_t(overflow_irq) << 4; }
inline uint32_t cnt_rfm(int pc) { return kCntRfm + 8 * uint32_t(pc); }
inline uint32_t cnt_rh_overflow(int pc) { return kCntRhOverflow + 8 * uint32_t(pc); }

constexpr uint32_t kModeClosed = 0;
constexpr uint32_t kModeAdaptive = 1;
constexpr uint32_t kModeOpen = 2;

constexpr uint32_t kPolicyHoldReset = 16;

inline uint32_t policy(uint32_t mode, uint32_t bypass_limit, uint32_t hold = kPolicyHoldReset) {
  return (mode & 3) | (bypass_limit & 15) << 4 | (hold & 63) << 8;
}
inline uint32_t policy_bypass_limit(uint32_t value) { return (value >> 4) & 15; }
inline uint32_t policy_hold(uint32_t value) { return (value >> 8) & 63; }
inline uint32_t watermark(uint32_t low, uint32_t high) { return (low & 127) | (high & 127) << 8; }
inline uint32_t batch(uint32_t min_read, uint32_t max_write) { return (min_read & 127) | (max_write & 127) << 8; }
inline uint32_t refresh(bool all_bank, uint32_t postpone, uint32_t pullin) {
  return uint32_t(all_bank) | (postpone & 31) << 8 | (pullin & 31) << 16;
}
inline uint32_t power(bool enable, uint32_t idle) { return uint32_t(enable) | (idle & 0xffff) << 16; }
inline uint32_t ecc_inject(uint32_t flip, uint32_t word, uint32_t pc, bool arm) {
  return (flip & 0xff) | (word & 3) << 8 | (pc & 1) << 12 | uint32_t(arm) << 16;
}
constexpr uint32_t kEccInjectArm = 1u << 16;

// Error log fields
inline int ecc_log_col(uint32_t addr) { return int(addr & 31); }
inline int ecc_log_bank(uint32_t addr) { return int(addr >> 8 & 15); }
inline int ecc_log_row(uint32_t addr) { return int(addr >> 16 & 0x7fff); }
inline int ecc_log_pc(uint32_t addr) { return int(addr >> 31); }
inline uint8_t ecc_log_syndrome(uint32_t info) { return uint8_t(info); }
inline int ecc_log_word(uint32_t info) { return int(info >> 8 & 3); }
inline bool ecc_log_ue(uint32_t info) { return info >> 12 & 1; }
inline int ecc_log_source(uint32_t info) { return int(info >> 16 & 3); }

// Field width of each timing register, in the order of the default set. TIMING[23] (tRFM) is kept
// with the row-hammer registers.
constexpr unsigned kTimingCount = 23;
constexpr unsigned kTimingWidth[kTimingCount] = {8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 8,
                                                 8, 8, 8, 8, 16, 10, 10, 8, 10, 8, 8};

}  // namespace reg
}  // namespace sbm
