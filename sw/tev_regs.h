#ifndef TEV_REGS_H
#define TEV_REGS_H

#include <stdint.h>

/* Byte offsets from the base address of the block. Every register is 32 bits. */

/* IDENTIFICATION */
#define TEV_REG_ID                  0x000u
#define TEV_REG_VERSION             0x004u

#define TEV_ID_VALUE                0x54455642u
#define TEV_VERSION_VALUE           0x00010000u
#define TEV_VERSION_MAJOR_SHIFT     16u
#define TEV_VERSION_MAJOR_MASK      0xFFFF0000u
#define TEV_VERSION_MINOR_SHIFT     0u
#define TEV_VERSION_MINOR_MASK      0x0000FFFFu

/* CONTROL AND COMMANDS */
#define TEV_REG_CTRL                0x008u
#define TEV_REG_CMD                 0x00Cu
#define TEV_REG_LINK_RESET          0x010u
#define TEV_REG_LINK_EN             0x014u

#define TEV_CTRL_RUN_EN             0x00000001u
#define TEV_CTRL_FORCE_BUSY         0x00000002u
#define TEV_CTRL_RESET              0x00000000u

#define TEV_CMD_HALT_CLEAR          0x00000001u
#define TEV_CMD_BUILDER_RESET       0x00000002u
#define TEV_CMD_COUNTER_CLEAR       0x00000004u

#define TEV_LINK_MASK               0x00000FFFu
#define TEV_LINK_BIT(n)             (1u << (n))
#define TEV_LINK_EN_RESET           0x00000FFFu

/* LOCKED CONFIGURATION */
/* Writable only while CTRL.RUN_EN is clear and STATUS.RUN_IDLE is set. */
#define TEV_REG_ORBIT_LEN           0x018u
#define TEV_REG_L1_WINDOW           0x01Cu
#define TEV_REG_L1_TIMEOUT          0x020u
#define TEV_REG_L2_WINDOW           0x024u
#define TEV_REG_L2_TIMEOUT          0x028u
#define TEV_REG_LINK_TIMEOUT        0x02Cu

#define TEV_ORBIT_LEN_MASK          0x00000FFFu
#define TEV_ORBIT_LEN_RESET         3564u

#define TEV_WINDOW_MIN_SHIFT        0u
#define TEV_WINDOW_MIN_MASK         0x0000FFFFu
#define TEV_WINDOW_MAX_SHIFT        16u
#define TEV_WINDOW_MAX_MASK         0xFFFF0000u
#define TEV_WINDOW(min, max)        ((((uint32_t)(max) & 0xFFFFu) << 16) | \
                                     ((uint32_t)(min) & 0xFFFFu))
#define TEV_L1_WINDOW_RESET         0x01900000u
#define TEV_L2_WINDOW_RESET         0x06400000u

#define TEV_TIME_MASK               0x0000FFFFu
#define TEV_L1_TIMEOUT_RESET        520u
#define TEV_L2_TIMEOUT_RESET        4000u
#define TEV_LINK_TIMEOUT_RESET      2000u

/* RUN CONFIGURATION */
#define TEV_REG_REACTION_TIME       0x030u
#define TEV_REG_RESERVE             0x034u
#define TEV_REG_HALT_MASK           0x038u

#define TEV_REACTION_TIME_RESET     40u

#define TEV_RESERVE_SLOT_SHIFT      0u
#define TEV_RESERVE_SLOT_MASK       0x0000000Fu
#define TEV_RESERVE_PAGE_SHIFT      16u
#define TEV_RESERVE_PAGE_MASK       0x03FF0000u
#define TEV_RESERVE_RESET           0x00600001u

#define TEV_HALT_MASK_MASK          0x0000FFFFu
#define TEV_HALT_MASK_RESET         0x00000000u

/* STATUS */
#define TEV_REG_STATUS              0x040u
#define TEV_REG_SLOTS               0x044u
#define TEV_REG_PAGES               0x048u

#define TEV_STATUS_FILL_DONE        0x00000001u
#define TEV_STATUS_RUN_IDLE         0x00000002u
#define TEV_STATUS_HALTED           0x00000004u
#define TEV_STATUS_BUSY             0x00000008u
#define TEV_STATUS_BUSY_CAUSES_SHIFT 4u
#define TEV_STATUS_BUSY_CAUSES_MASK 0x000001F0u
#define TEV_STATUS_BUILDER_IDLE     0x00000200u
#define TEV_STATUS_BUILDER_RESET_ACTIVE 0x00000400u
#define TEV_STATUS_LINK_RESET_ACTIVE_SHIFT 16u
#define TEV_STATUS_LINK_RESET_ACTIVE_MASK 0x0FFF0000u

/* Busy causes, bit numbers within STATUS.BUSY_CAUSES */
#define TEV_BUSY_SLOT               0u
#define TEV_BUSY_PAGE               1u
#define TEV_BUSY_HALT               2u
#define TEV_BUSY_FORCED             3u
#define TEV_BUSY_RECOVERY           4u
#define TEV_NUM_BUSY_CAUSES         5u

#define TEV_SLOTS_FREE_MASK         0x0000000Fu

#define TEV_PAGES_FREE_SHIFT        0u
#define TEV_PAGES_FREE_MASK         0x000003FFu
#define TEV_PAGES_AVAIL_SHIFT       16u
#define TEV_PAGES_AVAIL_MASK        0xFFFF0000u
/* Available pages, a 16-bit two's complement field */
#define TEV_PAGES_AVAIL(value) \
    ((int32_t)((((uint32_t)(value) >> 16) & 0xFFFFu) ^ 0x8000u) - 0x8000)

/* INTERRUPT */
#define TEV_REG_IRQ_STATUS          0x04Cu
#define TEV_REG_IRQ_ENABLE          0x050u

#define TEV_IRQ_VIOLATION           0x00000001u
#define TEV_IRQ_LINK_ERROR          0x00000002u
#define TEV_IRQ_HALT                0x00000004u
#define TEV_IRQ_BUILDER_RESET_DONE  0x00000008u
#define TEV_IRQ_LINK_RESET_DONE     0x00000010u
#define TEV_IRQ_ALL                 0x0000001Fu

/* DEAD TIME AND EVENT COUNTERS */
/* 32 bits, wrapping, cleared by CMD.COUNTER_CLEAR */
#define TEV_REG_DT_TOTAL            0x060u
#define TEV_REG_DT_SLOT             0x064u
#define TEV_REG_DT_PAGE             0x068u
#define TEV_REG_DT_HALT             0x06Cu
#define TEV_REG_DT_FORCED           0x070u
#define TEV_REG_DT_RECOVERY         0x074u
#define TEV_REG_DT_CAUSE(cause)     (0x064u + 4u * (unsigned)(cause))
#define TEV_REG_RUN_CYCLES          0x078u
#define TEV_REG_L0_WHILE_BUSY       0x07Cu
#define TEV_REG_ACQ_LAST            0x080u
#define TEV_REG_ACQ_MAX             0x084u
#define TEV_REG_RDO_LAST            0x088u
#define TEV_REG_RDO_MAX             0x08Cu
#define TEV_REG_EVENTS_READ         0x090u
#define TEV_REG_EVENTS_DISCARDED    0x094u

/* VIOLATION COUNTERS */
/* 16 bits, saturating */
#define TEV_NUM_VIOL_CODES          16u
#define TEV_REG_VIOL_COUNT(code)    (0x100u + 4u * (unsigned)(code))
#define TEV_COUNT16_MASK            0x0000FFFFu

#define TEV_VIOL_L1_WINDOW          1u
#define TEV_VIOL_L2_WINDOW          2u
#define TEV_VIOL_L1_TIMEOUT         3u
#define TEV_VIOL_L2_TIMEOUT         4u
#define TEV_VIOL_DUPLICATE          5u
#define TEV_VIOL_ORPHAN             6u
#define TEV_VIOL_L2_NOT_L1A         7u
#define TEV_VIOL_MISMATCH           8u
#define TEV_VIOL_CLUSTER            9u
#define TEV_VIOL_EVT_SEQUENCE       10u
#define TEV_VIOL_L0_BUSY            11u
#define TEV_VIOL_L0_NO_RES          12u
#define TEV_VIOL_BAD_TYPE           13u

/* PER-LINK CONFIGURATION (locked) */
#define TEV_NUM_LINKS               12u
#define TEV_REG_LINK_CAP(link)      (0x200u + 4u * (unsigned)(link))
#define TEV_REG_BC_OFFSET(link)     (0x240u + 4u * (unsigned)(link))

#define TEV_LINK_CAP_MASK           0x00000FFFu
#define TEV_LINK_CAP_MIN            1u
#define TEV_LINK_CAP_MAX            2048u
#define TEV_LINK_CAP_RESET          1024u
#define TEV_BC_OFFSET_MASK          0x00000FFFu
#define TEV_BC_OFFSET_RESET         0u

/* LINK ERROR COUNTERS */
/* 16 bits, saturating */
#define TEV_NUM_LINK_ERR            8u
#define TEV_REG_LINK_ERR(link, kind) \
    (0x300u + 32u * (unsigned)(link) + 4u * (unsigned)(kind))

#define TEV_LINK_ERR_SECTIONS       0u
#define TEV_LINK_ERR_TRUNCATED      1u
#define TEV_LINK_ERR_TIMEOUT        2u
#define TEV_LINK_ERR_MISSING        3u
#define TEV_LINK_ERR_NO_END         4u
#define TEV_LINK_ERR_HDR_BC         5u
#define TEV_LINK_ERR_STRAY          6u
#define TEV_LINK_ERR_CODE_ERR       7u

#endif /* TEV_REGS_H */
