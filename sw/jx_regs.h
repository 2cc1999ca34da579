/* ==========================================================================
 * jx_regs.h : Jiuhua-XBAR register map
 * ========================================================================== */

#ifndef JX_REGS_H
#define JX_REGS_H

/* Field helpers */
#define JX_FIELD_MASK(name)                    (name##_MASK << name##_SHIFT)
#define JX_FIELD_GET(name, reg)                (((reg) >> name##_SHIFT) & name##_MASK)
#define JX_FIELD_SET(name, value)              (((value) & name##_MASK) << name##_SHIFT)

/* --------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */
#define JX_ID                                  0x0000u
#define JX_ID_VALUE(num_ports)                 (0x4A580100u + (num_ports))

#define JX_CTRL                                0x0004u
#define JX_CTRL_AGE_ENABLE_SHIFT               0
#define JX_CTRL_AGE_ENABLE_MASK                0x1u
#define JX_CTRL_CONG_SHIFT_SHIFT               4
#define JX_CTRL_CONG_SHIFT_MASK                0x7u

#define JX_AGE                                 0x0008u
#define JX_AGE_AGE_LIMIT_SHIFT                 0
#define JX_AGE_AGE_LIMIT_MASK                  0xFFFu
#define JX_AGE_HOLD_LIMIT_SHIFT                16
#define JX_AGE_HOLD_LIMIT_MASK                 0xFFFu

#define JX_OUT_LIMIT                           0x000Cu
#define JX_OUT_LIMIT_HIGH_SHIFT                0
#define JX_OUT_LIMIT_HIGH_MASK                 0x7Fu
#define JX_OUT_LIMIT_LOW_SHIFT                 8
#define JX_OUT_LIMIT_LOW_MASK                  0x7Fu

#define JX_LOSS_TIMEOUT                        0x0010u
#define JX_LOSS_TIMEOUT_CYCLES_SHIFT           0
#define JX_LOSS_TIMEOUT_CYCLES_MASK            0xFFFFu

#define JX_SLOT_CTRL                           0x0014u
#define JX_SLOT_CTRL_LOCK_REQ_SHIFT            0
#define JX_SLOT_CTRL_LOCK_REQ_MASK             0x1u
#define JX_SLOT_CTRL_AUTO_REALIGN_SHIFT        1
#define JX_SLOT_CTRL_AUTO_REALIGN_MASK         0x1u
#define JX_SLOT_CTRL_REALIGN_COUNT_SHIFT       4
#define JX_SLOT_CTRL_REALIGN_COUNT_MASK        0xFu

#define JX_STATUS                              0x0018u
#define JX_STATUS_LOCKED_SHIFT                 0
#define JX_STATUS_LOCKED_MASK                  0x1u
#define JX_STATUS_COMMIT_BUSY_SHIFT            1
#define JX_STATUS_COMMIT_BUSY_MASK             0x1u
#define JX_STATUS_INIT_BUSY_SHIFT              2
#define JX_STATUS_INIT_BUSY_MASK               0x1u
#define JX_STATUS_FATAL_SHIFT                  3
#define JX_STATUS_FATAL_MASK                   0x1u

#define JX_GT_COMMIT                           0x001Cu
#define JX_GT_COMMIT_GO_SHIFT                  0
#define JX_GT_COMMIT_GO_MASK                   0x1u

#define JX_INT_STATUS                          0x0020u
#define JX_INT_ENABLE                          0x0024u
#define JX_INT_ECC_CORR                        (1u << 0)
#define JX_INT_ECC_UNCORR                      (1u << 1)
#define JX_INT_FATAL                           (1u << 2)
#define JX_INT_KILL                            (1u << 3)
#define JX_INT_LOSS                            (1u << 4)
#define JX_INT_LATE                            (1u << 5)
#define JX_INT_MISALIGN                        (1u << 6)
#define JX_INT_STRETCH                         (1u << 7)
#define JX_INT_HOLD                            (1u << 8)
#define JX_INT_DROP                            (1u << 9)
#define JX_INT_ALL                             0x3FFu

#define JX_ECC_LOG                             0x0028u
#define JX_ECC_LOG_SOURCE_SHIFT                0
#define JX_ECC_LOG_SOURCE_MASK                 0xFFu
#define JX_ECC_LOG_UNCORR_SHIFT                8
#define JX_ECC_LOG_UNCORR_MASK                 0x1u
#define JX_ECC_LOG_FATAL_SHIFT                 9
#define JX_ECC_LOG_FATAL_MASK                  0x1u
#define JX_ECC_LOG_VALID_SHIFT                 31
#define JX_ECC_LOG_VALID_MASK                  0x1u

#define JX_ECC_INJECT                          0x002Cu
#define JX_ECC_INJECT_TARGET_SHIFT             0
#define JX_ECC_INJECT_TARGET_MASK              0xFFu
#define JX_ECC_INJECT_DOUBLE_SHIFT             8
#define JX_ECC_INJECT_DOUBLE_MASK              0x1u
#define JX_ECC_INJECT_ARRAY_SHIFT              9
#define JX_ECC_INJECT_ARRAY_MASK               0x7u
#define JX_ECC_INJECT_PATTERN_SHIFT            16
#define JX_ECC_INJECT_PATTERN_MASK             0xFFu

/* ECC injection arrays. The group table has array 0 only, the input and
 * middle buffers have arrays 0 to 4, and the output buffers have arrays 0, 2
 * and 3. Any other array of a target fails with pslverr. */
#define JX_ECC_ARRAY_DATA                      0u
#define JX_ECC_ARRAY_DESC                      1u
#define JX_ECC_ARRAY_LINK                      2u
#define JX_ECC_ARRAY_FREE                      3u
#define JX_ECC_ARRAY_COPY                      4u

/* ECC source and injection target ids */
#define JX_ECC_ID_GROUP_TABLE                  0x00u
#define JX_ECC_ID_INPUT_BUF(p)                 (0x10u + (p))
#define JX_ECC_ID_MID_BUF(m)                   (0x20u + (m))
#define JX_ECC_ID_OUTPUT_BUF(o)                (0x30u + (o))

#define JX_CNT_MISALIGN                        0x0030u
#define JX_CNT_STRETCH                         0x0034u
#define JX_CNT_HOLD                            0x0038u
#define JX_CNT_ECC_CORR                        0x003Cu
#define JX_CNT_ECC_UNCORR                      0x0040u

/* --------------------------------------------------------------------------
 * Per-port registers
 * -------------------------------------------------------------------------- */
#define JX_PORT_BASE(p)                        (0x0100u + 0x40u * (p))

#define JX_PORT_CFG(p)                         (JX_PORT_BASE(p) + 0x00u)
#define JX_PORT_CFG_ENABLE_SHIFT               0
#define JX_PORT_CFG_ENABLE_MASK                0x1u
#define JX_PORT_CFG_CLASS_MAP_SHIFT            8
#define JX_PORT_CFG_CLASS_MAP_MASK             0xFFu

#define JX_PORT_LIMIT(p)                       (JX_PORT_BASE(p) + 0x04u)
#define JX_PORT_LIMIT_PORT_SHIFT               0
#define JX_PORT_LIMIT_PORT_MASK                0xFFu
#define JX_PORT_LIMIT_HIGH_SHIFT               8
#define JX_PORT_LIMIT_HIGH_MASK                0xFFu
#define JX_PORT_LIMIT_LOW_SHIFT                16
#define JX_PORT_LIMIT_LOW_MASK                 0xFFu

#define JX_XOFF_THRESH(p)                      (JX_PORT_BASE(p) + 0x08u)
#define JX_XOFF_THRESH_HIGH_ON_SHIFT           0
#define JX_XOFF_THRESH_HIGH_ON_MASK            0xFFu
#define JX_XOFF_THRESH_HIGH_OFF_SHIFT          8
#define JX_XOFF_THRESH_HIGH_OFF_MASK           0xFFu
#define JX_XOFF_THRESH_LOW_ON_SHIFT            16
#define JX_XOFF_THRESH_LOW_ON_MASK             0xFFu
#define JX_XOFF_THRESH_LOW_OFF_SHIFT           24
#define JX_XOFF_THRESH_LOW_OFF_MASK            0xFFu

#define JX_EG_WEIGHT(p)                        (JX_PORT_BASE(p) + 0x0Cu)
#define JX_EG_WEIGHT_WEIGHT_SHIFT              0
#define JX_EG_WEIGHT_WEIGHT_MASK               0xFFu

#define JX_EG_CREDIT(p)                        (JX_PORT_BASE(p) + 0x10u)
#define JX_EG_CREDIT_HIGH_SHIFT                0
#define JX_EG_CREDIT_HIGH_MASK                 0xFFu
#define JX_EG_CREDIT_LOW_SHIFT                 8
#define JX_EG_CREDIT_LOW_MASK                  0xFFu

#define JX_PORT_STATUS(p)                      (JX_PORT_BASE(p) + 0x14u)
#define JX_PORT_STATUS_XOFF_SHIFT              0
#define JX_PORT_STATUS_XOFF_MASK               0x3u

#define JX_CNT_ADMIT_H(p)                      (JX_PORT_BASE(p) + 0x20u)
#define JX_CNT_ADMIT_L(p)                      (JX_PORT_BASE(p) + 0x24u)
#define JX_CNT_DROP_H(p)                       (JX_PORT_BASE(p) + 0x28u)
#define JX_CNT_DROP_L(p)                       (JX_PORT_BASE(p) + 0x2Cu)
#define JX_CNT_DROP_ERR(p)                     (JX_PORT_BASE(p) + 0x30u)
#define JX_CNT_TX_H(p)                         (JX_PORT_BASE(p) + 0x34u)
#define JX_CNT_TX_L(p)                         (JX_PORT_BASE(p) + 0x38u)
#define JX_CNT_LOSS(p)                         (JX_PORT_BASE(p) + 0x3Cu)

/* --------------------------------------------------------------------------
 * Group table windows
 * -------------------------------------------------------------------------- */
#define JX_GROUPS                              4096u
#define JX_GT_SHADOW(g)                        (0x4000u + 4u * (g))
#define JX_GT_ACTIVE(g)                        (0x8000u + 4u * (g))

/* --------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define JX_CTRL_RESET                          0x00000020u
#define JX_AGE_RESET                           0x00400100u
#define JX_OUT_LIMIT_RESET                     0x00007E7Eu
#define JX_LOSS_TIMEOUT_RESET                  0x00001000u
#define JX_SLOT_CTRL_RESET                     0x00000020u
#define JX_PORT_CFG_RESET                      0x00000F01u
#define JX_PORT_LIMIT_RESET                    0x00808080u
#define JX_XOFF_THRESH_RESET                   0x40604060u
#define JX_EG_WEIGHT_RESET                     0x00000020u

#endif /* JX_REGS_H */
