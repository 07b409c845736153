/* Arezzo-NFC registers */

#ifndef ANF_REGS_H
#define ANF_REGS_H

/* Identification and control */
#define ANF_REG_ID                      0x000u
#define ANF_REG_GEOMETRY0               0x004u
#define ANF_REG_GEOMETRY1               0x008u
#define ANF_REG_CTRL                    0x010u
#define ANF_REG_STATUS                  0x014u
#define ANF_REG_COMMAND                 0x018u
#define ANF_REG_CYCLE_LO                0x020u
#define ANF_REG_CYCLE_HI                0x024u

/* Host and map */
#define ANF_REG_LPN_CAPACITY            0x040u
#define ANF_REG_MAP_BASE_LO             0x044u
#define ANF_REG_MAP_BASE_HI             0x048u
#define ANF_REG_FILL_TIMEOUT            0x04Cu

/* Free pool and GC */
#define ANF_REG_GC_WATERMARK            0x060u
#define ANF_REG_HOST_WATERMARK          0x064u
#define ANF_REG_GC_POLICY               0x068u
#define ANF_REG_READ_DISTURB_LIMIT      0x06Cu
#define ANF_REG_REFRESH_ERRORS          0x070u
#define ANF_REG_GC_STATUS               0x074u
#define ANF_REG_GC_COUNT                0x078u

/* Die scheduling */
#define ANF_REG_TIMEOUT_READ            0x080u
#define ANF_REG_TIMEOUT_PROG            0x084u
#define ANF_REG_TIMEOUT_ERASE           0x088u
#define ANF_REG_TIMEOUT_RESET           0x08Cu
#define ANF_REG_RESUME_WINDOW           0x090u
#define ANF_REG_SUSPEND_BUDGET          0x094u
#define ANF_REG_AGE_LIMIT               0x098u

/* ONFI gaps */
#define ANF_REG_ONFI_TIMING0            0x0A0u
#define ANF_REG_ONFI_TIMING1            0x0A4u

/* Data path */
#define ANF_REG_STAGE_MIN               0x0C0u
#define ANF_REG_DECODE                  0x0C4u
#define ANF_REG_RECOVERY                0x0C8u
#define ANF_REG_REBUILD_WAIT            0x0CCu

/* Table window */
#define ANF_REG_TBL_CTRL                0x100u
#define ANF_REG_TBL_INDEX               0x104u
#define ANF_REG_TBL_DATA_LO             0x108u
#define ANF_REG_TBL_DATA_HI             0x10Cu
#define ANF_REG_TBL_CMD                 0x110u
#define ANF_REG_TBL_STATUS              0x114u

/* Event counters, interrupts and error log */
#define ANF_REG_EVENT_COUNT(i)          (0x200u + 4u * (unsigned)(i))
#define ANF_REG_LEVEL2_ATTEMPTS         0x240u
#define ANF_REG_LEVEL2_SUCCESSES        0x244u
#define ANF_REG_SWEEP_ATTEMPTS          0x248u
#define ANF_REG_SWEEP_SUCCESSES         0x24Cu
#define ANF_REG_SOFT_ATTEMPTS           0x250u
#define ANF_REG_SOFT_SUCCESSES          0x254u
#define ANF_REG_REBUILD_ATTEMPTS        0x258u
#define ANF_REG_REBUILD_SUCCESSES       0x25Cu
#define ANF_REG_INT_STATUS              0x300u
#define ANF_REG_INT_ENABLE              0x304u
#define ANF_REG_LOG_STATUS              0x400u
#define ANF_REG_LOG_EVENTS              0x404u
#define ANF_REG_LOG_TIME_LO             0x408u
#define ANF_REG_LOG_TIME_HI             0x40Cu
#define ANF_REG_LOG_POP                 0x410u

/* Reset values */
#define ANF_ID_RESET                    0x414E4601u
#define ANF_CTRL_RESET                  0x00000002u
#define ANF_LPN_CAPACITY_RESET          0x00000000u
#define ANF_MAP_BASE_LO_RESET           0x00000000u
#define ANF_MAP_BASE_HI_RESET           0x00000000u
#define ANF_FILL_TIMEOUT_RESET          0x000927C0u
#define ANF_GC_WATERMARK_RESET          0x00060004u
#define ANF_HOST_WATERMARK_RESET        0x00010002u
#define ANF_GC_POLICY_RESET             0x00000001u
#define ANF_READ_DISTURB_LIMIT_RESET    0x000F4240u
#define ANF_REFRESH_ERRORS_RESET        0x00000060u
#define ANF_TIMEOUT_READ_RESET          0x0001D4C0u
#define ANF_TIMEOUT_PROG_RESET          0x001B7740u
#define ANF_TIMEOUT_ERASE_RESET         0x00B71B00u
#define ANF_TIMEOUT_RESET_RESET         0x000927C0u
#define ANF_RESUME_WINDOW_RESET         0x0000EA60u
#define ANF_SUSPEND_BUDGET_RESET        0x00000008u
#define ANF_AGE_LIMIT_RESET             0x00124F80u
#define ANF_ONFI_TIMING0_RESET          0xB45A303Cu
#define ANF_ONFI_TIMING1_RESET          0x004B0C3Cu
#define ANF_STAGE_MIN_RESET             0x08181010u
#define ANF_DECODE_RESET                0x01141410u
#define ANF_RECOVERY_RESET              0x0000100Fu
#define ANF_REBUILD_WAIT_RESET          0x00300000u
#define ANF_LEVEL2_ATTEMPTS_RESET       0x00000000u
#define ANF_LEVEL2_SUCCESSES_RESET      0x00000000u
#define ANF_SWEEP_ATTEMPTS_RESET        0x00000000u
#define ANF_SWEEP_SUCCESSES_RESET       0x00000000u
#define ANF_SOFT_ATTEMPTS_RESET         0x00000000u
#define ANF_SOFT_SUCCESSES_RESET        0x00000000u
#define ANF_REBUILD_ATTEMPTS_RESET      0x00000000u
#define ANF_REBUILD_SUCCESSES_RESET     0x00000000u
#define ANF_TBL_CTRL_RESET              0x00000000u
#define ANF_TBL_INDEX_RESET             0x00000000u
#define ANF_TBL_DATA_LO_RESET           0x00000000u
#define ANF_TBL_DATA_HI_RESET           0x00000000u
#define ANF_TBL_STATUS_RESET            0x00000000u
#define ANF_INT_ENABLE_RESET            0x00000000u
#define ANF_LOG_STATUS_RESET            0x00000000u

/* GEOMETRY0 */
#define ANF_GEOMETRY0_CHANNELS_SHIFT    0
#define ANF_GEOMETRY0_CHANNELS_MASK     0x0000000Fu
#define ANF_GEOMETRY0_CES_SHIFT         4
#define ANF_GEOMETRY0_CES_MASK          0x000000F0u
#define ANF_GEOMETRY0_PLANES_SHIFT      8
#define ANF_GEOMETRY0_PLANES_MASK       0x00000F00u
#define ANF_GEOMETRY0_RECOV_CONTEXTS_SHIFT 12
#define ANF_GEOMETRY0_RECOV_CONTEXTS_MASK  0x0000F000u
#define ANF_GEOMETRY0_BLOCKS_SHIFT      16
#define ANF_GEOMETRY0_BLOCKS_MASK       0xFFFF0000u

/* GEOMETRY1 */
#define ANF_GEOMETRY1_WORDLINES_SHIFT   0
#define ANF_GEOMETRY1_WORDLINES_MASK    0x0000FFFFu
#define ANF_GEOMETRY1_MAP_SETS_SHIFT    16
#define ANF_GEOMETRY1_MAP_SETS_MASK     0xFFFF0000u

/* CTRL */
#define ANF_CTRL_INTAKE_ENABLE_SHIFT    0
#define ANF_CTRL_INTAKE_ENABLE_MASK     0x00000001u
#define ANF_CTRL_SUSPEND_ENABLE_SHIFT   1
#define ANF_CTRL_SUSPEND_ENABLE_MASK    0x00000002u

/* STATUS */
#define ANF_STATUS_READY_SHIFT          0
#define ANF_STATUS_READY_MASK           0x00000001u
#define ANF_STATUS_CLEAN_BUSY_SHIFT     1
#define ANF_STATUS_CLEAN_BUSY_MASK      0x00000002u
#define ANF_STATUS_FATAL_SHIFT          2
#define ANF_STATUS_FATAL_MASK           0x00000004u
#define ANF_STATUS_FREE_COUNT_SHIFT     16
#define ANF_STATUS_FREE_COUNT_MASK      0x1FFF0000u

/* COMMAND */
#define ANF_COMMAND_MAP_CLEAN_SHIFT     0
#define ANF_COMMAND_MAP_CLEAN_MASK      0x00000001u

/* CYCLE_HI */
#define ANF_CYCLE_HI_CYCLE_MASK         0x0000FFFFu

/* MAP_BASE_LO */
#define ANF_MAP_BASE_LO_BASE_MASK       0xFFFFFFF0u

/* Single-field registers */
#define ANF_FILL_TIMEOUT_CYCLES_MASK    0x00FFFFFFu
#define ANF_READ_DISTURB_LIMIT_READS_MASK 0x00FFFFFFu
#define ANF_REFRESH_ERRORS_BITS_MASK    0x00003FFFu
#define ANF_TIMEOUT_CYCLES_MASK         0x00FFFFFFu
#define ANF_RESUME_WINDOW_CYCLES_MASK   0x00FFFFFFu
#define ANF_SUSPEND_BUDGET_SUSPENDS_MASK 0x000000FFu
#define ANF_AGE_LIMIT_CYCLES_MASK       0x00FFFFFFu

/* GC_WATERMARK */
#define ANF_GC_WATERMARK_GC_START_SHIFT 0
#define ANF_GC_WATERMARK_GC_START_MASK  0x00000FFFu
#define ANF_GC_WATERMARK_GC_STOP_SHIFT  16
#define ANF_GC_WATERMARK_GC_STOP_MASK   0x0FFF0000u

/* GC_STATUS */
#define ANF_GC_STATUS_VICTIM_SHIFT      0
#define ANF_GC_STATUS_VICTIM_MASK       0x00000FFFu
#define ANF_GC_STATUS_STATE_SHIFT       12
#define ANF_GC_STATUS_STATE_MASK        0x00007000u
#define ANF_GC_STATUS_RUNNING_SHIFT     16
#define ANF_GC_STATUS_RUNNING_MASK      0x00010000u
#define ANF_GC_STATE_IDLE               0u
#define ANF_GC_STATE_SELECT             1u
#define ANF_GC_STATE_MOVE               2u
#define ANF_GC_STATE_GUARD              3u
#define ANF_GC_STATE_ERASE              4u

/* GC_COUNT */
#define ANF_GC_COUNT_ERASED_SHIFT       0
#define ANF_GC_COUNT_ERASED_MASK        0x0000FFFFu
#define ANF_GC_COUNT_PARKED_SHIFT       16
#define ANF_GC_COUNT_PARKED_MASK        0xFFFF0000u

/* HOST_WATERMARK */
#define ANF_HOST_WATERMARK_HOST_STALL_SHIFT  0
#define ANF_HOST_WATERMARK_HOST_STALL_MASK   0x00000FFFu
#define ANF_HOST_WATERMARK_GC_RESERVED_SHIFT 16
#define ANF_HOST_WATERMARK_GC_RESERVED_MASK  0x0FFF0000u

/* GC_POLICY */
#define ANF_GC_POLICY_WEAR_WEIGHT_SHIFT 0
#define ANF_GC_POLICY_WEAR_WEIGHT_MASK  0x000000FFu

/* ONFI_TIMING0 */
#define ANF_ONFI_TIMING0_T_WB_SHIFT     0
#define ANF_ONFI_TIMING0_T_WB_MASK      0x000000FFu
#define ANF_ONFI_TIMING0_T_WHR_SHIFT    8
#define ANF_ONFI_TIMING0_T_WHR_MASK     0x0000FF00u
#define ANF_ONFI_TIMING0_T_ADL_SHIFT    16
#define ANF_ONFI_TIMING0_T_ADL_MASK     0x00FF0000u
#define ANF_ONFI_TIMING0_T_CCS_SHIFT    24
#define ANF_ONFI_TIMING0_T_CCS_MASK     0xFF000000u

/* ONFI_TIMING1 (T_FEAT counts units of 8 cycles) */
#define ANF_ONFI_TIMING1_T_RHW_SHIFT    0
#define ANF_ONFI_TIMING1_T_RHW_MASK     0x000000FFu
#define ANF_ONFI_TIMING1_T_RR_SHIFT     8
#define ANF_ONFI_TIMING1_T_RR_MASK      0x0000FF00u
#define ANF_ONFI_TIMING1_T_FEAT_SHIFT   16
#define ANF_ONFI_TIMING1_T_FEAT_MASK    0x00FF0000u

/* STAGE_MIN */
#define ANF_STAGE_MIN_HOST_READ_SHIFT   0
#define ANF_STAGE_MIN_HOST_READ_MASK    0x0000007Fu
#define ANF_STAGE_MIN_HOST_WRITE_SHIFT  8
#define ANF_STAGE_MIN_HOST_WRITE_MASK   0x00007F00u
#define ANF_STAGE_MIN_GC_SHIFT          16
#define ANF_STAGE_MIN_GC_MASK           0x007F0000u
#define ANF_STAGE_MIN_RECOV_SHIFT       24
#define ANF_STAGE_MIN_RECOV_MASK        0x7F000000u

/* DECODE */
#define ANF_DECODE_BF_MAX_ITER_SHIFT        0
#define ANF_DECODE_BF_MAX_ITER_MASK         0x0000001Fu
#define ANF_DECODE_MS_HARD_MAX_ITER_SHIFT   8
#define ANF_DECODE_MS_HARD_MAX_ITER_MASK    0x00001F00u
#define ANF_DECODE_MS_SOFT_MAX_ITER_SHIFT   16
#define ANF_DECODE_MS_SOFT_MAX_ITER_MASK    0x001F0000u
#define ANF_DECODE_MS_OFFSET_SHIFT          24
#define ANF_DECODE_MS_OFFSET_MASK           0x07000000u

/* RECOVERY */
#define ANF_RECOVERY_STEP_ENABLE_SHIFT      0
#define ANF_RECOVERY_STEP_ENABLE_MASK       0x0000000Fu
#define ANF_RECOVERY_STEP_LEVEL2            0x00000001u
#define ANF_RECOVERY_STEP_SWEEP             0x00000002u
#define ANF_RECOVERY_STEP_SOFT              0x00000004u
#define ANF_RECOVERY_STEP_REBUILD           0x00000008u
#define ANF_RECOVERY_SWEEP_OFFSETS_SHIFT    8
#define ANF_RECOVERY_SWEEP_OFFSETS_MASK     0x00001F00u

/* REBUILD_WAIT */
#define ANF_REBUILD_WAIT_CYCLES_MASK        0x00FFFFFFu

/* LEVEL2_ATTEMPTS, LEVEL2_SUCCESSES */
#define ANF_LEVEL2_ATTEMPTS_COUNT_MASK      0xFFFFFFFFu
#define ANF_LEVEL2_SUCCESSES_COUNT_MASK     0xFFFFFFFFu

/* SWEEP_ATTEMPTS, SWEEP_SUCCESSES, SOFT_ATTEMPTS, SOFT_SUCCESSES */
#define ANF_SWEEP_ATTEMPTS_COUNT_MASK       0xFFFFFFFFu
#define ANF_SWEEP_SUCCESSES_COUNT_MASK      0xFFFFFFFFu
#define ANF_SOFT_ATTEMPTS_COUNT_MASK        0xFFFFFFFFu
#define ANF_SOFT_SUCCESSES_COUNT_MASK       0xFFFFFFFFu

/* REBUILD_ATTEMPTS, REBUILD_SUCCESSES */
#define ANF_REBUILD_ATTEMPTS_COUNT_MASK     0xFFFFFFFFu
#define ANF_REBUILD_SUCCESSES_COUNT_MASK    0xFFFFFFFFu

/* TBL_CTRL */
#define ANF_TBL_CTRL_TABLE_SHIFT        0
#define ANF_TBL_CTRL_TABLE_MASK         0x0000000Fu
#define ANF_TBL_CTRL_AUTO_INC_SHIFT     8
#define ANF_TBL_CTRL_AUTO_INC_MASK      0x00000100u

/* TBL_INDEX */
#define ANF_TBL_INDEX_INDEX_MASK        0x0000FFFFu

/* TBL_CMD */
#define ANF_TBL_CMD_WRITE_MASK          0x00000001u
#define ANF_TBL_CMD_READ_MASK           0x00000002u

/* TBL_STATUS */
#define ANF_TBL_STATUS_BUSY_MASK        0x00000001u
#define ANF_TBL_STATUS_TIMEOUT_MASK     0x00000002u

/* Window cycles before a read without answer times out */
#define ANF_TBL_TIMEOUT_CYCLES          64u

/* Tables */
#define ANF_TBL_BAD_DIE                 0u
#define ANF_TBL_SB_STATE                1u
#define ANF_TBL_SEQ                     2u
#define ANF_TBL_CHAN_OP                 3u
#define ANF_TBL_VALID_CNT               4u
#define ANF_TBL_ERASE_CNT               5u
#define ANF_TBL_READ_CNT                6u
#define ANF_TBL_LLR                     7u
#define ANF_TBL_GROWN                   8u

/* BAD_DIE index */
#define ANF_BAD_DIE_INDEX_PENDING       0x00001000u

/* SB_STATE entry */
#define ANF_SB_STATE_STATE_MASK         0x00000003u
#define ANF_SB_STATE_FREE               0u
#define ANF_SB_STATE_OPEN               1u
#define ANF_SB_STATE_CLOSED             2u
#define ANF_SB_STATE_RETIRED            3u
#define ANF_SB_STATE_STREAM_GC          0x00000004u
#define ANF_SB_STATE_WRITTEN_SHIFT      16
#define ANF_SB_STATE_WRITTEN_MASK       0x03FF0000u

/* READ_CNT entry */
#define ANF_READ_CNT_READS_MASK         0x0000000000FFFFFFull
#define ANF_READ_CNT_REFRESH            0x0000000100000000ull
#define ANF_READ_CNT_PARKED             0x0000000200000000ull

/* LLR entries */
#define ANF_LLR_SOFT(i)                 ((unsigned)(i))
#define ANF_LLR_HARD_ZERO               8u
#define ANF_LLR_HARD_ONE                9u
#define ANF_LLR_VALUE_MASK              0x0000003Fu

/* GROWN entry */
#define ANF_GROWN_VALID                 0x8000000000000000ull
#define ANF_GROWN_SUPERBLOCK_SHIFT      0
#define ANF_GROWN_SUPERBLOCK_MASK       0x0000000000000FFFull
#define ANF_GROWN_DIE_SHIFT             16
#define ANF_GROWN_DIE_MASK              0x00000000003F0000ull
#define ANF_GROWN_FIRST_XOR_WL_SHIFT    32
#define ANF_GROWN_FIRST_XOR_WL_MASK     0x000003FF00000000ull
#define ANF_GROWN_FIRST_EXCLUDED_WL_SHIFT 48
#define ANF_GROWN_FIRST_EXCLUDED_WL_MASK  0x03FF000000000000ull
#define ANF_GROWN_ENTRIES               64u

/* Channel table entries */
#define ANF_CT_PREFIX_LOWER             0u
#define ANF_CT_PREFIX_MIDDLE            1u
#define ANF_CT_PREFIX_UPPER             2u
#define ANF_CT_PROG_SUSPEND             3u
#define ANF_CT_PROG_RESUME              4u
#define ANF_CT_ERASE_SUSPEND            5u
#define ANF_CT_ERASE_RESUME             6u
#define ANF_CT_PROG_LEVEL_CONFIRM       7u
#define ANF_CT_FEAT_OFFSET_LOWER        8u
#define ANF_CT_FEAT_OFFSET_MIDDLE       9u
#define ANF_CT_FEAT_OFFSET_UPPER        10u
#define ANF_CT_OFFSET_DEFAULT           11u
#define ANF_CT_OFFSET_VALUES            16u
#define ANF_CT_OFFSET_STEPS             16u
#define ANF_CT_OFFSET(level, step)      (16u + 16u * (unsigned)(level) + (unsigned)(step))
#define ANF_CT_ENTRIES                  64u
#define ANF_CT_VALUE_MASK               0x000000FFu

/* Event bits of INT_STATUS, INT_ENABLE, LOG_EVENTS and EVENT_COUNT(i) */
#define ANF_EVT_BUS_ERROR               0u
#define ANF_EVT_EXIT_CRC                1u
#define ANF_EVT_UNCORRECTABLE           2u
#define ANF_EVT_DIE_TIMEOUT             3u
#define ANF_EVT_ERASE_FAIL              4u
#define ANF_EVT_PROG_FAIL               5u
#define ANF_EVT_MAP_FATAL               6u
#define ANF_EVT_COUNT                   7u

/* INT_STATUS and INT_ENABLE */
#define ANF_INT_EVENTS_MASK             0x0000007Fu
#define ANF_INT_CLEAN_DONE_MASK         0x00000100u
#define ANF_INT_READY_MASK              0x00000200u
#define ANF_INT_GROWN_FULL_MASK         0x00000400u
#define ANF_INT_ENABLE_MASK             0x0000077Fu

/* LOG_STATUS */
#define ANF_LOG_STATUS_COUNT_MASK       0x0000003Fu
#define ANF_LOG_STATUS_OVERFLOW_MASK    0x00000100u
#define ANF_LOG_ENTRIES                 32u

/* LOG_POP */
#define ANF_LOG_POP_POP_MASK            0x00000001u

/* Command and status codes */
#define ANF_OP_READ                     0u
#define ANF_OP_WRITE                    1u
#define ANF_OP_TRIM                     2u
#define ANF_OP_FLUSH                    3u
#define ANF_ST_OK                       0u
#define ANF_ST_INVALID                  1u
#define ANF_ST_UNCORRECTABLE            2u
#define ANF_ST_DATA_INTEGRITY           3u
#define ANF_ST_BUS_ERROR                4u

#endif
