/* Menkent-RDC register map */

#ifndef MK_REGS_H
#define MK_REGS_H

/* Address regions */
#define MK_CTRL_BASE        0x0000u
#define MK_RECOVERY_BASE    0x1000u
#define MK_ZONE_PROG_BASE   0x2000u
#define MK_ZONE_WORK_BASE   0x4000u
#define MK_DEC_LIST_BASE    0x8000u
#define MK_ENC_LIST_BASE    0xA000u

/* Zone sets */
#define MK_ZONE_SETS        16u
#define MK_ZONE_ROWS        32u
#define MK_ZONE_WORDS       4u
#define MK_ZONE_SET_STRIDE  0x200u
#define MK_ZONE_ROW_STRIDE  0x10u
#define MK_ZONE_ADAPTIVE    0x003FF0F0u
#define MK_ZROW_ITR         0u
#define MK_ZROW_COND        1u
#define MK_ZROW_FRAME       2u
#define MK_ZROW_MARKS       3u
#define MK_ZROW_FIR         4u
#define MK_ZROW_TARGET      7u
#define MK_ZROW_EQ_CTRL     8u
#define MK_ZROW_DET         12u
#define MK_ZROW_DET_CTRL    22u
#define MK_ZROW_DET_ADAPT   23u
#define MK_ZROW_BACK        24u
#define MK_ZROW_WRITE       26u
#define MK_ZROW_SERVO       28u
#define MK_ZONE_PROG(s, r, w) \
  (MK_ZONE_PROG_BASE + MK_ZONE_SET_STRIDE * (s) + MK_ZONE_ROW_STRIDE * (r) + 4u * (w))
#define MK_ZONE_WORK(s, r, w) \
  (MK_ZONE_WORK_BASE + MK_ZONE_SET_STRIDE * (s) + MK_ZONE_ROW_STRIDE * (r) + 4u * (w))

/* Code lists */
#define MK_LIST_ENTRIES     768u
#define MK_DEC_ENTRY(i)     (MK_DEC_LIST_BASE + 4u * (i))
#define MK_ENC_ENTRY(i)     (MK_ENC_LIST_BASE + 4u * (i))
#define MK_DEC_COL_SHIFT    0u
#define MK_DEC_COL_MASK     0x000000FFu
#define MK_DEC_SHIFT_SHIFT  8u
#define MK_DEC_SHIFT_MASK   0x0000FF00u
#define MK_DEC_END_SHIFT    16u
#define MK_DEC_END_MASK     0x00010000u
#define MK_ENC_LAYER_SHIFT  0u
#define MK_ENC_LAYER_MASK   0x0000001Fu
#define MK_ENC_SHIFT_SHIFT  8u
#define MK_ENC_SHIFT_MASK   0x0000FF00u
#define MK_ENC_END_SHIFT    16u
#define MK_ENC_END_MASK     0x00010000u

/* ID, read only */
#define MK_ID               0x00u
#define MK_ID_RESET         0x4D4B5244u
#define MK_ID_WMASK         0x00000000u

/* CONFIG, read only, reset value of the SR build */
#define MK_CONFIG                 0x04u
#define MK_CONFIG_RESET           0x08020821u
#define MK_CONFIG_TDMR_RESET      0x08020822u
#define MK_CONFIG_WMASK           0x00000000u
#define MK_CONFIG_READERS_SHIFT   0u
#define MK_CONFIG_READERS_MASK    0x0000000Fu
#define MK_CONFIG_ENGINES_SHIFT   4u
#define MK_CONFIG_ENGINES_MASK    0x000000F0u
#define MK_CONFIG_SLOTS_SHIFT     8u
#define MK_CONFIG_SLOTS_MASK      0x00001F00u
#define MK_CONFIG_RECOVERY_SHIFT  16u
#define MK_CONFIG_RECOVERY_MASK   0x000F0000u
#define MK_CONFIG_LOG2_Z_SHIFT    24u
#define MK_CONFIG_LOG2_Z_MASK     0x0F000000u

/* SCRATCH, read and write */
#define MK_SCRATCH          0x08u
#define MK_SCRATCH_RESET    0x00000000u
#define MK_SCRATCH_WMASK    0xFFFFFFFFu

/* VERSION, read only, release 1.0 */
#define MK_VERSION                0x0Cu
#define MK_VERSION_RESET          0x00010000u
#define MK_VERSION_WMASK          0x00000000u
#define MK_VERSION_MINOR_SHIFT    0u
#define MK_VERSION_MINOR_MASK     0x0000FFFFu
#define MK_VERSION_MAJOR_SHIFT    16u
#define MK_VERSION_MAJOR_MASK     0xFFFF0000u

/* CODE_CTRL, write only */
#define MK_CODE_CTRL              0x10u
#define MK_CODE_CTRL_RESET        0x00000000u
#define MK_CODE_CTRL_WMASK        0x00000003u
#define MK_CODE_CTRL_LOAD_MASK    0x00000001u
#define MK_CODE_CTRL_COMMIT_MASK  0x00000002u

/* CODE_SHAPE, written during a load before the first list entry */
#define MK_CODE_SHAPE             0x14u
#define MK_CODE_SHAPE_RESET       0x00000000u
#define MK_CODE_SHAPE_WMASK       0x0000FF1Fu
#define MK_CODE_SHAPE_MB_SHIFT    0u
#define MK_CODE_SHAPE_MB_MASK     0x0000001Fu
#define MK_CODE_SHAPE_NB_SHIFT    8u
#define MK_CODE_SHAPE_NB_MASK     0x0000FF00u

/* CODE_STATUS, read only */
#define MK_CODE_STATUS                  0x18u
#define MK_CODE_STATUS_RESET            0x00000000u
#define MK_CODE_STATUS_WMASK            0x00000000u
#define MK_CODE_STATUS_VALID_MASK       0x00000001u
#define MK_CODE_STATUS_LOADING_MASK     0x00000002u
#define MK_CODE_STATUS_CHECKING_MASK    0x00000004u
#define MK_CODE_STATUS_ERROR_SHIFT      4u
#define MK_CODE_STATUS_ERROR_MASK       0x000000F0u
#define MK_CODE_STATUS_DEC_COUNT_SHIFT  8u
#define MK_CODE_STATUS_DEC_COUNT_MASK   0x0003FF00u
#define MK_CODE_STATUS_ENC_COUNT_SHIFT  18u
#define MK_CODE_STATUS_ENC_COUNT_MASK   0x0FFC0000u

/* CODE_PARAM, read only */
#define MK_CODE_PARAM             0x1Cu
#define MK_CODE_PARAM_RESET       0x00000000u
#define MK_CODE_PARAM_WMASK       0x00000000u
#define MK_CODE_PARAM_K_SHIFT     0u
#define MK_CODE_PARAM_K_MASK      0x000000FFu
#define MK_CODE_PARAM_X_SHIFT     8u
#define MK_CODE_PARAM_X_MASK      0x0000FF00u
#define MK_CODE_PARAM_M_SHIFT     16u
#define MK_CODE_PARAM_M_MASK      0x001F0000u

/* ERRORS, write 1 to clear, and the matching IRQ_ENABLE and IRQ_STATUS bits */
#define MK_ERRORS                       0x20u
#define MK_ERRORS_RESET                 0x00000000u
#define MK_ERRORS_WMASK                 0x000004FFu
#define MK_ERR_GATE_OVERLAP_MASK        0x00000001u
#define MK_ERR_GATE_CLOSE_MASK          0x00000002u
#define MK_ERR_GATE_REFUSED_MASK        0x00000004u
#define MK_ERR_CODE_LOAD_REFUSED_MASK   0x00000008u
#define MK_ERR_OVERRUN_MASK             0x00000010u
#define MK_ERR_STATS_OVERFLOW_MASK      0x00000020u
#define MK_ERR_WSTAT_OVERFLOW_MASK      0x00000040u
#define MK_ERR_WGATE_DROPPED_MASK       0x00000080u
#define MK_ERR_ERASE_OVERFLOW_MASK      0x00000400u

/* IRQ_ENABLE, read and write */
#define MK_IRQ_ENABLE             0x24u
#define MK_IRQ_ENABLE_RESET       0x00000000u
#define MK_IRQ_ENABLE_WMASK       0x00000FFFu
#define MK_IRQ_STATS_READY_MASK   0x00000100u
#define MK_IRQ_WSTAT_READY_MASK   0x00000200u
#define MK_IRQ_ERASE_READY_MASK   0x00000800u

/* IRQ_STATUS, read only */
#define MK_IRQ_STATUS             0x28u
#define MK_IRQ_STATUS_RESET       0x00000000u
#define MK_IRQ_STATUS_WMASK       0x00000000u

/* OVERRUN, read only */
#define MK_OVERRUN                0x30u
#define MK_OVERRUN_RESET          0x00000000u
#define MK_OVERRUN_WMASK          0x00000000u
#define MK_OVERRUN_COUNT_SHIFT    0u
#define MK_OVERRUN_COUNT_MASK     0x0000FFFFu
#define MK_OVERRUN_TAG_SHIFT      16u
#define MK_OVERRUN_TAG_MASK       0xFFFF0000u

/* FORCED, read only */
#define MK_FORCED                 0x34u
#define MK_FORCED_RESET           0x00000000u
#define MK_FORCED_WMASK           0x00000000u
#define MK_FORCED_COUNT_MASK      0x0000FFFFu

/* CREDIT_CAP, credit pool cap in engine cycles, 0 for the default cap */
#define MK_CREDIT_CAP             0x38u
#define MK_CREDIT_CAP_RESET       0x00000000u
#define MK_CREDIT_CAP_WMASK       0x007FFFFFu

/* CREDIT, credit pool, two's complement, read only */
#define MK_CREDIT                 0x3Cu
#define MK_CREDIT_RESET           0x00000000u
#define MK_CREDIT_WMASK           0x00000000u

/* RESTORE, one bit per set */
#define MK_RESTORE                0x40u
#define MK_RESTORE_RESET          0x00000000u
#define MK_RESTORE_WMASK          0x0000FFFFu

/* SW_WRITTEN, one bit per set, read only */
#define MK_SW_WRITTEN             0x44u
#define MK_SW_WRITTEN_RESET       0x0000FFFFu
#define MK_SW_WRITTEN_WMASK       0x00000000u

/* ADAPT_CTRL, adaptation enables, sampled when a unit loads a gate */
#define MK_ADAPT_CTRL             0x48u
#define MK_ADAPT_CTRL_RESET       0x00000000u
#define MK_ADAPT_CTRL_WMASK       0x00000003u
#define MK_ADAPT_CTRL_EQ          (1u << 0)
#define MK_ADAPT_CTRL_DET         (1u << 1)

/* WSTAT, a read pops one write status */
#define MK_WSTAT                  0x50u
#define MK_WSTAT_RESET            0x00000000u
#define MK_WSTAT_WMASK            0x00000000u
#define MK_WSTAT_TAG_SHIFT        0u
#define MK_WSTAT_TAG_MASK         0x0000FFFFu
#define MK_WSTAT_UNDERRUN_MASK    0x00010000u
#define MK_WSTAT_EARLY_END_MASK   0x00020000u
#define MK_WSTAT_LENGTH_MASK      0x00040000u
#define MK_WSTAT_TAG_MISMATCH_MASK 0x00080000u
#define MK_WSTAT_REFUSED_MASK     0x00100000u
#define MK_WSTAT_DROPPED_MASK     0x00200000u
#define MK_WSTAT_VALID_MASK       0x80000000u

/* WSTAT_LEVEL, read only */
#define MK_WSTAT_LEVEL            0x54u
#define MK_WSTAT_LEVEL_RESET      0x00000000u
#define MK_WSTAT_LEVEL_WMASK      0x00000000u
#define MK_WSTAT_DEPTH            8u

/* STATS_LO and STATS_HI, the head status beat, a read of STATS_HI pops it */
#define MK_STATS_LO               0x60u
#define MK_STATS_LO_RESET         0x00000000u
#define MK_STATS_LO_WMASK         0x00000000u
#define MK_STATS_HI               0x64u
#define MK_STATS_HI_RESET         0x00000000u
#define MK_STATS_HI_WMASK         0x00000000u

/* STATS_LEVEL, read only */
#define MK_STATS_LEVEL            0x68u
#define MK_STATS_LEVEL_RESET      0x00000000u
#define MK_STATS_LEVEL_WMASK      0x00000000u
#define MK_STATS_DEPTH            16u

/* SERVO_DROP and SERVO_MISS, saturating servo counters, read only */
#define MK_SERVO_DROP             0x70u
#define MK_SERVO_DROP_RESET       0x00000000u
#define MK_SERVO_DROP_WMASK       0x00000000u
#define MK_SERVO_MISS             0x74u
#define MK_SERVO_MISS_RESET       0x00000000u
#define MK_SERVO_MISS_WMASK       0x00000000u
#define MK_SERVO_MISS_NOMARK_MASK 0x0000FFFFu
#define MK_SERVO_MISS_TRUNC_MASK  0xFFFF0000u

/* ERASE_STAT, a read pops one erased-bit count */
#define MK_ERASE_STAT             0x80u
#define MK_ERASE_STAT_RESET       0x00000000u
#define MK_ERASE_STAT_WMASK       0x00000000u
#define MK_ERASE_STAT_TAG_SHIFT   0u
#define MK_ERASE_STAT_TAG_MASK    0x0000FFFFu
#define MK_ERASE_STAT_COUNT_SHIFT 16u
#define MK_ERASE_STAT_COUNT_MASK  0x7FFF0000u
#define MK_ERASE_STAT_VALID_MASK  0x80000000u

/* ERASE_LEVEL, read only */
#define MK_ERASE_LEVEL            0x84u
#define MK_ERASE_LEVEL_RESET      0x00000000u
#define MK_ERASE_LEVEL_WMASK      0x00000000u
#define MK_ERASE_DEPTH            16u

/* Recovery slot s at MK_RECOVERY_BASE + MK_RSLOT_STRIDE * s */
#define MK_RSLOT_STRIDE           0x100u
#define MK_RSTATUS                0x00u
#define MK_RSTATUS_STATE_MASK     0x00000007u
#define MK_RSTATUS_TAG_SHIFT      16u
#define MK_RSTATUS_TAG_MASK       0xFFFF0000u
#define MK_RFIRST                 0x04u
#define MK_RFIRST_FIRST_MASK      0x0000000Fu
#define MK_RFIRST_LAST_SHIFT      4u
#define MK_RFIRST_LAST_MASK       0x000000F0u
#define MK_RFIRST_ITER_SHIFT      8u
#define MK_RFIRST_ITER_MASK       0x0000FF00u
#define MK_RFIRST_GLOBALS_SHIFT   16u
#define MK_RFIRST_GLOBALS_MASK    0x00070000u
#define MK_RFIRST_HAS_RESULT      (1u << 19)
#define MK_RCMD                   0x08u
#define MK_RCMD_OP_REDECODE       0x1u
#define MK_RCMD_OP_RELEASE        0x2u
#define MK_RCMD_SET_FIR           (1u << 8)
#define MK_RCMD_SET_TARGET        (1u << 9)
#define MK_RCMD_SET_ERASE         (1u << 10)
#define MK_RCMD_SET_LIMITS        (1u << 11)
#define MK_RERROR                 0x0Cu
#define MK_RERROR_NONE            0u
#define MK_RERROR_EMPTY           1u
#define MK_RERROR_BUSY            2u
#define MK_RERROR_CODE            3u
#define MK_RERROR_OP              4u
#define MK_RLIMITS                0x10u
#define MK_RERASE                 0x14u
#define MK_RWINDOW                0x18u
#define MK_RTARGET                0x1Cu
#define MK_RTAP(reader, tap)      (0x40u + 4u * (16u * (reader) + (tap)))

#endif
