/* Kuskokwim register map */
#ifndef KUS_REGS_H
#define KUS_REGS_H

#include <stdint.h>

/* Identification */
#define KUS_ID                          0x0000u
#define KUS_ID_RESET                    0x4B550100u
#define KUS_ID_DESIGN_SHIFT             16u
#define KUS_ID_DESIGN_MASK              0xFFFF0000u
#define KUS_ID_MAJOR_SHIFT              8u
#define KUS_ID_MAJOR_MASK               0x0000FF00u
#define KUS_ID_MINOR_SHIFT              0u
#define KUS_ID_MINOR_MASK               0x000000FFu

#define KUS_BUILD                       0x0004u
#define KUS_BUILD_EN_ACS                (1u << 0)
#define KUS_BUILD_EN_ASPM_L1            (1u << 1)
#define KUS_BUILD_EN_CUT_THROUGH        (1u << 2)

/* Global controls */
#define KUS_GLOBAL_CTRL                 0x0010u
#define KUS_GLOBAL_CTRL_RESET           0x00000107u
#define KUS_GLOBAL_CTRL_SCALED_FC_EN    (1u << 0)
#define KUS_GLOBAL_CTRL_ACS_EN          (1u << 1)
#define KUS_GLOBAL_CTRL_CT_EN           (1u << 2)
#define KUS_GLOBAL_CTRL_CT_MARGIN_SHIFT 8u
#define KUS_GLOBAL_CTRL_CT_MARGIN_MASK  0x00001F00u

/* Timer limits, core clock cycles */
#define KUS_REPLAY_TIMER                0x0020u
#define KUS_ACKNAK_LATENCY              0x0024u
#define KUS_FC_INIT_PERIOD              0x0028u
#define KUS_FC_UPDATE_PERIOD            0x002Cu
#define KUS_L1_IDLE                     0x0030u
#define KUS_TIMER_MASK                  0x0000FFFFu
#define KUS_REPLAY_TIMER_RESET          900u
#define KUS_ACKNAK_LATENCY_RESET        60u
#define KUS_FC_INIT_PERIOD_RESET        1200u
#define KUS_FC_UPDATE_PERIOD_RESET      60u
#define KUS_L1_IDLE_RESET               6000u

/* Re-bifurcation drain timeout, units of 1,024 core clock cycles */
#define KUS_BIF_DRAIN_LIMIT             0x0034u
#define KUS_BIF_DRAIN_LIMIT_RESET       18750u

/* Interrupts */
#define KUS_IRQ_STATUS                  0x0040u
#define KUS_IRQ_ENABLE                  0x0044u
#define KUS_IRQ_PORT_ERR_SHIFT          0u
#define KUS_IRQ_PORT_ERR_MASK           0x000001FFu
#define KUS_IRQ_PORT_ERR(p)             (1u << (p))
#define KUS_IRQ_CONTAIN_EVENT_SHIFT     9u
#define KUS_IRQ_CONTAIN_EVENT_MASK      0x0001FE00u
#define KUS_IRQ_CONTAIN_EVENT(p)        (1u << (8u + (p)))
#define KUS_IRQ_ACKNAK_LOG              (1u << 17)
#define KUS_IRQ_STACK_DONE_SHIFT        18u
#define KUS_IRQ_STACK_DONE_MASK         0x000C0000u
#define KUS_IRQ_STACK_DONE(n)           (1u << (17u + (n)))

/* Counters */
#define KUS_CNT_CLEAR                   0x0050u

/* Out-of-range Ack and Nak log */
#define KUS_ACKNAK_LOG                  0x0060u
#define KUS_ACKNAK_LOG_SEQ_SHIFT        0u
#define KUS_ACKNAK_LOG_SEQ_MASK         0x00000FFFu
#define KUS_ACKNAK_LOG_NAK              (1u << 12)
#define KUS_ACKNAK_LOG_PORT_SHIFT       16u
#define KUS_ACKNAK_LOG_PORT_MASK        0x000F0000u
#define KUS_ACKNAK_LOG_OVERFLOW         (1u << 30)
#define KUS_ACKNAK_LOG_VALID            (1u << 31)

/* Arbitration weights */
#define KUS_ARB_WEIGHT0                 0x0080u
#define KUS_ARB_WEIGHT1                 0x0084u
#define KUS_ARB_WEIGHT2                 0x0088u
#define KUS_ARB_WEIGHT(p)               (0x0080u + 4u * ((p) / 4u))
#define KUS_ARB_WEIGHT_SHIFT(p)         (8u * ((p) % 4u))
#define KUS_ARB_WEIGHT_MASK(p)          (0xFFu << KUS_ARB_WEIGHT_SHIFT(p))
#define KUS_ARB_WEIGHT01_RESET          0x20202020u
#define KUS_ARB_WEIGHT2_RESET           0x00002020u
#define KUS_ARB_WEIGHT_DEFAULT          32u

/* Containment, bit p for downstream port p */
#define KUS_CONTAIN_CTRL                0x00C0u
#define KUS_CONTAIN_TRIGGER             0x00C4u
#define KUS_CONTAIN_RELEASE             0x00C8u
#define KUS_CONTAIN_STATUS              0x00CCu
#define KUS_CONTAIN_REASON              0x00D0u
#define KUS_CONTAIN_PORT(p)             (1u << (p))
#define KUS_CONTAIN_PORTS_MASK          0x000001FEu
#define KUS_CONTAIN_CTRL_PRESENCE_EN(p) (1u << (p))
#define KUS_CONTAIN_CTRL_UNCOR_EN(p)    (1u << (16u + (p)))
#define KUS_CONTAIN_REASON_SHIFT(p)     (2u * ((p) - 1u))
#define KUS_CONTAIN_REASON_MASK(p)      (3u << KUS_CONTAIN_REASON_SHIFT(p))
#define KUS_CONTAIN_REASON_SOFTWARE     0u
#define KUS_CONTAIN_REASON_SURPRISE     1u
#define KUS_CONTAIN_REASON_PRESENCE     2u
#define KUS_CONTAIN_REASON_UNCOR        3u

/* Stacks 1 and 2 */
#define KUS_STACK_BASE(n)               (0x0100u + 0x20u * (n))
#define KUS_STACK_CTRL(n)               (KUS_STACK_BASE(n) + 0x00u)
#define KUS_STACK_STATUS(n)             (KUS_STACK_BASE(n) + 0x04u)
#define KUS_STACK_P_CREDIT(n)           (KUS_STACK_BASE(n) + 0x08u)
#define KUS_STACK_CPL_CREDIT(n)         (KUS_STACK_BASE(n) + 0x0Cu)
#define KUS_STACK_P_CREDIT_ACC(n)       (KUS_STACK_BASE(n) + 0x10u)
#define KUS_STACK_CPL_CREDIT_ACC(n)     (KUS_STACK_BASE(n) + 0x14u)

#define KUS_STACK_CTRL_BIF_MODE_SHIFT   0u
#define KUS_STACK_CTRL_BIF_MODE_MASK    0x00000003u
#define KUS_STACK_CTRL_APPLY            (1u << 8)
#define KUS_BIF_X16                     0u
#define KUS_BIF_X8                      1u
#define KUS_BIF_X4                      2u

#define KUS_STACK_STATUS_BUSY           (1u << 0)
#define KUS_STACK_STATUS_REFUSED        (1u << 1)
#define KUS_STACK_STATUS_TIMEOUT        (1u << 2)
#define KUS_STACK_STATUS_ACC_MODE_SHIFT 4u
#define KUS_STACK_STATUS_ACC_MODE_MASK  0x00000030u
#define KUS_STACK_STATUS_CUR_MODE_SHIFT 8u
#define KUS_STACK_STATUS_CUR_MODE_MASK  0x00000300u

#define KUS_CREDIT_HDR_SHIFT            0u
#define KUS_CREDIT_HDR_MASK             0x00000FFCu
#define KUS_CREDIT_DATA_SHIFT           16u
#define KUS_CREDIT_DATA_MASK            0xFFFC0000u
#define KUS_STACK_P_CREDIT_RESET        0x08000140u
#define KUS_STACK_CPL_CREDIT_RESET      0x04800140u
#define KUS_CREDIT_SUM_MAX              3840u
#define KUS_CREDIT_HDR_SUM_MAX          640u
#define KUS_CREDIT_HDR_MIN              4u
#define KUS_CREDIT_DATA_MIN             128u

/* Per-port registers, ports 0 to 8 */
#define KUS_PORT_BASE(p)                (0x0400u + 0x10u * (p))
#define KUS_PORT_ERR_STATUS(p)          (KUS_PORT_BASE(p) + 0x0u)
#define KUS_PORT_REPLAY_COUNT(p)        (KUS_PORT_BASE(p) + 0x4u)
#define KUS_PORT_NAK_COUNT(p)           (KUS_PORT_BASE(p) + 0x8u)
#define KUS_PORT_RX_FIFO_LOST(p)        (KUS_PORT_BASE(p) + 0xCu)

#define KUS_ERR_BAD_TLP                 (1u << 0)
#define KUS_ERR_BAD_DLLP                (1u << 1)
#define KUS_ERR_REPLAY_ROLLOVER         (1u << 2)
#define KUS_ERR_REPLAY_TIMEOUT          (1u << 3)
#define KUS_ERR_RX_OVERFLOW             (1u << 4)
#define KUS_ERR_MALFORMED               (1u << 5)
#define KUS_ERR_UNEXP_CPL               (1u << 6)
#define KUS_ERR_UR                      (1u << 7)
#define KUS_ERR_ACS_VIOLATION           (1u << 8)
#define KUS_ERR_SURPRISE_DOWN           (1u << 9)
#define KUS_ERR_DL_PROTOCOL             (1u << 10)
#define KUS_ERR_ACKNAK_RANGE            (1u << 11)
#define KUS_ERR_ALL                     0x00000FFFu

#define KUS_REPLAY_COUNT_MASK           0x0000FFFFu
#define KUS_ACKNAK_RANGE_COUNT_SHIFT    16u
#define KUS_ACKNAK_RANGE_COUNT_MASK     0xFFFF0000u
#define KUS_NAK_SENT_SHIFT              0u
#define KUS_NAK_SENT_MASK               0x0000FFFFu
#define KUS_NAK_RCVD_SHIFT              16u
#define KUS_NAK_RCVD_MASK               0xFFFF0000u
#define KUS_RX_FIFO_LOST_ROWS_SHIFT     0u
#define KUS_RX_FIFO_LOST_ROWS_MASK      0x0000FFFFu

/* Counts */
#define KUS_NUM_PORTS                   9u
#define KUS_NUM_DESTS                   10u
#define KUS_FIRST_DS_PORT               1u
#define KUS_LAST_DS_PORT                8u

static inline uint32_t kus_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
    return (value & mask) >> shift;
}

static inline uint32_t kus_field_put(uint32_t value, uint32_t mask, uint32_t shift, uint32_t field)
{
    return (value & ~mask) | ((field << shift) & mask);
}

#endif
