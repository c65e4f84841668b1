#ifndef PC_SWITCH_REGS_H
#define PC_SWITCH_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define PC_SW_ID                     0x000u
#define PC_SW_VERSION                0x004u
#define PC_SW_CTRL                   0x008u
#define PC_SW_IN_XOFF                0x010u
#define PC_SW_IN_XON                 0x014u
#define PC_SW_OUT_XOFF               0x018u
#define PC_SW_OUT_XON                0x01Cu
#define PC_SW_CREDIT_WINDOW          0x020u
#define PC_SW_REFRESH                0x024u
#define PC_SW_ACK_TIMEOUT            0x028u
#define PC_SW_HOL_TIMEOUT            0x02Cu
#define PC_SW_RETRAIN_LIMIT          0x030u
#define PC_SW_RESIDENCY              0x034u
#define PC_SW_IRQ_STATUS             0x040u
#define PC_SW_IRQ_ENABLE             0x044u
#define PC_SW_LINK_STATUS            0x048u
#define PC_SW_ERR_CAP                0x050u
#define PC_SW_ERR_INFO               0x054u

/* PER-PORT REGISTERS */
#define PC_SW_NPORT                  8u
#define PC_SW_PORT_CTRL(p)           (0x080u + 0x4u * (uint32_t)(p))
#define PC_SW_PORT_CNT_BASE(p)       (0x100u + 0x40u * (uint32_t)(p))
#define PC_SW_RX_PKTS(p)             (PC_SW_PORT_CNT_BASE(p) + 0x00u)
#define PC_SW_RX_BYTES(p)            (PC_SW_PORT_CNT_BASE(p) + 0x04u)
#define PC_SW_TX_PKTS(p)             (PC_SW_PORT_CNT_BASE(p) + 0x08u)
#define PC_SW_TX_BYTES(p)            (PC_SW_PORT_CNT_BASE(p) + 0x0Cu)
#define PC_SW_RX_DISCARDS(p)         (PC_SW_PORT_CNT_BASE(p) + 0x10u)
#define PC_SW_IN_DROPS(p)            (PC_SW_PORT_CNT_BASE(p) + 0x14u)
#define PC_SW_OUT_DROPS(p)           (PC_SW_PORT_CNT_BASE(p) + 0x18u)
#define PC_SW_TX_REPLAYS(p)          (PC_SW_PORT_CNT_BASE(p) + 0x1Cu)
#define PC_SW_ERRORS(p)              (PC_SW_PORT_CNT_BASE(p) + 0x20u)
#define PC_SW_ISO_STATUS(p)          (PC_SW_PORT_CNT_BASE(p) + 0x24u)
#define PC_SW_PORT_RAS_BASE(p)       (0x300u + 0x20u * (uint32_t)(p))
#define PC_SW_HOL_TIMEOUTS(p)        (PC_SW_PORT_RAS_BASE(p) + 0x00u)
#define PC_SW_CAM_REPAIRS(p)         (PC_SW_PORT_RAS_BASE(p) + 0x04u)
#define PC_SW_CAM_LOST(p)            (PC_SW_PORT_RAS_BASE(p) + 0x08u)
#define PC_SW_FLUSHES(p)             (PC_SW_PORT_RAS_BASE(p) + 0x0Cu)
#define PC_SW_AUDIT_FAILS(p)         (PC_SW_PORT_RAS_BASE(p) + 0x10u)

/* RESET VALUES */
#define PC_SW_ID_VALUE               0x50435357u
#define PC_SW_VERSION_VALUE          0x00010000u
#define PC_SW_CTRL_RESET             0x00000001u
#define PC_SW_IN_XOFF_RESET          16u
#define PC_SW_IN_XON_RESET           8u
#define PC_SW_OUT_XOFF_RESET         8u
#define PC_SW_OUT_XON_RESET          4u
#define PC_SW_CREDIT_WINDOW_RESET    32u
#define PC_SW_REFRESH_RESET          256u
#define PC_SW_ACK_TIMEOUT_RESET      512u
#define PC_SW_HOL_TIMEOUT_RESET      65535u
#define PC_SW_RETRAIN_LIMIT_RESET    4u
#define PC_SW_RESIDENCY_RESET        4100u

/* VERSION */
#define PC_SW_VERSION_MAJOR_SHIFT    16u
#define PC_SW_VERSION_MAJOR_MASK     0xFFFF0000u
#define PC_SW_VERSION_MINOR_SHIFT    0u
#define PC_SW_VERSION_MINOR_MASK     0x0000FFFFu

/* CTRL */
#define PC_SW_CTRL_ISO_EN            0x00000001u

/* THRESHOLDS AND TIMERS */
#define PC_SW_THRESHOLD_MASK         0x000001FFu
#define PC_SW_CREDIT_WINDOW_MASK     0x000000FFu
#define PC_SW_REFRESH_MASK           0x0000FFFFu
#define PC_SW_ACK_TIMEOUT_MASK       0x0000FFFFu
#define PC_SW_HOL_TIMEOUT_MASK       0x0000FFFFu
#define PC_SW_HOL_TIMEOUT_OFF        0u
#define PC_SW_RETRAIN_LIMIT_MASK     0x0000000Fu
#define PC_SW_RESIDENCY_MASK         0x0000FFFFu
#define PC_SW_RESIDENCY_OFF          0u
#define PC_SW_RESIDENCY_UNIT_CYCLES  4096u

/* IRQ_STATUS AND IRQ_ENABLE */
#define PC_SW_IRQ_ERR_CAPTURED       0x00000001u
#define PC_SW_IRQ_ERROR              0x00000002u
#define PC_SW_IRQ_FENCE_SHIFT        8u
#define PC_SW_IRQ_FENCE_MASK         0x0000FF00u
#define PC_SW_IRQ_FENCE(p)           (0x100u << (p))
#define PC_SW_IRQ_LINK_DOWN_SHIFT    16u
#define PC_SW_IRQ_LINK_DOWN_MASK     0x00FF0000u
#define PC_SW_IRQ_LINK_DOWN(p)       (0x10000u << (p))

/* LINK_STATUS */
#define PC_SW_LINK_STATUS_UP_MASK    0x000000FFu
#define PC_SW_LINK_STATUS_UP(p)      (0x1u << (p))

/* ERR_CAP */
#define PC_SW_ERR_CAP_VALID          0x00000001u
#define PC_SW_ERR_CAP_CODE_SHIFT     8u
#define PC_SW_ERR_CAP_CODE_MASK      0x00003F00u
#define PC_SW_ERR_CAP_UNIT_SHIFT     16u
#define PC_SW_ERR_CAP_UNIT_MASK      0x000F0000u
#define PC_SW_ERR_CAP_PORT_SHIFT     24u
#define PC_SW_ERR_CAP_PORT_MASK      0x07000000u

/* ERR_INFO */
#define PC_SW_ERR_INFO_ADDR_SHIFT    0u
#define PC_SW_ERR_INFO_ADDR_MASK     0x0000FFFFu
#define PC_SW_ERR_INFO_SYND_SHIFT    16u
#define PC_SW_ERR_INFO_SYND_MASK     0x00FF0000u

/* PORT_CTRL */
#define PC_SW_PORT_CTRL_RESET        0x00000001u
#define PC_SW_PORT_CTRL_FENCE        0x00000002u

/* ERRORS AND RAS COUNTS */
#define PC_SW_ERRORS_MASK            0x0000FFFFu
#define PC_SW_RAS_COUNT_MASK         0x0000FFFFu

/* ISO_STATUS */
#define PC_SW_ISO_STATUS_IN_SHIFT    0u
#define PC_SW_ISO_STATUS_IN_MASK     0x0000000Fu
#define PC_SW_ISO_STATUS_OUT_SHIFT   8u
#define PC_SW_ISO_STATUS_OUT_MASK    0x00000F00u

/* ERROR CODES */
#define PC_SW_ERR_CW_CRC             1u
#define PC_SW_ERR_CW_TYPE            2u
#define PC_SW_ERR_HDR_CRC            3u
#define PC_SW_ERR_PAY_CRC            4u
#define PC_SW_ERR_FRAMING            5u
#define PC_SW_ERR_SEQ_GAP            6u
#define PC_SW_ERR_SEQ_DUP            7u
#define PC_SW_ERR_DATA_SBE           8u
#define PC_SW_ERR_DATA_DBE           9u
#define PC_SW_ERR_PTR_SBE            10u
#define PC_SW_ERR_PTR_DBE            11u
#define PC_SW_ERR_DESC_SBE           12u
#define PC_SW_ERR_DESC_DBE           13u
#define PC_SW_ERR_CAM_PARITY         14u
#define PC_SW_ERR_HOL_TIMEOUT        15u
#define PC_SW_ERR_ACK_TIMEOUT        16u
#define PC_SW_ERR_NAK_RX             17u
#define PC_SW_ERR_RETRAIN            18u
#define PC_SW_ERR_RETRAIN_FAIL       19u
#define PC_SW_ERR_CREDIT             20u
#define PC_SW_ERR_BOUND              21u
#define PC_SW_ERR_ALLOC_REFUSED      22u
#define PC_SW_ERR_FENCED_DROP        23u
#define PC_SW_ERR_REPLAY_SBE         24u
#define PC_SW_ERR_REPLAY_DBE         25u
#define PC_SW_ERR_CAM_LOST           26u
#define PC_SW_ERR_AUDIT_POP          27u
#define PC_SW_ERR_AUDIT_PUSH         28u
#define PC_SW_ERR_AUDIT_LOST         29u
#define PC_SW_ERR_FREE_LINK          30u
#define PC_SW_ERR_FLUSH_DROP         31u
#define PC_SW_ERR_AUDIT_LINK         32u
#define PC_SW_ERR_AUDIT_AGE          33u

/* UNIT CODES */
#define PC_SW_UNIT_LRX               0u
#define PC_SW_UNIT_LTX               1u
#define PC_SW_UNIT_FC                2u
#define PC_SW_UNIT_INQ               3u
#define PC_SW_UNIT_OUTQ              4u
#define PC_SW_UNIT_ALLOC             5u
#define PC_SW_UNIT_XBAR              6u

#endif
