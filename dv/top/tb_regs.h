// Register map as software sees it

#ifndef TB_REGS_H
#define TB_REGS_H

#include <cstdint>

namespace tb {
namespace reg {

// Global registers
constexpr uint16_t kId = 0x000;
constexpr uint16_t kVersion = 0x004;
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kGoldCode = 0x00c;
constexpr uint16_t kCapacity = 0x010;
constexpr uint16_t kSearchCfg = 0x014;
constexpr uint16_t kNoiseFloor = 0x018;
constexpr uint16_t kStatus = 0x01c;
constexpr uint16_t kError = 0x020;
constexpr uint16_t kIntStatus = 0x024;
constexpr uint16_t kIntEnable = 0x028;
constexpr uint16_t kRingBaseLo = 0x030;
constexpr uint16_t kRingBaseHi = 0x034;
constexpr uint16_t kRingSize = 0x038;
constexpr uint16_t kRingWr = 0x03c;
constexpr uint16_t kRingRd = 0x040;
constexpr uint16_t kCoalCount = 0x044;
constexpr uint16_t kCoalTimer = 0x048;
constexpr uint16_t kReports = 0x04c;
constexpr uint16_t kReportDrops = 0x050;
constexpr uint16_t kPairOrderBase = 0x060;
constexpr uint16_t kPairOrderLast = 0x07c;

// Carrier block
constexpr uint16_t kCfg0 = 0x00;
constexpr uint16_t kCfg1 = 0x04;
constexpr uint16_t kCfg2 = 0x08;
constexpr uint16_t kCommit = 0x0c;
constexpr uint16_t kCStatus = 0x10;
constexpr uint16_t kNoise = 0x14;
constexpr uint16_t kGain = 0x18;
constexpr uint16_t kActiveCfg0 = 0x1c;
constexpr uint16_t kDetects = 0x20;
constexpr uint16_t kMdps = 0x24;
constexpr uint16_t kRejects = 0x28;
constexpr uint16_t kDroppedHyps = 0x2c;
constexpr uint16_t kDroppedCands = 0x30;
constexpr uint16_t kDiscards = 0x34;
constexpr uint16_t kOverflows = 0x38;
constexpr uint16_t kCfg3 = 0x3c;

inline uint16_t carrier(int c, uint16_t offset) {
  return static_cast<uint16_t>(0x100 + 0x40 * c + offset);
}

// PAIR_ORDERk of the pair of carriers 2k and 2k+1
inline uint16_t pair_order(int pair) { return static_cast<uint16_t>(kPairOrderBase + 4 * pair); }

// Fields
constexpr uint32_t kIdValue = 0x4e445241;
constexpr uint32_t kVersionValue = 0x00010100;  // the block that pairs carriers
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlDmaEnable = 1u << 1;
constexpr uint32_t kStatusTableBuilding = 1u << 0;
constexpr uint32_t kStatusDmaHalted = 1u << 1;
constexpr uint32_t kStatusAdmissionBusy = 1u << 2;
constexpr uint32_t kErrorAdmission = 1u << 0;
constexpr uint32_t kErrorAxi = 1u << 1;
constexpr uint32_t kErrorConfig = 1u << 2;
constexpr uint32_t kErrorPairOrder = 1u << 3;
constexpr uint32_t kIntCount = 1u << 0;
constexpr uint32_t kIntTimer = 1u << 1;
constexpr uint32_t kIntError = 1u << 2;
constexpr uint32_t kIntDrop = 1u << 3;
constexpr uint32_t kCStatusActive = 1u << 0;
constexpr uint32_t kCStatusPending = 1u << 1;
constexpr uint32_t kCStatusNoiseValid = 1u << 2;
constexpr uint32_t kCfg0Pair = 1u << 16;
constexpr uint32_t kCfg0Reset = 0x00001400;
constexpr uint32_t kCfg3NearfarLsb = 16;
constexpr uint32_t kCfg3NearfarMask = 0xfffu << kCfg3NearfarLsb;

}  // namespace reg
}  // namespace tb

#endif
