#ifndef TEV_REGS_H
#define TEV_REGS_H

#include <stdint.h>

/* Byte offsets from the base address of the block. Every register is 32 bits. */

/* IDENTIFICATION */
#define TEV_REG_ID                  0x000u
#define TEV_REG_VERSION             0x004u

#define TEV_ID_VALUE                0x54455642u  /* ASCII "TEVB" */
#define TEV_VERSION_VALUE           0x00010000u  /* version 1.0 */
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
#define TEV_CMD_RUN_CLEAR           0x00000008u
#define TEV_CMD_SNAPSHOT            0x00000010u
/* Recovery requests: one per write, refused with PSLVERR while RECOVERY_BUSY */
#define TEV_CMD_REQUESTS            0x0000000Bu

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
#define TEV_RESERVE_RESET           0x006C0001u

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
#define TEV_STATUS_RUN_CLEAR_ACTIVE 0x00000800u
#define TEV_STATUS_RECOVERY_BUSY    0x00001000u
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
#define TEV_IRQ_RUN_CLEAR_DONE      0x00000020u
#define TEV_IRQ_LOG_OVERFLOW        0x00000040u
#define TEV_IRQ_ALL                 0x0000007Fu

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
#define TEV_REG_EVENTS_READ         0x090u
#define TEV_REG_EVENTS_DISCARDED    0x094u

/* Event times in cycles, 16 bits, stopping at 0xFFFF */
#define TEV_REG_ACQ_LAST            0x080u
#define TEV_REG_ACQ_MAX             0x084u
#define TEV_REG_RDO_LAST            0x088u
#define TEV_REG_RDO_MAX             0x08Cu
#define TEV_EVENT_TIME_MASK         0x0000FFFFu

/* FSM SNAPSHOT */
/* SNAPSHOT(k) holds snapshot bits 32k+31 to 32k */
#define TEV_NUM_SNAPSHOT            5u
#define TEV_REG_SNAPSHOT(k)         (0x0A0u + 4u * (unsigned)(k))
#define TEV_REG_SNAP_STATUS         0x0B4u

#define TEV_SNAP_STATUS_VALID       0x00000001u
#define TEV_SNAP_STATUS_FROZEN      0x00000002u

/* Bit positions of the FSM fields in the 160-bit snapshot */
#define TEV_SNAP_LINK_LSB(link)     (4u * (unsigned)(link))
#define TEV_SNAP_INJECT_LSB(link)   (48u + 4u * (unsigned)(link))
#define TEV_SNAP_SLOT_LSB(slot)     (96u + 3u * (unsigned)(slot))
#define TEV_SNAP_FETCH_LSB          120u
#define TEV_SNAP_LINES_LSB          124u
#define TEV_SNAP_PACK_LSB           128u
#define TEV_SNAP_RDO_LSB            132u
#define TEV_SNAP_RECOVERY_LSB       136u
#define TEV_SNAP_ALLOC_LSB          140u
#define TEV_SNAP_STATE_MASK         0xFu
#define TEV_SNAP_SLOT_MASK          0x7u

/* Recovery controller states */
#define TEV_RECOVERY_IDLE           0u
#define TEV_RECOVERY_LINK_RESET     1u
#define TEV_RECOVERY_BUILDER_RESET  2u
#define TEV_RECOVERY_RUN_CLEAR      3u
#define TEV_RECOVERY_RUN_RELEASE    4u
#define TEV_RECOVERY_RUN_FILL       5u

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

/* PATTERN INJECTOR CONFIGURATION */
#define TEV_REG_INJ_CTRL(link)      (0x280u + 4u * (unsigned)(link))

#define TEV_INJ_CTRL_SELF_TEST      0x00000001u
#define TEV_INJ_CTRL_DROP_END       0x00000002u
#define TEV_INJ_CTRL_BAD_HEADER     0x00000004u
#define TEV_INJ_CTRL_CODE_ERR       0x00000008u
#define TEV_INJ_CTRL_IDLE_SHIFT     4u
#define TEV_INJ_CTRL_IDLE_MASK      0x000000F0u
#define TEV_INJ_CTRL_LENGTH_SHIFT   8u
#define TEV_INJ_CTRL_LENGTH_MASK    0x000FFF00u
#define TEV_INJ_CTRL_RESET          0x00000000u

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

/* TRIGGER LOG WINDOW */
/* RAM-backed: PREADY is held low until the trigger log answers */
#define TEV_NUM_LOG_ROWS            256u
#define TEV_REG_LOG_ROW_LO(row)     (0x2000u + 8u * (unsigned)(row))
#define TEV_REG_LOG_ROW_HI(row)     (0x2004u + 8u * (unsigned)(row))
#define TEV_REG_LOG_STATUS          0x2800u
#define TEV_REG_LOG_DROPS           0x2804u

#define TEV_LOG_STATUS_WRITE_PTR_SHIFT  0u
#define TEV_LOG_STATUS_WRITE_PTR_MASK   0x000000FFu
#define TEV_LOG_STATUS_WRAP_COUNT_SHIFT 8u
#define TEV_LOG_STATUS_WRAP_COUNT_MASK  0x00FFFF00u
#define TEV_LOG_STATUS_OVERFLOW     0x01000000u
#define TEV_LOG_STATUS_FROZEN       0x02000000u

/* Log row fields, bit positions in the 64-bit row (HI word holds bits 63:32) */
#define TEV_LOG_ROW_CODE_LSB        0u
#define TEV_LOG_ROW_CODE_WIDTH      4u
#define TEV_LOG_ROW_KIND_LSB        4u
#define TEV_LOG_ROW_KIND_WIDTH      3u
#define TEV_LOG_ROW_EVT_LSB         7u
#define TEV_LOG_ROW_EVT_WIDTH       24u
#define TEV_LOG_ROW_BC_LSB          31u
#define TEV_LOG_ROW_BC_WIDTH        12u
#define TEV_LOG_ROW_STAMP_LSB       43u
#define TEV_LOG_ROW_STAMP_WIDTH     21u
#define TEV_LOG_ROW(lo, hi)         (((uint64_t)(hi) << 32) | (uint32_t)(lo))
#define TEV_LOG_ROW_FIELD(row, field) \
    ((uint32_t)(((row) >> TEV_LOG_ROW_##field##_LSB) & \
                ((1ull << TEV_LOG_ROW_##field##_WIDTH) - 1u)))

/* First violation */
#define TEV_REG_FV_INFO             0x2810u
#define TEV_REG_FV_EVT              0x2814u
#define TEV_REG_FV_BC               0x2818u
#define TEV_REG_FV_ORBIT            0x281Cu
#define TEV_REG_FV_CLASS(k)         (0x2820u + 4u * (unsigned)(k))
#define TEV_REG_FV_STAMP            0x2830u

#define TEV_FV_INFO_CODE_SHIFT      0u
#define TEV_FV_INFO_CODE_MASK       0x0000000Fu
#define TEV_FV_INFO_KIND_SHIFT      4u
#define TEV_FV_INFO_KIND_MASK       0x00000070u
#define TEV_FV_INFO_CLUSTER_SHIFT   8u
#define TEV_FV_INFO_CLUSTER_MASK    0x00000F00u
#define TEV_FV_INFO_VALID           0x80000000u
#define TEV_FV_STAMP_MASK           0x001FFFFFu

/* PATTERN WINDOW */
/* RAM-backed: PREADY is held low until the pattern injector answers */
#define TEV_NUM_PATTERN_WORDS       256u
#define TEV_REG_PATTERN(link, index) \
    (0x4000u + 0x400u * (unsigned)(link) + 4u * (unsigned)(index))
#define TEV_PATTERN_MASK            0x0000FFFFu

#endif /* TEV_REGS_H */
