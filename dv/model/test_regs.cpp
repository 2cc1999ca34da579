// ============================================================================
// test_regs.cpp : software register header against the testbench map
// ============================================================================

#include <cstdint>
#include <string>

#include "../../sw/jx_regs.h"
#include "../tb/jx_tb_regs.h"
#include "test_check.h"

using namespace tb;

namespace {

// ----------------------------------------------------------------------------
// Addresses
// ----------------------------------------------------------------------------
static_assert(JX_ID == kRegId, "ID");
static_assert(JX_CTRL == kRegCtrl, "CTRL");
static_assert(JX_AGE == kRegAge, "AGE");
static_assert(JX_OUT_LIMIT == kRegOutLimit, "OUT_LIMIT");
static_assert(JX_LOSS_TIMEOUT == kRegLossTimeout, "LOSS_TIMEOUT");
static_assert(JX_SLOT_CTRL == kRegSlotCtrl, "SLOT_CTRL");
static_assert(JX_STATUS == kRegStatus, "STATUS");
static_assert(JX_GT_COMMIT == kRegGtCommit, "GT_COMMIT");
static_assert(JX_INT_STATUS == kRegIntStatus, "INT_STATUS");
static_assert(JX_INT_ENABLE == kRegIntEnable, "INT_ENABLE");
static_assert(JX_ECC_LOG == kRegEccLog, "ECC_LOG");
static_assert(JX_ECC_INJECT == kRegEccInject, "ECC_INJECT");
static_assert(JX_CNT_MISALIGN == kRegCntMisalign, "CNT_MISALIGN");
static_assert(JX_CNT_STRETCH == kRegCntStretch, "CNT_STRETCH");
static_assert(JX_CNT_HOLD == kRegCntHold, "CNT_HOLD");
static_assert(JX_CNT_ECC_CORR == kRegCntEccCorr, "CNT_ECC_CORR");
static_assert(JX_CNT_ECC_UNCORR == kRegCntEccUncorr, "CNT_ECC_UNCORR");

constexpr uint32_t port_addr(uint32_t port, uint32_t offset) { return kPortBase + kPortStride * port + offset; }

constexpr bool port_blocks_match() {
  for (uint32_t p = 0; p < 16; ++p) {
    if (JX_PORT_BASE(p) != port_addr(p, 0)) return false;
    if (JX_PORT_CFG(p) != port_addr(p, kPortCfg)) return false;
    if (JX_PORT_LIMIT(p) != port_addr(p, kPortLimit)) return false;
    if (JX_XOFF_THRESH(p) != port_addr(p, kPortXoff)) return false;
    if (JX_EG_WEIGHT(p) != port_addr(p, kPortWeight)) return false;
    if (JX_EG_CREDIT(p) != port_addr(p, kPortCredit)) return false;
    if (JX_PORT_STATUS(p) != port_addr(p, kPortStatus)) return false;
    if (JX_CNT_ADMIT_H(p) != port_addr(p, kCntAdmitH)) return false;
    if (JX_CNT_ADMIT_L(p) != port_addr(p, kCntAdmitL)) return false;
    if (JX_CNT_DROP_H(p) != port_addr(p, kCntDropH)) return false;
    if (JX_CNT_DROP_L(p) != port_addr(p, kCntDropL)) return false;
    if (JX_CNT_DROP_ERR(p) != port_addr(p, kCntDropErr)) return false;
    if (JX_CNT_TX_H(p) != port_addr(p, kCntTxH)) return false;
    if (JX_CNT_TX_L(p) != port_addr(p, kCntTxL)) return false;
    if (JX_CNT_LOSS(p) != port_addr(p, kCntLoss)) return false;
  }
  return true;
}
static_assert(port_blocks_match(), "port register blocks");

static_assert(JX_GROUPS == kGroups, "group count");
static_assert(JX_GT_SHADOW(0) == kGroupShadow && JX_GT_SHADOW(kGroups - 1) == kGroupShadow + 4 * (kGroups - 1),
              "shadow window");
static_assert(JX_GT_ACTIVE(0) == kGroupActive && JX_GT_ACTIVE(kGroups - 1) == kGroupActive + 4 * (kGroups - 1),
              "active window");
static_assert(JX_GT_ACTIVE(kGroups - 1) + 4 == kMapEnd, "end of the map");

// ----------------------------------------------------------------------------
// Field positions
// ----------------------------------------------------------------------------
static_assert((JX_FIELD_MASK(JX_CTRL_AGE_ENABLE) | JX_FIELD_MASK(JX_CTRL_CONG_SHIFT)) == kCtrlMask, "CTRL fields");
static_assert((JX_FIELD_MASK(JX_AGE_AGE_LIMIT) | JX_FIELD_MASK(JX_AGE_HOLD_LIMIT)) == kAgeMask, "AGE fields");
static_assert((JX_FIELD_MASK(JX_OUT_LIMIT_HIGH) | JX_FIELD_MASK(JX_OUT_LIMIT_LOW)) == kOutLimitMask,
              "OUT_LIMIT fields");
static_assert(JX_FIELD_MASK(JX_LOSS_TIMEOUT_CYCLES) == kLossTimeoutMask, "LOSS_TIMEOUT field");
static_assert(JX_FIELD_MASK(JX_SLOT_CTRL_LOCK_REQ) == kSlotCtrlLockReq, "SLOT_CTRL.lock_req");
static_assert((JX_FIELD_MASK(JX_SLOT_CTRL_AUTO_REALIGN) | JX_FIELD_MASK(JX_SLOT_CTRL_REALIGN_COUNT)) ==
                  kSlotCtrlMask,
              "SLOT_CTRL fields");
static_assert((JX_FIELD_MASK(JX_STATUS_LOCKED) | JX_FIELD_MASK(JX_STATUS_COMMIT_BUSY) |
               JX_FIELD_MASK(JX_STATUS_INIT_BUSY) | JX_FIELD_MASK(JX_STATUS_FATAL)) == kStatusMask,
              "STATUS fields");
static_assert((JX_FIELD_MASK(JX_STATUS_COMMIT_BUSY) | JX_FIELD_MASK(JX_STATUS_INIT_BUSY)) == kStatusBusyBits,
              "STATUS busy bits");
static_assert(JX_FIELD_MASK(JX_STATUS_FATAL) == kStatusFatal, "STATUS.fatal");
static_assert(JX_FIELD_MASK(JX_GT_COMMIT_GO) == kGtCommitGo, "GT_COMMIT");

static_assert(JX_INT_ECC_CORR == kIntEccCorr && JX_INT_ECC_UNCORR == kIntEccUncorr && JX_INT_FATAL == kIntFatal,
              "ECC causes");
static_assert(JX_INT_KILL == kIntKill && JX_INT_LOSS == kIntLossTimeout && JX_INT_LATE == kIntLate, "loss causes");
static_assert(JX_INT_MISALIGN == kIntMisalign && JX_INT_STRETCH == kIntStretch, "slot causes");
static_assert(JX_INT_HOLD == kIntAgeHold && JX_INT_DROP == kIntDrop, "hold and drop causes");
static_assert(JX_INT_ALL == kIntCauses, "all causes");

static_assert(JX_FIELD_MASK(JX_ECC_LOG_SOURCE) == kEccLogSource, "ECC_LOG.source");
static_assert(JX_FIELD_MASK(JX_ECC_LOG_UNCORR) == kEccLogUncorr, "ECC_LOG.uncorr");
static_assert(JX_FIELD_MASK(JX_ECC_LOG_FATAL) == kEccLogFatal, "ECC_LOG.fatal");
static_assert(JX_FIELD_MASK(JX_ECC_LOG_VALID) == kEccLogValid, "ECC_LOG.valid");
static_assert((kEccLogSource | kEccLogUncorr | kEccLogFatal | kEccLogValid) == kEccLogMask, "ECC_LOG fields");

static_assert(JX_ECC_INJECT_TARGET_SHIFT == 0 && JX_ECC_INJECT_TARGET_MASK == 0xFFu, "ECC_INJECT.target");
static_assert(JX_FIELD_MASK(JX_ECC_INJECT_DOUBLE) == kInjectDouble, "ECC_INJECT.double");
static_assert(JX_ECC_INJECT_ARRAY_SHIFT == kInjectArrayShift, "ECC_INJECT.array");
static_assert(JX_ECC_INJECT_PATTERN_SHIFT == kInjectPatternShift, "ECC_INJECT.pattern");
static_assert((JX_FIELD_MASK(JX_ECC_INJECT_TARGET) | JX_FIELD_MASK(JX_ECC_INJECT_DOUBLE) |
               JX_FIELD_MASK(JX_ECC_INJECT_ARRAY) | JX_FIELD_MASK(JX_ECC_INJECT_PATTERN)) == kEccInjectMask,
              "ECC_INJECT fields");
static_assert(JX_ECC_ARRAY_DATA == kArrayData && JX_ECC_ARRAY_DESC == kArrayDesc && JX_ECC_ARRAY_LINK == kArrayLink &&
                  JX_ECC_ARRAY_FREE == kArrayFree && JX_ECC_ARRAY_COPY == kArraySecond,
              "ECC arrays");
static_assert(JX_ECC_ID_GROUP_TABLE == kEccTargetGroup && JX_ECC_ID_INPUT_BUF(3) == kEccTargetInput + 3 &&
                  JX_ECC_ID_MID_BUF(3) == kEccTargetMid + 3 && JX_ECC_ID_OUTPUT_BUF(3) == kEccTargetOutput + 3,
              "ECC ids");
static_assert((JX_FIELD_SET(JX_ECC_INJECT_TARGET, 0x31u) | JX_FIELD_SET(JX_ECC_INJECT_ARRAY, kArrayLink) |
               JX_FIELD_SET(JX_ECC_INJECT_PATTERN, kPatternDouble)) == ecc_inject(0x31u, kArrayLink, kPatternDouble),
              "ECC_INJECT word");

static_assert((JX_FIELD_MASK(JX_PORT_CFG_ENABLE) | JX_FIELD_MASK(JX_PORT_CFG_CLASS_MAP)) == kPortCfgMask,
              "PORT_CFG fields");
static_assert(JX_FIELD_MASK(JX_PORT_CFG_ENABLE) == kPortCfgEnable && JX_PORT_CFG_CLASS_MAP_SHIFT == kClassMapShift,
              "PORT_CFG positions");
static_assert((JX_FIELD_MASK(JX_PORT_LIMIT_PORT) | JX_FIELD_MASK(JX_PORT_LIMIT_HIGH) |
               JX_FIELD_MASK(JX_PORT_LIMIT_LOW)) == kPortLimitMask,
              "PORT_LIMIT fields");
static_assert(JX_PORT_LIMIT_HIGH_SHIFT == kLimitHighShift && JX_PORT_LIMIT_LOW_SHIFT == kLimitLowShift,
              "PORT_LIMIT positions");
static_assert((JX_FIELD_MASK(JX_XOFF_THRESH_HIGH_ON) | JX_FIELD_MASK(JX_XOFF_THRESH_HIGH_OFF) |
               JX_FIELD_MASK(JX_XOFF_THRESH_LOW_ON) | JX_FIELD_MASK(JX_XOFF_THRESH_LOW_OFF)) == kXoffThreshMask,
              "XOFF_THRESH fields");
static_assert(JX_FIELD_MASK(JX_EG_WEIGHT_WEIGHT) == kWeightMask, "EG_WEIGHT field");
static_assert((JX_FIELD_MASK(JX_EG_CREDIT_HIGH) | JX_FIELD_MASK(JX_EG_CREDIT_LOW)) == kCreditMask,
              "EG_CREDIT fields");
static_assert(JX_EG_CREDIT_LOW_SHIFT == kCreditLowShift, "EG_CREDIT.low");
static_assert(JX_FIELD_MASK(JX_PORT_STATUS_XOFF) == kPortStatusMask, "PORT_STATUS field");

// ----------------------------------------------------------------------------
// Reset values
// ----------------------------------------------------------------------------
static_assert(JX_ID_VALUE(4) == kIdBase + 4 && JX_ID_VALUE(16) == kIdBase + 16, "ID");
static_assert(JX_CTRL_RESET == kCtrlReset, "CTRL reset");
static_assert(JX_AGE_RESET == kAgeReset, "AGE reset");
static_assert(JX_OUT_LIMIT_RESET == kOutLimitReset, "OUT_LIMIT reset");
static_assert(JX_LOSS_TIMEOUT_RESET == kLossTimeoutReset, "LOSS_TIMEOUT reset");
static_assert(JX_SLOT_CTRL_RESET == kSlotCtrlReset, "SLOT_CTRL reset");
static_assert(JX_PORT_CFG_RESET == kPortCfgReset, "PORT_CFG reset");
static_assert(JX_PORT_LIMIT_RESET == kPortLimitReset, "PORT_LIMIT reset");
static_assert(JX_XOFF_THRESH_RESET == kXoffThreshReset, "XOFF_THRESH reset");
static_assert(JX_EG_WEIGHT_RESET == kWeightReset, "EG_WEIGHT reset");

// Reset values fit their fields
constexpr bool resets_in_fields() {
  for (const RegSpec& r : kGlobalRegs) {
    if ((r.reset & ~r.mask) != 0 || (r.pulse & r.mask) != 0) return false;
  }
  for (const RegSpec& r : kPortRegs) {
    if ((r.reset & ~r.mask) != 0 || (r.pulse & r.mask) != 0) return false;
  }
  return true;
}
static_assert(resets_in_fields(), "reset values outside their fields");

}  // namespace

int main() {
  // Field helpers at run time, on values that cross every field boundary
  using jx_test::check_eq;
  check_eq(JX_FIELD_GET(JX_AGE_HOLD_LIMIT, JX_AGE_RESET), 64, "AGE.hold_limit reset");
  check_eq(JX_FIELD_GET(JX_AGE_AGE_LIMIT, JX_AGE_RESET), 256, "AGE.age_limit reset");
  check_eq(JX_FIELD_GET(JX_CTRL_CONG_SHIFT, JX_CTRL_RESET), 2, "CTRL.cong_shift reset");
  check_eq(JX_FIELD_GET(JX_SLOT_CTRL_REALIGN_COUNT, JX_SLOT_CTRL_RESET), 2, "SLOT_CTRL.realign_count reset");
  check_eq(JX_FIELD_GET(JX_PORT_CFG_CLASS_MAP, JX_PORT_CFG_RESET), 0x0F, "PORT_CFG.class_map reset");
  check_eq(JX_FIELD_GET(JX_PORT_LIMIT_LOW, JX_PORT_LIMIT_RESET), 128, "PORT_LIMIT.low reset");
  check_eq(JX_FIELD_GET(JX_XOFF_THRESH_LOW_OFF, JX_XOFF_THRESH_RESET), 64, "XOFF_THRESH.low_off reset");
  check_eq(JX_FIELD_GET(JX_XOFF_THRESH_HIGH_ON, JX_XOFF_THRESH_RESET), 96, "XOFF_THRESH.high_on reset");
  check_eq(JX_FIELD_GET(JX_OUT_LIMIT_LOW, JX_OUT_LIMIT_RESET), 126, "OUT_LIMIT.low reset");
  check_eq(JX_FIELD_GET(JX_LOSS_TIMEOUT_CYCLES, JX_LOSS_TIMEOUT_RESET), 4096, "LOSS_TIMEOUT reset");
  check_eq(JX_FIELD_GET(JX_EG_WEIGHT_WEIGHT, JX_EG_WEIGHT_RESET), 32, "EG_WEIGHT reset");
  check_eq(JX_FIELD_SET(JX_EG_CREDIT_LOW, 0x1FFu), 0xFF00, "EG_CREDIT.low clipped to its field");
  check_eq(static_cast<long>(sizeof(kGlobalRegs) / sizeof(kGlobalRegs[0])), 17, "global registers listed");
  check_eq(static_cast<long>(sizeof(kPortRegs) / sizeof(kPortRegs[0])), 14, "port registers listed");
  return jx_test::summary();
}
