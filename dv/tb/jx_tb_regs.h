// ============================================================================
// jx_tb_regs.h : register map of the top-level testbench
// ============================================================================

#ifndef JX_TB_REGS_H
#define JX_TB_REGS_H

#include <cstdint>

namespace tb {

// Register map
constexpr uint32_t kRegId           = 0x000;
constexpr uint32_t kRegCtrl         = 0x004;
constexpr uint32_t kRegAge          = 0x008;
constexpr uint32_t kRegOutLimit     = 0x00C;
constexpr uint32_t kRegLossTimeout  = 0x010;
constexpr uint32_t kRegSlotCtrl     = 0x014;
constexpr uint32_t kRegStatus       = 0x018;
constexpr uint32_t kStatusFatal     = 1u << 3;  // STATUS.fatal, interface 9.2
constexpr uint32_t kRegGtCommit     = 0x01C;
constexpr uint32_t kRegIntStatus    = 0x020;
constexpr uint32_t kRegIntEnable    = 0x024;
constexpr uint32_t kRegEccLog       = 0x028;
constexpr uint32_t kRegEccInject    = 0x02C;
constexpr uint32_t kRegCntMisalign  = 0x030;
constexpr uint32_t kRegCntStretch   = 0x034;
constexpr uint32_t kRegCntHold      = 0x038;
constexpr uint32_t kRegCntEccCorr   = 0x03C;
constexpr uint32_t kRegCntEccUncorr = 0x040;
constexpr uint32_t kPortBase        = 0x100;
constexpr uint32_t kPortStride      = 0x40;
constexpr uint32_t kPortCfg         = 0x00;
constexpr uint32_t kPortLimit       = 0x04;
constexpr uint32_t kPortXoff        = 0x08;
constexpr uint32_t kPortWeight      = 0x0C;
constexpr uint32_t kPortCredit      = 0x10;
constexpr uint32_t kPortStatus      = 0x14;
constexpr uint32_t kCntAdmitH       = 0x20;
constexpr uint32_t kCntAdmitL       = 0x24;
constexpr uint32_t kCntDropH        = 0x28;
constexpr uint32_t kCntDropL        = 0x2C;
constexpr uint32_t kCntDropErr      = 0x30;
constexpr uint32_t kCntTxH          = 0x34;
constexpr uint32_t kCntTxL          = 0x38;
constexpr uint32_t kCntLoss         = 0x3C;
constexpr uint32_t kGroupShadow     = 0x4000;
constexpr uint32_t kGroupActive     = 0x8000;
constexpr uint32_t kIdBase          = 0x4A580100u;

// Interrupt causes
constexpr uint32_t kIntEccCorr     = 1u << 0;
constexpr uint32_t kIntEccUncorr   = 1u << 1;
constexpr uint32_t kIntFatal       = 1u << 2;
constexpr uint32_t kIntKill        = 1u << 3;
constexpr uint32_t kIntLossTimeout = 1u << 4;
constexpr uint32_t kIntLate        = 1u << 5;
constexpr uint32_t kIntMisalign    = 1u << 6;
constexpr uint32_t kIntStretch     = 1u << 7;
constexpr uint32_t kIntAgeHold     = 1u << 8;
constexpr uint32_t kIntDrop        = 1u << 9;
constexpr uint32_t kIntCauses      = 0x3FFu;

// ECC_LOG fields
constexpr uint32_t kEccLogSource = 0xFFu;
constexpr uint32_t kEccLogUncorr = 1u << 8;
constexpr uint32_t kEccLogFatal  = 1u << 9;
constexpr uint32_t kEccLogValid  = 1u << 31;

// ECC source and injection target ids
constexpr uint32_t kEccTargetGroup  = 0x00;
constexpr uint32_t kEccTargetInput  = 0x10;
constexpr uint32_t kEccTargetMid    = 0x20;
constexpr uint32_t kEccTargetOutput = 0x30;

// ECC_INJECT fields and arrays
constexpr uint32_t kInjectDouble       = 1u << 8;
constexpr int      kInjectArrayShift   = 9;
constexpr int      kInjectPatternShift = 16;
constexpr uint32_t kArrayData          = 0;
constexpr uint32_t kArrayDesc          = 1;
constexpr uint32_t kArrayLink          = 2;
constexpr uint32_t kArrayFree          = 3;
constexpr uint32_t kArraySecond        = 4;
constexpr uint32_t kPatternSingle      = 0x01;
constexpr uint32_t kPatternDouble      = 0x03;

constexpr uint32_t ecc_inject(uint32_t target, uint32_t array, uint32_t pattern) {
  return target | (array << kInjectArrayShift) | (pattern << kInjectPatternShift);
}

// ----------------------------------------------------------------------------
// Register fields and reset values (interface sections 9.1 to 9.6)
// ----------------------------------------------------------------------------
// Readable field bits of every register, its reset value, and how a write
// behaves. Bits outside the mask read 0 and ignore writes.
enum class Access { kRw, kRo, kWo, kW1c };

struct RegSpec {
  const char* name;
  uint32_t offset;    // address, or offset in a port block
  Access access;
  uint32_t mask;      // bits that read back what was written (RW), or may read 1 (RO, W1C)
  uint32_t reset;     // value after a core reset, the group table initialized
  uint32_t pulse;     // W1P bits, accepted on a write and read 0
};

constexpr uint32_t kCtrlMask          = 0x00000071;
constexpr uint32_t kCtrlReset         = 0x00000020;
constexpr uint32_t kAgeMask           = 0x0FFF0FFF;
constexpr uint32_t kAgeReset          = 0x00400100;
constexpr uint32_t kOutLimitMask      = 0x00007F7F;
constexpr uint32_t kOutLimitReset     = 0x00007E7E;
constexpr uint32_t kLossTimeoutMask   = 0x0000FFFF;
constexpr uint32_t kLossTimeoutReset  = 0x00001000;
constexpr uint32_t kSlotCtrlMask      = 0x000000F2;
constexpr uint32_t kSlotCtrlReset     = 0x00000020;
constexpr uint32_t kSlotCtrlLockReq   = 0x00000001;
constexpr uint32_t kStatusMask        = 0x0000000F;
constexpr uint32_t kStatusBusyBits        = 0x00000006;
constexpr uint32_t kGtCommitGo        = 0x00000001;
constexpr uint32_t kEccLogMask        = 0x800003FF;
constexpr uint32_t kEccInjectMask     = 0x00FF0FFF;
constexpr uint32_t kPortCfgMask       = 0x0000FF01;
constexpr uint32_t kPortCfgReset      = 0x00000F01;
constexpr uint32_t kPortCfgEnable     = 0x00000001;
constexpr int      kClassMapShift     = 8;
constexpr uint32_t kPortLimitMask     = 0x00FFFFFF;
constexpr uint32_t kPortLimitReset    = 0x00808080;
constexpr int      kLimitHighShift    = 8;
constexpr int      kLimitLowShift     = 16;
constexpr uint32_t kXoffThreshMask    = 0xFFFFFFFF;
constexpr uint32_t kXoffThreshReset   = 0x40604060;
constexpr uint32_t kWeightMask        = 0x000000FF;
constexpr uint32_t kWeightReset       = 0x00000020;
constexpr uint32_t kCreditMask        = 0x0000FFFF;
constexpr int      kCreditLowShift    = 8;
constexpr uint32_t kPortStatusMask    = 0x00000003;
constexpr uint32_t kGroups            = 4096;
constexpr uint32_t kMapEnd            = 0xC000;   // first address above the group windows
constexpr uint32_t kPortSpaceEnd      = 0x4000;   // end of the port blocks

constexpr RegSpec kGlobalRegs[] = {
    {"ID",             kRegId,           Access::kRo,  0xFFFFFFFF,       0,                 0},
    {"CTRL",           kRegCtrl,         Access::kRw,  kCtrlMask,        kCtrlReset,        0},
    {"AGE",            kRegAge,          Access::kRw,  kAgeMask,         kAgeReset,         0},
    {"OUT_LIMIT",      kRegOutLimit,     Access::kRw,  kOutLimitMask,    kOutLimitReset,    0},
    {"LOSS_TIMEOUT",   kRegLossTimeout,  Access::kRw,  kLossTimeoutMask, kLossTimeoutReset, 0},
    {"SLOT_CTRL",      kRegSlotCtrl,     Access::kRw,  kSlotCtrlMask,    kSlotCtrlReset,    kSlotCtrlLockReq},
    {"STATUS",         kRegStatus,       Access::kRo,  kStatusMask,      0,                 0},
    {"GT_COMMIT",      kRegGtCommit,     Access::kWo,  0,                0,                 kGtCommitGo},
    {"INT_STATUS",     kRegIntStatus,    Access::kW1c, kIntCauses,       0,                 0},
    {"INT_ENABLE",     kRegIntEnable,    Access::kRw,  kIntCauses,       0,                 0},
    {"ECC_LOG",        kRegEccLog,       Access::kRo,  kEccLogMask,      0,                 0},
    {"ECC_INJECT",     kRegEccInject,    Access::kWo,  0,                0,                 0},
    {"CNT_MISALIGN",   kRegCntMisalign,  Access::kRo,  0xFFFFFFFF,       0,                 0},
    {"CNT_STRETCH",    kRegCntStretch,   Access::kRo,  0xFFFFFFFF,       0,                 0},
    {"CNT_HOLD",       kRegCntHold,      Access::kRo,  0xFFFFFFFF,       0,                 0},
    {"CNT_ECC_CORR",   kRegCntEccCorr,   Access::kRo,  0xFFFFFFFF,       0,                 0},
    {"CNT_ECC_UNCORR", kRegCntEccUncorr, Access::kRo,  0xFFFFFFFF,       0,                 0},
};

constexpr RegSpec kPortRegs[] = {
    {"PORT_CFG",     kPortCfg,    Access::kRw, kPortCfgMask,    kPortCfgReset,    0},
    {"PORT_LIMIT",   kPortLimit,  Access::kRw, kPortLimitMask,  kPortLimitReset,  0},
    {"XOFF_THRESH",  kPortXoff,   Access::kRw, kXoffThreshMask, kXoffThreshReset, 0},
    {"EG_WEIGHT",    kPortWeight, Access::kRw, kWeightMask,     kWeightReset,     0},
    {"EG_CREDIT",    kPortCredit, Access::kWo, 0,               0,                0},
    {"PORT_STATUS",  kPortStatus, Access::kRo, kPortStatusMask, 0,                0},
    {"CNT_ADMIT_H",  kCntAdmitH,  Access::kRo, 0xFFFFFFFF,      0,                0},
    {"CNT_ADMIT_L",  kCntAdmitL,  Access::kRo, 0xFFFFFFFF,      0,                0},
    {"CNT_DROP_H",   kCntDropH,   Access::kRo, 0xFFFFFFFF,      0,                0},
    {"CNT_DROP_L",   kCntDropL,   Access::kRo, 0xFFFFFFFF,      0,                0},
    {"CNT_DROP_ERR", kCntDropErr, Access::kRo, 0xFFFFFFFF,      0,                0},
    {"CNT_TX_H",     kCntTxH,     Access::kRo, 0xFFFFFFFF,      0,                0},
    {"CNT_TX_L",     kCntTxL,     Access::kRo, 0xFFFFFFFF,      0,                0},
    {"CNT_LOSS",     kCntLoss,    Access::kRo, 0xFFFFFFFF,      0,                0},
};

}  // namespace tb

#endif
