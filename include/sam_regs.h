/* Samarinda-ECC register map */
#ifndef SAM_REGS_H
#define SAM_REGS_H

/* Register offsets from the block base, 32-bit registers */
#define SAM_ID_OFFSET             0x000u
#define SAM_CTRL_OFFSET           0x004u
#define SAM_CAP_OFFSET            0x008u
#define SAM_DEADLINE_OFFSET       0x00Cu
#define SAM_VOTE_OFFSET           0x010u
#define SAM_DTD_WINDOW_OFFSET     0x014u
#define SAM_DTD_THRESH_OFFSET     0x018u
#define SAM_IRQ_EN_OFFSET         0x01Cu
#define SAM_IRQ_STATUS_OFFSET     0x020u
#define SAM_STATUS_OFFSET         0x024u
#define SAM_BSQ_DATA0_OFFSET      0x028u
#define SAM_BSQ_DATA1_OFFSET      0x02Cu
#define SAM_BSQ_DATA2_OFFSET      0x030u
#define SAM_BSQ_DATA3_OFFSET      0x034u
#define SAM_BSQ_POP_OFFSET        0x038u
#define SAM_DEAD_TRACKS_OFFSET    0x03Cu
#define SAM_CNT_BLOCKS_OFFSET     0x040u
#define SAM_CNT_CLEAN_OFFSET      0x044u
#define SAM_CNT_FAILED_OFFSET     0x048u
#define SAM_CNT_EARLY_OFFSET      0x04Cu
#define SAM_CNT_DROPPED_OFFSET    0x050u
#define SAM_CNT_ROW_CORR_OFFSET   0x054u
#define SAM_CNT_COL_CORR_OFFSET   0x058u
#define SAM_CNT_LATE_OFFSET       0x05Cu
#define SAM_CNT_DUP_OFFSET        0x060u
#define SAM_CNT_MALFORMED_OFFSET  0x064u
#define SAM_CNT_BUF_READS_OFFSET  0x068u
#define SAM_CNT_SOLVER_OFFSET     0x06Cu
#define SAM_CNT_CHIEN_OFFSET      0x070u
#define SAM_CNT_QUEUE_OVF_OFFSET  0x074u
#define SAM_WR_BLOCK_OFFSET       0x078u
#define SAM_RETRY_OFFSET          0x07Cu
#define SAM_VFY_TIMEOUT_OFFSET    0x080u
#define SAM_HOLD_OFFSET           0x084u
#define SAM_CNT_WR_BLOCKS_OFFSET  0x088u
#define SAM_CNT_REWRITES_OFFSET   0x08Cu
#define SAM_CNT_VFY_BAD_OFFSET    0x090u
#define SAM_CNT_RWQ_OVF_OFFSET    0x094u
#define SAM_CNT_FULL_REWRITE_OFFSET 0x098u
#define SAM_CNT_VFY_DISCARD_OFFSET  0x09Cu
#define SAM_CNT_RD_DISCARD_OFFSET 0x0A0u
#define SAM_CNT_HOST_ERR_OFFSET   0x0A4u
#define SAM_CNT_STAGED_OFFSET     0x0A8u
#define SAM_CNT_REDECODED_OFFSET  0x0ACu
#define SAM_FLAG_LIMIT_OFFSET     0x0B0u
#define SAM_CNT_FLAGGED_OFFSET    0x0B4u
#define SAM_CNT_FLAG_DROP_OFFSET  0x0B8u
#define SAM_RETAIN_OFFSET         0x0BCu
#define SAM_RETAIN_STATUS_OFFSET  0x0C0u
#define SAM_CNT_RETAINED_OFFSET   0x0C4u
#define SAM_CNT_COMBINED_OFFSET   0x0C8u
#define SAM_CNT_COMBINED_CLEAN_OFFSET 0x0CCu
#define SAM_CNT_RETAIN_FREED_OFFSET   0x0D0u
#define SAM_DECODE_OFFSET         0x0D4u
#define SAM_CNT_OVERLAP_OFFSET    0x0D8u
#define SAM_ACCUM_OFFSET          0x0DCu
#define SAM_CNT_ACCUM_OFFSET      0x0E0u
#define SAM_CNT_ACC_FB_DISABLED_OFFSET 0x0E4u
#define SAM_CNT_ACC_FB_NONE_OFFSET     0x0E8u
#define SAM_CNT_ACC_FB_DUP_OFFSET      0x0ECu
#define SAM_CNT_ACC_FB_OVF_OFFSET      0x0F0u

/* Accesses at or above this offset, or not word-aligned, return PSLVERR */
#define SAM_REG_END               0x0F4u

/* ID */
#define SAM_ID_VALUE              0x53414D01u

/* CTRL */
#define SAM_CTRL_MODE_SHIFT       0u
#define SAM_CTRL_MODE_MASK        0x00000001u
#define SAM_CTRL_MODE_READ        0u
#define SAM_CTRL_MODE_WRITE       1u
#define SAM_CTRL_FLUSH_SHIFT      8u
#define SAM_CTRL_FLUSH_MASK       0x00000100u
#define SAM_CTRL_STATS_CLR_SHIFT  9u
#define SAM_CTRL_STATS_CLR_MASK   0x00000200u
#define SAM_CTRL_RETAIN_ARM_SHIFT 10u
#define SAM_CTRL_RETAIN_ARM_MASK  0x00000400u
#define SAM_CTRL_RETAIN_RELEASE_SHIFT 11u
#define SAM_CTRL_RETAIN_RELEASE_MASK  0x00000800u

/* CAP, half-iteration cap, a write of 0 stores 1 */
#define SAM_CAP_SHIFT             0u
#define SAM_CAP_MASK              0x000003FFu

/* DEADLINE, cycles from the end of a read block's syndrome pass, or from the first send of a
   written block's row 255, 0 disables it */
#define SAM_DEADLINE_SHIFT        0u
#define SAM_DEADLINE_MASK         0x00FFFFFFu

/* VOTE, post-processing vote threshold, a write of 0 stores 1 */
#define SAM_VOTE_SHIFT            0u
#define SAM_VOTE_MASK             0x000001FFu

/* DTD_WINDOW, rows per track, stored as 1 to 4,096 */
#define SAM_DTD_WINDOW_SHIFT      0u
#define SAM_DTD_WINDOW_MASK       0x00001FFFu
#define SAM_DTD_WINDOW_MAX        4096u

/* DTD_THRESH */
#define SAM_DTD_DEAD_SHIFT        0u
#define SAM_DTD_DEAD_MASK         0x00001FFFu
#define SAM_DTD_LIVE_SHIFT        16u
#define SAM_DTD_LIVE_MASK         0x1FFF0000u

/* IRQ_EN and IRQ_STATUS bits, IRQ_STATUS is write 1 to clear */
#define SAM_IRQ_RECORD            0x00000001u
#define SAM_IRQ_QUEUE_OVF         0x00000002u
#define SAM_IRQ_DROPPED           0x00000004u
#define SAM_IRQ_PREEMPT           0x00000008u
#define SAM_IRQ_DEADLINE          0x00000010u
#define SAM_IRQ_ERASE_OFF         0x00000020u
#define SAM_IRQ_FAILED            0x00000040u
#define SAM_IRQ_FULL_REWRITE      0x00000080u
#define SAM_IRQ_HOST_ERR          0x00000100u
#define SAM_IRQ_REDECODED         0x00000200u
#define SAM_IRQ_ALL               0x000003FFu

/* STATUS, free slots and IDLE are those of the mode in force */
#define SAM_STATUS_FREE_SLOTS_SHIFT   0u
#define SAM_STATUS_FREE_SLOTS_MASK    0x00000007u
#define SAM_STATUS_IDLE_SHIFT         3u
#define SAM_STATUS_IDLE_MASK          0x00000008u
#define SAM_STATUS_MODE_ACTIVE_SHIFT  4u
#define SAM_STATUS_MODE_ACTIVE_MASK   0x00000010u
#define SAM_STATUS_QUEUE_LEVEL_SHIFT  8u
#define SAM_STATUS_QUEUE_LEVEL_MASK   0x00001F00u
#define SAM_STATUS_CTX_BUSY_SHIFT     16u
#define SAM_STATUS_CTX_BUSY_MASK      0x00030000u

/* Block-status queue, BSQ_DATA0 to 3 hold descriptor beats 0 and 1 of the head record */
#define SAM_BSQ_DEPTH             16u
#define SAM_BSQ_BLOCK_SHIFT       0u
#define SAM_BSQ_BLOCK_MASK        0x0000FFFFu
#define SAM_BSQ_CLEAN             0x00010000u
#define SAM_BSQ_FAILED            0x00020000u
#define SAM_BSQ_CAP               0x00040000u
#define SAM_BSQ_PREEMPT           0x00080000u
#define SAM_BSQ_DEADLINE          0x00100000u
#define SAM_BSQ_REREAD            0x00200000u
#define SAM_BSQ_DROPPED           0x00400000u
#define SAM_BSQ_ERASE_OFF         0x00800000u
#define SAM_BSQ_UNDECODED         0x01000000u
#define SAM_BSQ_REDECODED         0x02000000u
#define SAM_BSQ_WRITE             0x04000000u
#define SAM_BSQ_RETAINED          0x08000000u
#define SAM_BSQ_COMBINED          0x10000000u
#define SAM_BSQ_ACCUMULATED       0x20000000u
/* BSQ_DATA1 */
#define SAM_BSQ_H_SHIFT           0u
#define SAM_BSQ_H_MASK            0x000003FFu
#define SAM_BSQ_PP_ROUNDS_SHIFT   10u
#define SAM_BSQ_PP_ROUNDS_MASK    0x0000FC00u
#define SAM_BSQ_DROP_COUNT_SHIFT  16u
#define SAM_BSQ_DROP_COUNT_MASK   0xFFFF0000u
/* The same bits hold the flagged-byte count of a read record that is not a drop record */
#define SAM_BSQ_FLAGGED_SHIFT     16u
#define SAM_BSQ_FLAGGED_MASK      0xFFFF0000u
/* BSQ_DATA2 is the erasure mask, one bit per track */
/* BSQ_DATA3 */
#define SAM_BSQ_EPS_SHIFT         0u
#define SAM_BSQ_EPS_MASK          0x000001FFu
#define SAM_BSQ_MISSING_SHIFT     16u
#define SAM_BSQ_MISSING_MASK      0x01FF0000u
#define SAM_BSQ_REPLACED_SHIFT    25u
#define SAM_BSQ_REPLACED_MASK     0xFE000000u

/* Write records (SAM_BSQ_WRITE set): BSQ_DATA0 */
#define SAM_BSQ_WR_DONE           0x00010000u
#define SAM_BSQ_WR_FULL_REWRITE   0x00020000u
#define SAM_BSQ_WR_OVERFLOW       0x00040000u
#define SAM_BSQ_WR_RETRY          0x00080000u
#define SAM_BSQ_WR_DEADLINE       0x00100000u
#define SAM_BSQ_WR_HOST_SHORT     0x00200000u
#define SAM_BSQ_WR_HOST_LONG      0x00400000u
#define SAM_BSQ_WR_HOST_KEEP      0x00800000u
/* Write records: BSQ_DATA1 */
#define SAM_BSQ_WR_REWRITES_SHIFT 0u
#define SAM_BSQ_WR_REWRITES_MASK  0x000003FFu
#define SAM_BSQ_WR_VFY_BAD_SHIFT  16u
#define SAM_BSQ_WR_VFY_BAD_MASK   0x03FF0000u

/* WR_BLOCK, number of the next written block, reads give the number in force */
#define SAM_WR_BLOCK_SHIFT        0u
#define SAM_WR_BLOCK_MASK         0x0000FFFFu

/* RETRY, rewrites of one row before a full rewrite, a write of 0 stores 1 */
#define SAM_RETRY_SHIFT           0u
#define SAM_RETRY_MASK            0x0000000Fu

/* VFY_TIMEOUT, verify window timeout in cycles, stored as 4,096 or more */
#define SAM_VFY_TIMEOUT_SHIFT     0u
#define SAM_VFY_TIMEOUT_MASK      0x00FFFFFFu
#define SAM_VFY_TIMEOUT_MIN       4096u

/* HOLD, cycles a failed read block is held, 0 disables staging and holding */
#define SAM_HOLD_SHIFT            0u
#define SAM_HOLD_MASK             0x00FFFFFFu

/* FLAG_LIMIT, most erasures of a column with byte flags, 0 disables byte flags.
   Bits [7:0] are written and a value above 31 stores 31. */
#define SAM_FLAG_LIMIT_SHIFT      0u
#define SAM_FLAG_LIMIT_MASK       0x0000001Fu
#define SAM_FLAG_LIMIT_WRITE_MASK 0x000000FFu
#define SAM_FLAG_LIMIT_MAX        31u

/* RETAIN, keep a block whose descriptor sets FAILED or REREAD for a combine */
#define SAM_RETAIN_ENABLE_SHIFT   0u
#define SAM_RETAIN_ENABLE_MASK    0x00000001u

/* RETAIN_STATUS, the block number is 0 while no block is retained */
#define SAM_RETAIN_STATUS_VALID_SHIFT     0u
#define SAM_RETAIN_STATUS_VALID_MASK      0x00000001u
#define SAM_RETAIN_STATUS_ARMED_SHIFT     1u
#define SAM_RETAIN_STATUS_ARMED_MASK      0x00000002u
#define SAM_RETAIN_STATUS_COMBINING_SHIFT 2u
#define SAM_RETAIN_STATUS_COMBINING_MASK  0x00000004u
#define SAM_RETAIN_STATUS_BLOCK_SHIFT     16u
#define SAM_RETAIN_STATUS_BLOCK_MASK      0xFFFF0000u

/* DECODE, decode contexts in use, a write of 0 stores 1 and of 3 stores 2 */
#define SAM_DECODE_CONTEXTS_SHIFT 0u
#define SAM_DECODE_CONTEXTS_MASK  0x00000003u
#define SAM_DECODE_CONTEXTS_MAX   2u

/* ACCUM, accumulate the column syndromes of a block as its rows arrive, sampled at the open */
#define SAM_ACCUM_ENABLE_SHIFT    0u
#define SAM_ACCUM_ENABLE_MASK     0x00000001u

/* Reset values */
#define SAM_ID_RESET              0x53414D01u
#define SAM_CTRL_RESET            0x00000000u
#define SAM_CAP_RESET             350u
#define SAM_DEADLINE_RESET        29000u
#define SAM_VOTE_RESET            33u
#define SAM_DTD_WINDOW_RESET      32u
#define SAM_DTD_THRESH_RESET      0x00040000u
#define SAM_IRQ_EN_RESET          0x00000000u
#define SAM_IRQ_STATUS_RESET      0x00000000u
#define SAM_STATUS_RESET          0x0000000Eu
#define SAM_BSQ_DATA_RESET        0x00000000u
#define SAM_DEAD_TRACKS_RESET     0x00000000u
#define SAM_WR_BLOCK_RESET        0x00000000u
#define SAM_RETRY_RESET           3u
#define SAM_VFY_TIMEOUT_RESET     8720u
#define SAM_HOLD_RESET            34880u
#define SAM_FLAG_LIMIT_RESET      30u
#define SAM_RETAIN_RESET          0x00000001u
#define SAM_RETAIN_STATUS_RESET   0x00000000u
#define SAM_DECODE_RESET          0x00000002u
#define SAM_ACCUM_RESET           0x00000001u
#define SAM_CNT_RESET             0x00000000u

/* Counters are 32 bits and saturate at this value */
#define SAM_CNT_MAX               0xFFFFFFFFu

#endif /* SAM_REGS_H */
