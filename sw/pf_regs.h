#ifndef PF_REGS_H
#define PF_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define PF_ID                   0x000u
#define PF_BUILD0               0x004u
#define PF_BUILD1               0x008u
#define PF_LATENCY              0x00Cu
#define PF_ROUND                0x010u
#define PF_GROUP_OWNER          0x014u
#define PF_GROUP_STATE          0x018u
#define PF_GLOBAL_STATUS        0x01Cu
#define PF_GLOBAL_IRQ_MASK      0x020u
#define PF_IRQ_PENDING          0x024u
#define PF_BAD_TDEST_COUNT      0x028u

#define PF_ID_VALUE             0x50460001u

#define PF_BUILD0_P_SHIFT               0
#define PF_BUILD0_P_MASK                0x000000FFu
#define PF_BUILD0_CONTEXTS_SHIFT        8
#define PF_BUILD0_CONTEXTS_MASK         0x0000FF00u
#define PF_BUILD0_TAPS_SHIFT            16
#define PF_BUILD0_TAPS_MASK             0x00FF0000u
#define PF_BUILD0_PHASES_SHIFT          24
#define PF_BUILD0_PHASES_MASK           0xFF000000u

#define PF_BUILD1_EGRESS_DEPTH_SHIFT    0
#define PF_BUILD1_EGRESS_DEPTH_MASK     0x0000000Fu
#define PF_BUILD1_INGRESS_DEPTH_SHIFT   4
#define PF_BUILD1_INGRESS_DEPTH_MASK    0x000000F0u
#define PF_BUILD1_PENDING_SHIFT         8
#define PF_BUILD1_PENDING_MASK          0x00000F00u
#define PF_BUILD1_M_SHIFT               12  /* update delay in 8-cycle periods */
#define PF_BUILD1_M_MASK                0x0000F000u
#define PF_BUILD1_S_SHIFT               16
#define PF_BUILD1_S_MASK                0x000F0000u
#define PF_BUILD1_FORMATS_SHIFT         20
#define PF_BUILD1_FORMATS_MASK          0x00F00000u

#define PF_LATENCY_L_SHIFT              0
#define PF_LATENCY_L_MASK               0x000000FFu

#define PF_ROUND_SLOT_SHIFT             0
#define PF_ROUND_SLOT_MASK              0x0000001Fu
#define PF_ROUND_COUNT_SHIFT            8
#define PF_ROUND_COUNT_MASK             0xFFFFFF00u

#define PF_GROUPS                       8
#define PF_GROUP_OWNER_SHIFT(g)         (4 * (g))
#define PF_GROUP_OWNER_MASK(g)          (0xFu << PF_GROUP_OWNER_SHIFT(g))

#define PF_GROUP_STATE_HELD_SHIFT       0
#define PF_GROUP_STATE_HELD_MASK        0x000000FFu
#define PF_GROUP_STATE_DRAINING_SHIFT   8
#define PF_GROUP_STATE_DRAINING_MASK    0x0000FF00u

#define PF_GLOBAL_STATUS_BAD_TDEST      0x00000001u
#define PF_GLOBAL_IRQ_MASK_BAD_TDEST    0x00000001u

#define PF_IRQ_PENDING_CTX(c)           (1u << (c))
#define PF_IRQ_PENDING_CTX_MASK         0x0000FFFFu
#define PF_IRQ_PENDING_GLOBAL           0x80000000u

#define PF_COUNT_MASK                   0x0000FFFFu

/* CONTEXT REGISTERS */
#define PF_CTX_BASE(c)          (0x100u + 0x80u * (c))

#define PF_CFG0                 0x00u
#define PF_CFG1                 0x04u
#define PF_CFG2                 0x08u
#define PF_CFG3                 0x0Cu
#define PF_CONTROL              0x10u
#define PF_STATUS               0x14u
#define PF_IRQ_MASK             0x18u
#define PF_LIVE                 0x1Cu
#define PF_ACT_CFG0             0x20u
#define PF_ACT_CFG1             0x24u
#define PF_ACT_CFG2             0x28u
#define PF_ACT_CFG3             0x2Cu
#define PF_CNT_DROP             0x30u
#define PF_CNT_UNDERRUN         0x34u
#define PF_CNT_OVERFLOW         0x38u
#define PF_CNT_SLIP             0x3Cu
#define PF_CNT_LOSS             0x40u
#define PF_CNT_RESET_DROP       0x44u
#define PF_CNT_BLOCKS           0x48u

#define PF_CTX_REG(c, offset)   (PF_CTX_BASE(c) + (offset))

/* Reset values of the shadow and active configuration */
#define PF_CFG0_RESET           0x10000001u
#define PF_CFG1_RESET           0x00408C44u
#define PF_CFG2_RESET           0x00800080u
#define PF_CFG3_RESET           0x00000018u

#define PF_CFG0_FORMAT_SHIFT            0
#define PF_CFG0_FORMAT_MASK             0x00000003u
#define PF_CFG0_GROUPS_SHIFT            4
#define PF_CFG0_GROUPS_MASK             0x000000F0u
#define PF_CFG0_PILOT_PERIOD_SHIFT      8
#define PF_CFG0_PILOT_PERIOD_MASK       0x0001FF00u
#define PF_CFG0_LLR_WIDTH4_SHIFT        20
#define PF_CFG0_LLR_WIDTH4_MASK         0x00100000u
#define PF_CFG0_LLR_SCALE_SHIFT         24
#define PF_CFG0_LLR_SCALE_MASK          0xFF000000u

#define PF_FORMAT_BPSK                  0u
#define PF_FORMAT_QPSK                  1u
#define PF_FORMAT_8QAM                  2u
#define PF_FORMAT_16QAM                 3u

#define PF_CFG1_UPD_LOG2_SHIFT          0
#define PF_CFG1_UPD_LOG2_MASK           0x00000007u
#define PF_CFG1_MU_CMA_HALF_SHIFT       3
#define PF_CFG1_MU_CMA_HALF_MASK        0x00000008u
#define PF_CFG1_MU_CMA_SHIFT            4
#define PF_CFG1_MU_CMA_MASK             0x000001F0u
#define PF_CFG1_MU_DD_HALF_SHIFT        9
#define PF_CFG1_MU_DD_HALF_MASK         0x00000200u
#define PF_CFG1_MU_DD_SHIFT             10
#define PF_CFG1_MU_DD_MASK              0x00007C00u
#define PF_CFG1_ADAPT_EN_SHIFT          15
#define PF_CFG1_ADAPT_EN_MASK           0x00008000u
#define PF_CFG1_CMA_PERIODS_SHIFT       16
#define PF_CFG1_CMA_PERIODS_MASK        0x0FFF0000u

#define PF_CFG2_CMA_RADIUS_SHIFT        0
#define PF_CFG2_CMA_RADIUS_MASK         0x0000FFFFu
#define PF_CFG2_SYM_LEVEL_SHIFT         16
#define PF_CFG2_SYM_LEVEL_MASK          0x07FF0000u

#define PF_CFG3_FOE_ALPHA_SHIFT         0
#define PF_CFG3_FOE_ALPHA_MASK          0x0000000Fu
#define PF_CFG3_FOE_EN_SHIFT            4
#define PF_CFG3_FOE_EN_MASK             0x00000010u

#define PF_CONTROL_COMMIT               0x00000001u
#define PF_CONTROL_SOFT_RESET           0x00000002u

/* STATUS and IRQ_MASK bits */
#define PF_STATUS_INGRESS_DROP          0x00000001u
#define PF_STATUS_UNDERRUN              0x00000002u
#define PF_STATUS_EGRESS_OVERFLOW       0x00000004u
#define PF_STATUS_COMMIT_REJECT         0x00000008u
#define PF_STATUS_LOCK_ACQUIRED         0x00000010u
#define PF_STATUS_LOCK_LOST             0x00000020u
#define PF_STATUS_SLIP                  0x00000040u
#define PF_STATUS_RESET_DROP            0x00000080u
#define PF_STATUS_MASK                  0x000000FFu

#define PF_LIVE_DRAINING                0x00000001u
#define PF_LIVE_LOCKED                  0x00000002u
#define PF_LIVE_SWAPPED                 0x00000004u
#define PF_LIVE_DD_MODE                 0x00000008u
#define PF_LIVE_EPOCH_SHIFT             8
#define PF_LIVE_EPOCH_MASK              0x0000FF00u
#define PF_LIVE_GEN_SHIFT               16
#define PF_LIVE_GEN_MASK                0x000F0000u
#define PF_LIVE_DELAY_SHIFT             24  /* D = M * groups blocks, at most 48 */
#define PF_LIVE_DELAY_MASK              0x7F000000u

#define PF_FIELD_GET(reg, name)         (((reg) & name##_MASK) >> name##_SHIFT)
#define PF_FIELD_SET(name, value)       (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

#endif
