// ============================================================================
// hly_regs.h : Henley-LLC register offsets and fields
// ============================================================================

#ifndef HLY_REGS_H
#define HLY_REGS_H

// Field helpers: shift, then mask of the field in place
#define HLY_FIELD_GET(reg, name)        (((reg) & name##_MASK) >> name##_SHIFT)
#define HLY_FIELD_SET(name, value)      ((((unsigned)(value)) << name##_SHIFT) & name##_MASK)

// ============================================================================
// Global registers
// ============================================================================

#define HLY_ID                          0x000u
#define HLY_ID_VALUE                    0x484C5901u

#define HLY_CONFIG                      0x004u
#define HLY_CONFIG_LOG2_SLICES_SHIFT    0
#define HLY_CONFIG_LOG2_SLICES_MASK     0x0000000Fu
#define HLY_CONFIG_LOG2_SETS_SHIFT      4
#define HLY_CONFIG_LOG2_SETS_MASK       0x000000F0u
#define HLY_CONFIG_WAYS_SHIFT           8
#define HLY_CONFIG_WAYS_MASK            0x0000FF00u

#define HLY_STATUS                      0x008u
#define HLY_STATUS_INIT_DONE_SHIFT      0
#define HLY_STATUS_INIT_DONE_MASK       0x00000001u
#define HLY_STATUS_COMMIT_PENDING_SHIFT 1
#define HLY_STATUS_COMMIT_PENDING_MASK  0x00000002u
#define HLY_STATUS_MAINT_BUSY_SHIFT     2
#define HLY_STATUS_MAINT_BUSY_MASK      0x00000004u

#define HLY_COMMIT                      0x00Cu
#define HLY_COMMIT_GO_SHIFT             0
#define HLY_COMMIT_GO_MASK              0x00000001u

#define HLY_AGE_LIMIT                   0x010u
#define HLY_AGE_LIMIT_CYCLES_SHIFT      0
#define HLY_AGE_LIMIT_CYCLES_MASK       0x000000FFu
#define HLY_AGE_LIMIT_RESET             64u

#define HLY_COALESCE_WAIT               0x014u
#define HLY_COALESCE_WAIT_CYCLES_SHIFT  0
#define HLY_COALESCE_WAIT_CYCLES_MASK   0x000000FFu
#define HLY_COALESCE_WAIT_RESET         8u

#define HLY_SCRUB_INTERVAL              0x018u
#define HLY_SCRUB_INTERVAL_CYCLES_SHIFT 0
#define HLY_SCRUB_INTERVAL_CYCLES_MASK  0x00FFFFFFu

// ============================================================================
// Interrupts
// ============================================================================

#define HLY_INT_CAUSE                   0x020u
#define HLY_INT_ENABLE                  0x024u

#define HLY_INT_ERR_DECERR              (1u << 0)
#define HLY_INT_ERR_BURST               (1u << 1)
#define HLY_INT_ERR_WLAST               (1u << 2)
#define HLY_INT_ERR_MEM_RD              (1u << 3)
#define HLY_INT_ERR_MEM_WR              (1u << 4)
#define HLY_INT_ERR_ECC_CORR            (1u << 5)
#define HLY_INT_ERR_ECC_UNCORR          (1u << 6)
#define HLY_INT_ERR_TAG_UNCORR          (1u << 7)
#define HLY_INT_ERR_POISON_READ         (1u << 8)
#define HLY_INT_ERR_STASH_NOWIN         (1u << 9)
#define HLY_INT_ERR_CONS_REFUSED        (1u << 10)
#define HLY_INT_ERR_STASH_PROTO         (1u << 11)
#define HLY_INT_COMMIT_DONE             (1u << 16)
#define HLY_INT_MAINT_DONE              (1u << 17)
#define HLY_INT_RING_WMARK              (1u << 18)
#define HLY_INT_REC_WMARK               (1u << 19)
#define HLY_INT_REC_WMARK1              (1u << 20)
#define HLY_INT_CAP_MISS                (1u << 21)
#define HLY_INT_CAP_LOCK                (1u << 22)
#define HLY_INT_ALL                     0x007F0FFFu

// ============================================================================
// Error log
// ============================================================================

#define HLY_ERRLOG_INFO                 0x030u
#define HLY_ERRLOG_INFO_CAUSE_SHIFT     0
#define HLY_ERRLOG_INFO_CAUSE_MASK      0x0000001Fu
#define HLY_ERRLOG_INFO_SOURCE_SHIFT    8
#define HLY_ERRLOG_INFO_SOURCE_MASK     0x00000F00u
#define HLY_ERRLOG_INFO_VALID_SHIFT     31
#define HLY_ERRLOG_INFO_VALID_MASK      0x80000000u

#define HLY_ERRLOG_ADDR_LO              0x034u
#define HLY_ERRLOG_ADDR_HI              0x038u
#define HLY_ERRLOG_ADDR_HI_MASK         0x000000FFu

#define HLY_ERRLOG_COUNT                0x03Cu
#define HLY_ERRLOG_COUNT_COUNT_SHIFT    0
#define HLY_ERRLOG_COUNT_COUNT_MASK     0x7FFFFFFFu
#define HLY_ERRLOG_COUNT_OVERFLOW_SHIFT 31
#define HLY_ERRLOG_COUNT_OVERFLOW_MASK  0x80000000u

// Error causes and sources as logged
#define HLY_ERR_DECERR                  0u
#define HLY_ERR_BURST                   1u
#define HLY_ERR_WLAST                   2u
#define HLY_ERR_MEM_RD                  3u
#define HLY_ERR_MEM_WR                  4u
#define HLY_ERR_ECC_CORR                5u
#define HLY_ERR_ECC_UNCORR              6u
#define HLY_ERR_TAG_UNCORR              7u
#define HLY_ERR_POISON_READ             8u
#define HLY_ERR_STASH_NOWIN             9u
#define HLY_ERR_CONS_REFUSED            10u
#define HLY_ERR_STASH_PROTO             11u

#define HLY_ERR_SRC_HOST(n)             ((unsigned)(n))
#define HLY_ERR_SRC_STASH               4u
#define HLY_ERR_SRC_REGS                5u
#define HLY_ERR_SRC_MAINT               6u
#define HLY_ERR_SRC_STASH1              7u
#define HLY_ERR_SRC_SLICE(n)            (8u + (unsigned)(n))

// ============================================================================
// Partitions
// ============================================================================

#define HLY_PARTS                       8u
#define HLY_PART_MASK(p)                (0x040u + 4u * (unsigned)(p))
#define HLY_PART_MASK_WAYS_SHIFT        0
#define HLY_PART_MASK_WAYS_MASK         0x0000FFFFu
#define HLY_PART_MASK_RESET             0x0000FFFFu

// ============================================================================
// Memory bandwidth regulation
// ============================================================================

#define HLY_MEM_PORTS                   2u
#define HLY_BW_CTRL(p)                  (0x0C0u + 4u * (unsigned)(p))
#define HLY_BW_CTRL_MODE_SHIFT          0
#define HLY_BW_CTRL_MODE_MASK           0x00000003u
#define HLY_BW_CTRL_RATE_SHIFT          2
#define HLY_BW_CTRL_RATE_MASK           0x00003FFCu
#define HLY_BW_CTRL_BURST_SHIFT         16
#define HLY_BW_CTRL_BURST_MASK          0x03FF0000u

#define HLY_BW_MODE_OFF                 0u
#define HLY_BW_MODE_SOFT                1u
#define HLY_BW_MODE_HARD                2u

// RATE is in 1/4096 line per cycle, BURST in lines
#define HLY_BW_RATE_ONE_LINE            4096u
#define HLY_BW_BURST_MAX                1023u

// ============================================================================
// Windows
// ============================================================================

#define HLY_WINDOWS                     16u
#define HLY_WIN_SHADOW(w)               (0x100u + 16u * (unsigned)(w))
#define HLY_WIN_ACTIVE(w)               (0x200u + 16u * (unsigned)(w))

// Offsets inside one window
#define HLY_WIN_CTRL                    0x0u
#define HLY_WIN_BASE                    0x4u
#define HLY_WIN_LIMIT                   0x8u
#define HLY_WIN_REMAP                   0xCu

#define HLY_WIN_CTRL_EN_SHIFT           0
#define HLY_WIN_CTRL_EN_MASK            0x00000001u
#define HLY_WIN_CTRL_CACHEABLE_SHIFT    1
#define HLY_WIN_CTRL_CACHEABLE_MASK     0x00000002u
#define HLY_WIN_CTRL_MODE_SHIFT         2
#define HLY_WIN_CTRL_MODE_MASK          0x0000000Cu
#define HLY_WIN_CTRL_ISO_SHIFT          4
#define HLY_WIN_CTRL_ISO_MASK           0x00000010u
#define HLY_WIN_CTRL_PART_SHIFT         5
#define HLY_WIN_CTRL_PART_MASK          0x000000E0u
#define HLY_WIN_CTRL_RING_SHIFT         8
#define HLY_WIN_CTRL_RING_MASK          0x00000700u
#define HLY_WIN_CTRL_NT_SHIFT           11
#define HLY_WIN_CTRL_NT_MASK            0x00000800u
#define HLY_WIN_CTRL_DISCARD_SHIFT      12
#define HLY_WIN_CTRL_DISCARD_MASK       0x00001000u

#define HLY_WIN_MODE_NORMAL             0u
#define HLY_WIN_MODE_RING               1u
#define HLY_WIN_MODE_BYPASS             2u

// BASE, LIMIT and REMAP hold PA[39:20]
#define HLY_WIN_MB_SHIFT                0
#define HLY_WIN_MB_MASK                 0x000FFFFFu
#define HLY_WIN_MB_OF_PA(pa)            ((unsigned)(((unsigned long long)(pa) >> 20) & 0xFFFFFu))

// ============================================================================
// Rings
// ============================================================================

#define HLY_RINGS                       8u
#define HLY_RING(r)                     (0x400u + 32u * (unsigned)(r))

// Offsets inside one ring
#define HLY_RING_CTRL                   0x00u
#define HLY_RING_BASE                   0x04u
#define HLY_RING_SIZE                   0x08u
#define HLY_RING_PROD                   0x0Cu
#define HLY_RING_CONS                   0x10u
#define HLY_RING_WMARK                  0x14u
#define HLY_RING_LOSS_LO                0x18u
#define HLY_RING_LOSS_HI                0x1Cu

#define HLY_RING_CTRL_EN_SHIFT          0
#define HLY_RING_CTRL_EN_MASK           0x00000001u
#define HLY_RING_CTRL_POLICY_SHIFT      1
#define HLY_RING_CTRL_POLICY_MASK       0x00000006u
#define HLY_RING_CTRL_PORT_SHIFT        3
#define HLY_RING_CTRL_PORT_MASK         0x00000008u
#define HLY_RING_CTRL_CHANNEL_MAP_SHIFT 8
#define HLY_RING_CTRL_CHANNEL_MAP_MASK  0x0000FF00u
#define HLY_RING_CTRL_INFLIGHT_SHIFT    16
#define HLY_RING_CTRL_INFLIGHT_MASK     0x00010000u

#define HLY_RING_POLICY_BACKPRESSURE    0u
#define HLY_RING_POLICY_OVERWRITE       1u
#define HLY_RING_POLICY_DROP_NEWEST     2u
#define HLY_RING_POLICY_CAPTURE         3u

#define HLY_RING_BASE_MB_SHIFT          0
#define HLY_RING_BASE_MB_MASK           0x000FFFFFu
#define HLY_RING_SIZE_MB_SHIFT          0
#define HLY_RING_SIZE_MB_MASK           0x000000FFu

// Producer and consumer pointers: offset in lines (records for the record ring) and wrap bit
#define HLY_PTR_OFFSET_SHIFT            0
#define HLY_PTR_OFFSET_MASK             0x00FFFFFFu
#define HLY_PTR_WRAP_SHIFT              31
#define HLY_PTR_WRAP_MASK               0x80000000u
#define HLY_LINES_PER_MB                16384u

#define HLY_RING_WMARK_LINES_SHIFT      0
#define HLY_RING_WMARK_LINES_MASK       0x00FFFFFFu

// ============================================================================
// Trigger capture, one register block per ring
// ============================================================================

#define HLY_CAP(r)                      (0x300u + 32u * (unsigned)(r))

// Offsets inside one block
#define HLY_CAP_CTRL                    0x00u
#define HLY_CAP_POST                    0x04u
#define HLY_CAP_TRIGGER                 0x08u
#define HLY_CAP_FREE                    0x0Cu
#define HLY_CAP_STATUS                  0x10u
#define HLY_CAP_MISSED                  0x14u

#define HLY_CAP_CTRL_LOG2_SEGS_SHIFT    0
#define HLY_CAP_CTRL_LOG2_SEGS_MASK     0x00000007u
#define HLY_CAP_CTRL_RESET              1u
#define HLY_CAP_LOG2_SEGS_MIN           1u
#define HLY_CAP_LOG2_SEGS_MAX           4u

#define HLY_CAP_POST_LINES_SHIFT        0
#define HLY_CAP_POST_LINES_MASK         0x00FFFFFFu

#define HLY_CAP_TRIGGER_GO_SHIFT        0
#define HLY_CAP_TRIGGER_GO_MASK         0x00000001u

#define HLY_CAP_FREE_SEGS_SHIFT         0
#define HLY_CAP_FREE_SEGS_MASK          0x0000FFFFu

#define HLY_CAP_STATUS_LOCKED_SHIFT     0
#define HLY_CAP_STATUS_LOCKED_MASK      0x0000FFFFu
#define HLY_CAP_STATUS_ACTIVE_SHIFT     16
#define HLY_CAP_STATUS_ACTIVE_MASK      0x000F0000u
#define HLY_CAP_STATUS_RESERVED_SHIFT   20
#define HLY_CAP_STATUS_RESERVED_MASK    0x00F00000u
#define HLY_CAP_STATUS_CLOSING_SHIFT    24
#define HLY_CAP_STATUS_CLOSING_MASK     0x0F000000u
#define HLY_CAP_STATUS_STATE_SHIFT      28
#define HLY_CAP_STATUS_STATE_MASK       0x30000000u

#define HLY_CAP_STATE_IDLE              0u
#define HLY_CAP_STATE_ARMED             1u
#define HLY_CAP_STATE_POST              2u
#define HLY_CAP_STATE_CLOSING           3u

// Lines of one segment, and the largest CAP_POST for it
#define HLY_CAP_SEG_LINES(size_mb, log2_segs) \
  ((HLY_LINES_PER_MB * (unsigned)(size_mb)) >> (unsigned)(log2_segs))
#define HLY_CAP_POST_MAX(size_mb, log2_segs) \
  (HLY_CAP_SEG_LINES(size_mb, log2_segs) - 64u)

// ============================================================================
// Record rings, one per stash port
// ============================================================================

#define HLY_STASH_PORTS                 2u
#define HLY_REC_CTRL(p)                 (0x500u + 32u * (unsigned)(p) + 0x00u)
#define HLY_REC_BASE(p)                 (0x500u + 32u * (unsigned)(p) + 0x04u)
#define HLY_REC_SIZE(p)                 (0x500u + 32u * (unsigned)(p) + 0x08u)
#define HLY_REC_PROD(p)                 (0x500u + 32u * (unsigned)(p) + 0x0Cu)
#define HLY_REC_CONS(p)                 (0x500u + 32u * (unsigned)(p) + 0x10u)
#define HLY_REC_WMARK(p)                (0x500u + 32u * (unsigned)(p) + 0x14u)

#define HLY_REC_CTRL_EN_SHIFT           0
#define HLY_REC_CTRL_EN_MASK            0x00000001u
#define HLY_REC_CTRL_PART_SHIFT         5
#define HLY_REC_CTRL_PART_MASK          0x000000E0u
#define HLY_REC_BASE_MB_SHIFT           0
#define HLY_REC_BASE_MB_MASK            0x000FFFFFu
#define HLY_REC_SIZE_MB_SHIFT           0
#define HLY_REC_SIZE_MB_MASK            0x000000FFu
#define HLY_REC_WMARK_RECORDS_SHIFT     0
#define HLY_REC_WMARK_RECORDS_MASK      0x00FFFFFFu

// Record layout in 32-bit words
#define HLY_REC_WORD_SEQ                0u
#define HLY_REC_WORD_INFO               1u
#define HLY_REC_WORD_TIMESTAMP_LO       2u
#define HLY_REC_WORD_TIMESTAMP_HI       3u
#define HLY_REC_WORD_DECLARED_LEN       4u
#define HLY_REC_WORD_RECEIVED_LEN       5u
#define HLY_REC_WORD_LOST               6u
#define HLY_REC_WORD_RING_OFFSET        7u
#define HLY_REC_WORD_CRC_RECEIVED       8u
#define HLY_REC_WORD_CRC_COMPUTED       9u
#define HLY_REC_WORD_CAPTURE            10u

#define HLY_REC_INFO_CHANNEL_SHIFT      0
#define HLY_REC_INFO_CHANNEL_MASK       0x0000000Fu
#define HLY_REC_INFO_CLASS_SHIFT        4
#define HLY_REC_INFO_CLASS_MASK         0x00000070u
#define HLY_REC_INFO_DROP_SHIFT         8
#define HLY_REC_INFO_DROP_MASK          0x0000FF00u
#define HLY_REC_INFO_RING_SHIFT         16
#define HLY_REC_INFO_RING_MASK          0x00070000u

#define HLY_REC_CAPTURE_SEG_SHIFT       0
#define HLY_REC_CAPTURE_SEG_MASK        0x0000000Fu
#define HLY_REC_CAPTURE_TRIGGER_SHIFT   8
#define HLY_REC_CAPTURE_TRIGGER_MASK    0x00000100u
#define HLY_REC_CAPTURE_END_SHIFT       9
#define HLY_REC_CAPTURE_END_MASK        0x00000200u

#define HLY_CLASS_GOOD                  0u
#define HLY_CLASS_GAP                   1u
#define HLY_CLASS_LATE                  2u
#define HLY_CLASS_DUPLICATE             3u
#define HLY_CLASS_CORRUPT               4u
#define HLY_CLASSES                     5u

#define HLY_DROP_NONE                   0u
#define HLY_DROP_HEADER                 1u
#define HLY_DROP_PARTIAL_BEAT           2u
#define HLY_DROP_TRUNCATED              3u
#define HLY_DROP_OVERLONG               4u
#define HLY_DROP_CRC                    5u
#define HLY_DROP_LATE                   6u
#define HLY_DROP_DUPLICATE              7u
#define HLY_DROP_NO_RING                8u
#define HLY_DROP_NO_WINDOW              9u
#define HLY_DROP_RING_FULL              10u

// ============================================================================
// Channels
// ============================================================================

// Channel c of stash port p is channel 8p + c of the block
#define HLY_CHANNELS                    16u
#define HLY_PORT_CHANNELS               8u
#define HLY_CHANNEL_OF_PORT(p, c)       (HLY_PORT_CHANNELS * (unsigned)(p) + (unsigned)(c))
#define HLY_CHANNEL(c)                  (0x600u + 16u * (unsigned)(c))

// Offsets inside one channel
#define HLY_CH_CTRL                     0x0u
#define HLY_CH_START_SEQ                0x4u
#define HLY_CH_EXPECT                   0x8u

#define HLY_CH_CTRL_EN_SHIFT            0
#define HLY_CH_CTRL_EN_MASK             0x00000001u
#define HLY_CH_CTRL_RESYNC_SHIFT        1
#define HLY_CH_CTRL_RESYNC_MASK         0x00000002u

// ============================================================================
// Maintenance
// ============================================================================

#define HLY_MAINT_CMD                   0x700u
#define HLY_MAINT_START_LO              0x704u
#define HLY_MAINT_START_HI              0x708u
#define HLY_MAINT_END_LO                0x70Cu
#define HLY_MAINT_END_HI                0x710u
#define HLY_MAINT_STATUS                0x714u
#define HLY_MAINT_KEPT                  0x718u

#define HLY_MAINT_CMD_OP_SHIFT          0
#define HLY_MAINT_CMD_OP_MASK           0x00000003u
#define HLY_MAINT_CMD_SCOPE_SHIFT       2
#define HLY_MAINT_CMD_SCOPE_MASK        0x0000000Cu
#define HLY_MAINT_CMD_PART_SHIFT        4
#define HLY_MAINT_CMD_PART_MASK         0x00000070u
#define HLY_MAINT_CMD_START_SHIFT       31
#define HLY_MAINT_CMD_START_MASK        0x80000000u

#define HLY_MAINT_OP_CLEAN              1u
#define HLY_MAINT_OP_INVALIDATE         2u
#define HLY_MAINT_OP_CLEAN_INVALIDATE   3u
#define HLY_MAINT_SCOPE_RANGE           0u
#define HLY_MAINT_SCOPE_PARTITION       1u
#define HLY_MAINT_SCOPE_ALL             2u

// START_LO and END_LO hold address bits 31:6 in place, the _HI registers bits 39:32
#define HLY_MAINT_ADDR_LO_MASK          0xFFFFFFC0u
#define HLY_MAINT_ADDR_HI_MASK          0x000000FFu

#define HLY_MAINT_STATUS_BUSY_SHIFT     0
#define HLY_MAINT_STATUS_BUSY_MASK      0x00000001u

// ============================================================================
// Events
// ============================================================================

#define HLY_EVT_SNAPSHOT                0x800u
#define HLY_EVT_SNAPSHOT_GO_SHIFT       0
#define HLY_EVT_SNAPSHOT_GO_MASK        0x00000001u

// 64-bit counters as a low word and a high word at the next offset
#define HLY_PART_OCC_LO(p)              (0x900u + 32u * (unsigned)(p) + 0x00u)
#define HLY_PART_OCC_HI(p)              (0x900u + 32u * (unsigned)(p) + 0x04u)
#define HLY_PART_HIT_LO(p)              (0x900u + 32u * (unsigned)(p) + 0x08u)
#define HLY_PART_HIT_HI(p)              (0x900u + 32u * (unsigned)(p) + 0x0Cu)
#define HLY_PART_MISS_LO(p)             (0x900u + 32u * (unsigned)(p) + 0x10u)
#define HLY_PART_MISS_HI(p)             (0x900u + 32u * (unsigned)(p) + 0x14u)
// Class counters of channels 8 to 15 lie 0x400 above those of channels 0 to 7
#define HLY_CH_CLASS(c)                 (0xA00u + 64u * ((unsigned)(c) + ((unsigned)(c) & 8u)))
#define HLY_CH_CLASS_LO(c, k)           (HLY_CH_CLASS(c) + 8u * (unsigned)(k))
#define HLY_CH_CLASS_HI(c, k)           (HLY_CH_CLASS(c) + 8u * (unsigned)(k) + 0x04u)
#define HLY_MEM_RD_LINES_LO(p, m)       (0xC00u + 64u * (unsigned)(p) + 32u * (unsigned)(m))
#define HLY_MEM_RD_LINES_HI(p, m)       (0xC04u + 64u * (unsigned)(p) + 32u * (unsigned)(m))
#define HLY_MEM_WR_LINES_LO(p, m)       (0xC08u + 64u * (unsigned)(p) + 32u * (unsigned)(m))
#define HLY_MEM_WR_LINES_HI(p, m)       (0xC0Cu + 64u * (unsigned)(p) + 32u * (unsigned)(m))

#endif
