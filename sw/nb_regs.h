#ifndef NB_REGS_H
#define NB_REGS_H

/* register byte offsets from the block base */
#define NB_ID_OFFSET             0x000u
#define NB_CONFIG_OFFSET         0x004u
#define NB_CTRL_OFFSET           0x008u
#define NB_STATUS_OFFSET         0x00Cu
#define NB_ORBIT_LEN_OFFSET      0x010u
#define NB_RESYNC_DELAY_OFFSET   0x014u
#define NB_OUT_DELAY_OFFSET      0x018u
#define NB_LINK_EN_OFFSET        0x01Cu
#define NB_QUIET_START_OFFSET    0x020u
#define NB_QUIET_LEN_OFFSET      0x024u
#define NB_HT_THRESHOLD_OFFSET   0x028u
#define NB_DEFAULT_WORD_OFFSET   0x02Cu
#define NB_DEFAULT_ACCEPT_OFFSET 0x030u
#define NB_MASK_OFFSET           0x034u
#define NB_VETO_OFFSET           0x038u
#define NB_DR2_SHIFT_OFFSET      0x03Cu
#define NB_INT_CAUSE_OFFSET      0x040u
#define NB_INT_ENABLE_OFFSET     0x044u
#define NB_EPOCH_OFFSET          0x048u
#define NB_ABORT_COUNT_OFFSET    0x04Cu
#define NB_EVENT_COUNT_OFFSET    0x050u
#define NB_ERROR_COUNT_OFFSET    0x054u
#define NB_ORBIT_COUNT_OFFSET    0x058u
#define NB_CROSSING_OFFSET       0x05Cu
#define NB_MODEL_ADDR_OFFSET     0x060u
#define NB_MODEL_DATA_OFFSET     0x064u
#define NB_LINK_STATUS_OFFSET(l) (0x080u + 4u * (unsigned)(l))
#define NB_LINK_ERRORS_OFFSET(l) (0x090u + 4u * (unsigned)(l))
#define NB_PRESCALE_OFFSET(a)    (0x100u + 4u * (unsigned)(a))
#define NB_SINE_OFFSET(i)        (0x400u + 4u * (unsigned)(i))
#define NB_MON_WINDOW_OFFSET     0x800u
#define NB_MON_SEQ_OFFSET        0x804u
#define NB_MON_EVENTS_OFFSET     0x808u
#define NB_MON_ERRORS_OFFSET     0x80Cu
#define NB_MON_RAW_OFFSET(a)     (0x900u + 4u * (unsigned)(a))
#define NB_MON_PASS_OFFSET(a)    (0x980u + 4u * (unsigned)(a))
#define NB_SPY_CTRL_OFFSET       0xA00u
#define NB_SPY_STATUS_OFFSET     0xA04u
#define NB_SPY_FIRST_OFFSET      0xA08u
#define NB_SPY_START_OFFSET      0xA0Cu
#define NB_SPY_LEN_OFFSET        0xA10u

/*
 * The tower build has no object features. HT_THRESHOLD, DR2_SHIFT, SINE and
 * the LINK_STATUS and LINK_ERRORS registers of links 1 to 3 are unmapped in
 * that build: an access is answered with pslverr and reads 0.
 */

#define NB_NUM_LINKS_MAX 4u
#define NB_NUM_ALGOS     32u
#define NB_SINE_ENTRIES  256u

/* ID */
#define NB_ID_BUILD_SHIFT   0u
#define NB_ID_BUILD_MASK    0x00000001u
#define NB_ID_VERSION_SHIFT 8u
#define NB_ID_VERSION_MASK  0x0000FF00u
#define NB_ID_MAGIC_SHIFT   16u
#define NB_ID_MAGIC_MASK    0xFFFF0000u
#define NB_ID_MAGIC         0x4E42u
#define NB_ID_VERSION       1u
#define NB_ID_BUILD_OBJECT  0u
#define NB_ID_BUILD_TOWER   1u

/* CONFIG */
#define NB_CONFIG_NUM_TREES_SHIFT 0u
#define NB_CONFIG_NUM_TREES_MASK  0x000001FFu
#define NB_CONFIG_LINKS_SHIFT     9u
#define NB_CONFIG_LINKS_MASK      0x00000E00u
#define NB_CONFIG_CLASSES_SHIFT   12u
#define NB_CONFIG_CLASSES_MASK    0x00007000u

/* CTRL */
#define NB_CTRL_ENABLE_SHIFT 0u
#define NB_CTRL_ENABLE_MASK  0x00000001u
#define NB_CTRL_RESYNC_SHIFT 1u
#define NB_CTRL_RESYNC_MASK  0x00000002u
#define NB_CTRL_COMMIT_SHIFT 2u
#define NB_CTRL_COMMIT_MASK  0x00000004u

/* STATUS */
#define NB_STATUS_RUNNING_SHIFT           0u
#define NB_STATUS_RUNNING_MASK            0x00000001u
#define NB_STATUS_COMMIT_PENDING_SHIFT    1u
#define NB_STATUS_COMMIT_PENDING_MASK     0x00000002u
#define NB_STATUS_COPYING_SHIFT           2u
#define NB_STATUS_COPYING_MASK            0x00000004u
#define NB_STATUS_MODEL_VALID_SHIFT       3u
#define NB_STATUS_MODEL_VALID_MASK        0x00000008u
#define NB_STATUS_RESTART_SCHEDULED_SHIFT 4u
#define NB_STATUS_RESTART_SCHEDULED_MASK  0x00000010u
#define NB_STATUS_EPOCH_SHIFT             8u
#define NB_STATUS_EPOCH_MASK              0x0000FF00u

/* timing registers, written only while CTRL.ENABLE is 0 */
#define NB_ORBIT_LEN_SHIFT        0u
#define NB_ORBIT_LEN_MASK         0x00001FFFu
#define NB_ORBIT_LEN_MIN          16u
#define NB_ORBIT_LEN_MAX          4096u
#define NB_ORBIT_LEN_RESET        3564u
#define NB_RESYNC_DELAY_SHIFT     0u
#define NB_RESYNC_DELAY_MASK      0x000000FFu
#define NB_RESYNC_DELAY_MIN       17u
#define NB_RESYNC_DELAY_RESET     20u
#define NB_OUT_DELAY_SHIFT        0u
#define NB_OUT_DELAY_MASK         0x0000003Fu
#define NB_LINK_EN_SHIFT          0u
#define NB_LINK_EN_MASK           0x0000000Fu
#define NB_LINK_EN_RESET_OBJECT   0xFu
#define NB_LINK_EN_RESET_TOWER    0x1u
#define NB_QUIET_START_SHIFT      0u
#define NB_QUIET_START_MASK       0x00000FFFu
#define NB_QUIET_LEN_SHIFT        0u
#define NB_QUIET_LEN_MASK         0x00001FFFu

/* decision registers */
#define NB_HT_THRESHOLD_SHIFT   0u
#define NB_HT_THRESHOLD_MASK    0x0000FFFFu
#define NB_DR2_SHIFT_SHIFT      0u
#define NB_DR2_SHIFT_MASK       0x0000000Fu
#define NB_DR2_SHIFT_MAX        15u
#define NB_DEFAULT_ACCEPT_SHIFT 0u
#define NB_DEFAULT_ACCEPT_MASK  0x00000001u
#define NB_PRESCALE_SHIFT       0u
#define NB_PRESCALE_MASK        0x00FFFFFFu

/* INT_CAUSE and INT_ENABLE */
#define NB_INT_COMMIT_DONE_SHIFT  0u
#define NB_INT_COMMIT_DONE_MASK   0x00000001u
#define NB_INT_COMMIT_ABORT_SHIFT 1u
#define NB_INT_COMMIT_ABORT_MASK  0x00000002u
#define NB_INT_LINK_ERROR_SHIFT   2u
#define NB_INT_LINK_ERROR_MASK    0x00000004u
#define NB_INT_EVENT_ERROR_SHIFT  3u
#define NB_INT_EVENT_ERROR_MASK   0x00000008u
#define NB_INT_RESYNC_SHIFT       4u
#define NB_INT_RESYNC_MASK        0x00000010u
#define NB_INT_MON_SNAPSHOT_SHIFT 5u
#define NB_INT_MON_SNAPSHOT_MASK  0x00000020u
#define NB_INT_SPY_STOPPED_SHIFT  6u
#define NB_INT_SPY_STOPPED_MASK   0x00000040u
#define NB_INT_SPY_DONE_SHIFT     7u
#define NB_INT_SPY_DONE_MASK      0x00000080u
#define NB_INT_ALL_MASK           0x000000FFu

/* counters */
#define NB_EPOCH_SHIFT       0u
#define NB_EPOCH_MASK        0x000000FFu
#define NB_ABORT_COUNT_SHIFT 0u
#define NB_ABORT_COUNT_MASK  0x0000FFFFu
#define NB_CROSSING_SHIFT    0u
#define NB_CROSSING_MASK     0x00000FFFu

/* MODEL_ADDR */
#define NB_MODEL_ADDR_WORD_SHIFT 0u
#define NB_MODEL_ADDR_WORD_MASK  0x0000000Fu
#define NB_MODEL_ADDR_ROW_SHIFT  4u
#define NB_MODEL_ADDR_ROW_MASK   0x00001FF0u
#define NB_MODEL_ADDR(row, word)                                          \
  ((((unsigned)(row) << NB_MODEL_ADDR_ROW_SHIFT) & NB_MODEL_ADDR_ROW_MASK) | \
   ((unsigned)(word) & NB_MODEL_ADDR_WORD_MASK))

/* model rows */
#define NB_MODEL_WORDS_PER_ROW 16u
#define NB_MODEL_ROW_BIAS      256u
#define NB_MODEL_ROW_CUT_BASE  257u
#define NB_MODEL_ROW_LAST      260u
#define NB_MODEL_TREE_ROW(t, half) (2u * (unsigned)(t) + (unsigned)(half))

/* LINK_STATUS */
#define NB_LINK_STATUS_FRAMING_SHIFT      0u
#define NB_LINK_STATUS_FRAMING_MASK       0x00000001u
#define NB_LINK_STATUS_MISSING_SHIFT      1u
#define NB_LINK_STATUS_MISSING_MASK       0x00000002u
#define NB_LINK_STATUS_MISALIGNED_SHIFT   2u
#define NB_LINK_STATUS_MISALIGNED_MASK    0x00000004u
#define NB_LINK_STATUS_LATE_SHIFT         3u
#define NB_LINK_STATUS_LATE_MASK          0x00000008u
#define NB_LINK_STATUS_RESYNC_SHIFT       4u
#define NB_LINK_STATUS_RESYNC_MASK        0x00000010u
#define NB_LINK_STATUS_STICKY_MASK        0x0000001Fu
#define NB_LINK_STATUS_BEAT3_PHASE_SHIFT  8u
#define NB_LINK_STATUS_BEAT3_PHASE_MASK   0x00000300u
#define NB_LINK_STATUS_LOCKED_SHIFT       10u
#define NB_LINK_STATUS_LOCKED_MASK        0x00000400u
#define NB_LINK_STATUS_LEAD_SHIFT         12u
#define NB_LINK_STATUS_LEAD_MASK          0x00003000u
#define NB_LINK_ERRORS_SHIFT              0u
#define NB_LINK_ERRORS_MASK               0x0000FFFFu

/* SINE */
#define NB_SINE_SHIFT 0u
#define NB_SINE_MASK  0x0000FFFFu

/* monitor */
#define NB_MON_WINDOW_SHIFT 0u
#define NB_MON_WINDOW_MASK  0x0000FFFFu
#define NB_MON_SEQ_SHIFT    0u
#define NB_MON_SEQ_MASK     0x0000FFFFu

/* SPY_CTRL */
#define NB_SPY_CTRL_ARM_SHIFT           0u
#define NB_SPY_CTRL_ARM_MASK            0x00000001u
#define NB_SPY_CTRL_STOP_SHIFT          1u
#define NB_SPY_CTRL_STOP_MASK           0x00000002u
#define NB_SPY_CTRL_STOP_ON_ERROR_SHIFT 2u
#define NB_SPY_CTRL_STOP_ON_ERROR_MASK  0x00000004u
#define NB_SPY_CTRL_STOP_ON_ERROR_RESET 1u
#define NB_SPY_CTRL_READ_SHIFT          3u
#define NB_SPY_CTRL_READ_MASK           0x00000008u
#define NB_SPY_CTRL_PLAY_SHIFT          4u
#define NB_SPY_CTRL_PLAY_MASK           0x00000010u

/* SPY_STATUS, committed is set by every completed commit and cleared by ARM */
#define NB_SPY_STATUS_CAPTURING_SHIFT 0u
#define NB_SPY_STATUS_CAPTURING_MASK  0x00000001u
#define NB_SPY_STATUS_STOPPED_SHIFT   1u
#define NB_SPY_STATUS_STOPPED_MASK    0x00000002u
#define NB_SPY_STATUS_READING_SHIFT   2u
#define NB_SPY_STATUS_READING_MASK    0x00000004u
#define NB_SPY_STATUS_PLAYING_SHIFT   3u
#define NB_SPY_STATUS_PLAYING_MASK    0x00000008u
#define NB_SPY_STATUS_COMMITTED_SHIFT 4u
#define NB_SPY_STATUS_COMMITTED_MASK  0x00000010u
#define NB_SPY_STATUS_ENTRIES_SHIFT   16u
#define NB_SPY_STATUS_ENTRIES_MASK    0x03FF0000u

/* spy ring range */
#define NB_SPY_ENTRIES      512u
#define NB_SPY_FIRST_SHIFT  0u
#define NB_SPY_FIRST_MASK   0x000001FFu
#define NB_SPY_START_SHIFT  0u
#define NB_SPY_START_MASK   0x000001FFu
#define NB_SPY_LEN_SHIFT    0u
#define NB_SPY_LEN_MASK     0x000003FFu

/* cut definition, one 64-bit slot per algorithm in rows 257 to 260 */
#define NB_CUT_ROW(a)          (NB_MODEL_ROW_CUT_BASE + (unsigned)(a) / 8u)
#define NB_CUT_SLOT(a)         ((unsigned)(a) % 8u)
#define NB_CUT_A_SHIFT         0u
#define NB_CUT_A_MASK          0x000000000003FFFFull
#define NB_CUT_CLASS_A_SHIFT   18u
#define NB_CUT_CLASS_A_MASK    0x00000000000C0000ull
#define NB_CUT_B_SHIFT         20u
#define NB_CUT_B_MASK          0x0000003FFFF00000ull
#define NB_CUT_CLASS_B_SHIFT   38u
#define NB_CUT_CLASS_B_MASK    0x000000C000000000ull
#define NB_CUT_USE_B_SHIFT     40u
#define NB_CUT_USE_B_MASK      0x0000010000000000ull

#endif
