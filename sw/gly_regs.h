#ifndef GLY_REGS_H
#define GLY_REGS_H

/* identification */
#define GLY_ID                      0x0000u
#define GLY_ID_VALUE                0x474C5901u

#define GLY_BUILD                   0x0004u
#define GLY_BUILD_RANKS_SHIFT       0
#define GLY_BUILD_RANKS_MASK        (0x7u << GLY_BUILD_RANKS_SHIFT)
#define GLY_BUILD_GROUPS_SHIFT      8
#define GLY_BUILD_GROUPS_MASK       (0x1Fu << GLY_BUILD_GROUPS_SHIFT)
#define GLY_BUILD_GROUP_BITS_SHIFT  16
#define GLY_BUILD_GROUP_BITS_MASK   (0xFu << GLY_BUILD_GROUP_BITS_SHIFT)
#define GLY_BUILD_FINE_W_SHIFT      24
#define GLY_BUILD_FINE_W_MASK       (0xFu << GLY_BUILD_FINE_W_SHIFT)

/* control and status */
#define GLY_CTRL                    0x0008u
#define GLY_CTRL_START              (1u << 0)
#define GLY_CTRL_ABORT              (1u << 1)
#define GLY_CTRL_APPLY              (1u << 2)
#define GLY_CTRL_TRK_EN             (1u << 3)
#define GLY_CTRL_SETTLE_EN          (1u << 4)
#define GLY_CTRL_RANK_EN_SHIFT      8
#define GLY_CTRL_RANK_EN_MASK       (0xFu << GLY_CTRL_RANK_EN_SHIFT)

#define GLY_STATUS                  0x000Cu
#define GLY_STATUS_BUSY             (1u << 0)
#define GLY_STATUS_TRACKING         (1u << 1)
#define GLY_STATUS_DIRTY            (1u << 2)
#define GLY_STATUS_WINDOW           (1u << 3)
#define GLY_STATUS_STUCK            (1u << 4)
#define GLY_STATUS_PROG_IDX_SHIFT   8
#define GLY_STATUS_PROG_IDX_MASK    (0x7u << GLY_STATUS_PROG_IDX_SHIFT)
#define GLY_STATUS_RANK_SHIFT       12
#define GLY_STATUS_RANK_MASK        (0x3u << GLY_STATUS_RANK_SHIFT)
#define GLY_STATUS_STEP_SHIFT       16
#define GLY_STATUS_STEP_MASK        (0xFu << GLY_STATUS_STEP_SHIFT)
#define GLY_STATUS_LAST_STATUS_SHIFT 20
#define GLY_STATUS_LAST_STATUS_MASK (0x7u << GLY_STATUS_LAST_STATUS_SHIFT)

/* interrupts, the same bits in both registers */
#define GLY_IRQ_STATUS              0x0010u
#define GLY_IRQ_ENABLE              0x0014u
#define GLY_IRQ_PROG_DONE           (1u << 0)
#define GLY_IRQ_ITEM_FAIL           (1u << 1)
#define GLY_IRQ_STEP_FAIL           (1u << 2)
#define GLY_IRQ_TIMEOUT             (1u << 3)
#define GLY_IRQ_ABORTED             (1u << 4)
#define GLY_IRQ_STUCK               (1u << 5)
#define GLY_IRQ_ACK_DROP            (1u << 6)
#define GLY_IRQ_CLAMP               (1u << 7)
#define GLY_IRQ_APPLY_DONE          (1u << 8)
#define GLY_IRQ_ALL                 0x1FFu

#define GLY_FAIL_INFO               0x001Cu
#define GLY_FAIL_INFO_ITEM_SHIFT    0
#define GLY_FAIL_INFO_ITEM_MASK     (0xFFu << GLY_FAIL_INFO_ITEM_SHIFT)
#define GLY_FAIL_INFO_IS_GROUP      (1u << 8)
#define GLY_FAIL_INFO_RANK_SHIFT    10
#define GLY_FAIL_INFO_RANK_MASK     (0x3u << GLY_FAIL_INFO_RANK_SHIFT)
#define GLY_FAIL_INFO_STEP_SHIFT    12
#define GLY_FAIL_INFO_STEP_MASK     (0xFu << GLY_FAIL_INFO_STEP_SHIFT)

/* training parameters */
#define GLY_TRAFFIC                 0x0020u
#define GLY_TRAFFIC_N_SHIFT         0
#define GLY_TRAFFIC_N_MASK          (0x3Fu << GLY_TRAFFIC_N_SHIFT)
#define GLY_TRAFFIC_PASSES_SHIFT    8
#define GLY_TRAFFIC_PASSES_MASK     (0xFu << GLY_TRAFFIC_PASSES_SHIFT)
#define GLY_TRAFFIC_PAT_RD          (1u << 12)
#define GLY_TRAFFIC_PAT_MRA_SHIFT   16
#define GLY_TRAFFIC_PAT_MRA_MASK    (0xFFu << GLY_TRAFFIC_PAT_MRA_SHIFT)

#define GLY_LAT_RANGE               0x0024u
#define GLY_LAT_RANGE_LO_SHIFT      0
#define GLY_LAT_RANGE_LO_MASK       (0x3FFu << GLY_LAT_RANGE_LO_SHIFT)
#define GLY_LAT_RANGE_HI_SHIFT      16
#define GLY_LAT_RANGE_HI_MASK       (0x3FFu << GLY_LAT_RANGE_HI_SHIFT)

#define GLY_STEP_TIMEOUT            0x0028u
#define GLY_CLEANUP_TIMEOUT         0x002Cu
#define GLY_CLEANUP_TIMEOUT_MASK    0xFFFFu

#define GLY_WINDOW                  0x0030u
#define GLY_WINDOW_WIN_LEN_SHIFT    0
#define GLY_WINDOW_WIN_LEN_MASK     (0x3FFu << GLY_WINDOW_WIN_LEN_SHIFT)
#define GLY_WINDOW_ERR_THRESH_SHIFT 16
#define GLY_WINDOW_ERR_THRESH_MASK  (0x3FFu << GLY_WINDOW_ERR_THRESH_SHIFT)

#define GLY_VREF_CFG                0x0034u
#define GLY_VREF_CFG_NOMINAL_SHIFT  0
#define GLY_VREF_CFG_NOMINAL_MASK   (0xFu << GLY_VREF_CFG_NOMINAL_SHIFT)
#define GLY_VREF_CFG_COUNT_SHIFT    4
#define GLY_VREF_CFG_COUNT_MASK     (0x1Fu << GLY_VREF_CFG_COUNT_SHIFT)

#define GLY_RDPAT                   0x0038u
#define GLY_RDPAT_SEED0_SHIFT       0
#define GLY_RDPAT_SEED0_MASK        (0xFFu << GLY_RDPAT_SEED0_SHIFT)
#define GLY_RDPAT_SEED1_SHIFT       8
#define GLY_RDPAT_SEED1_MASK        (0xFFu << GLY_RDPAT_SEED1_SHIFT)

#define GLY_TRAIN_ROW               0x003Cu
#define GLY_TRAIN_ROW_ROW_SHIFT     0
#define GLY_TRAIN_ROW_ROW_MASK      (0x3FFFFu << GLY_TRAIN_ROW_ROW_SHIFT)
#define GLY_TRAIN_ROW_BANK_SHIFT    24
#define GLY_TRAIN_ROW_BANK_MASK     (0x1Fu << GLY_TRAIN_ROW_BANK_SHIFT)

#define GLY_TRAIN_COL               0x0040u
#define GLY_TRAIN_COL_MASK          0x7FFu

#define GLY_LVL_CFG                 0x0044u
#define GLY_LVL_CFG_FB_DELAY_SHIFT  0
#define GLY_LVL_CFG_FB_DELAY_MASK   (0x3Fu << GLY_LVL_CFG_FB_DELAY_SHIFT)
#define GLY_LVL_CFG_STROBES_SHIFT   8
#define GLY_LVL_CFG_STROBES_MASK    (0xFu << GLY_LVL_CFG_STROBES_SHIFT)
#define GLY_LVL_CFG_STABLE_SHIFT    12
#define GLY_LVL_CFG_STABLE_MASK     (0xFu << GLY_LVL_CFG_STABLE_SHIFT)

#define GLY_GATE_CFG                0x0048u
#define GLY_GATE_CFG_READS_SHIFT    0
#define GLY_GATE_CFG_READS_MASK     (0xFu << GLY_GATE_CFG_READS_SHIFT)
#define GLY_GATE_CFG_PAT_LEN_SHIFT  4
#define GLY_GATE_CFG_PAT_LEN_MASK   (0x3Fu << GLY_GATE_CFG_PAT_LEN_SHIFT)
#define GLY_GATE_CFG_PRE_BEATS_SHIFT 12
#define GLY_GATE_CFG_PRE_BEATS_MASK (0xFu << GLY_GATE_CFG_PRE_BEATS_SHIFT)
#define GLY_GATE_CFG_FRACTION_SHIFT 16
#define GLY_GATE_CFG_FRACTION_MASK  (0xFFu << GLY_GATE_CFG_FRACTION_SHIFT)
#define GLY_GATE_CFG_GAP_SHIFT      24
#define GLY_GATE_CFG_GAP_MASK       (0xFu << GLY_GATE_CFG_GAP_SHIFT)

#define GLY_GATE_PATTERN            0x004Cu

#define GLY_TRK_CFG                 0x0050u
#define GLY_TRK_CFG_KI_SHIFT_SHIFT  4
#define GLY_TRK_CFG_KI_SHIFT_MASK   (0xFu << GLY_TRK_CFG_KI_SHIFT_SHIFT)
#define GLY_TRK_CFG_INTERVAL_SHIFT  16
#define GLY_TRK_CFG_INTERVAL_MASK   (0xFFFFu << GLY_TRK_CFG_INTERVAL_SHIFT)

#define GLY_TRK_OSC                 0x0054u
#define GLY_TRK_OSC_PERIOD_SHIFT    0
#define GLY_TRK_OSC_PERIOD_MASK     (0xFFFFu << GLY_TRK_OSC_PERIOD_SHIFT)
#define GLY_TRK_OSC_WAIT_SHIFT      16
#define GLY_TRK_OSC_WAIT_MASK       (0xFFFFu << GLY_TRK_OSC_WAIT_SHIFT)

/* signed, 8 fraction bits */
#define GLY_TRK_GAIN                0x0058u
#define GLY_TRK_GAIN_MASK           0xFFFFu

#define GLY_SETTLE_CFG              0x005Cu
#define GLY_SETTLE_CFG_ROUNDS_MASK  0xFFu

/* byte j of word i is Vref point 4i + j */
#define GLY_VREF_LIST(i)            (0x0060u + 4u * (i))
#define GLY_VREF_POINT_SHIFT(p)     (8u * ((p) & 3u))
#define GLY_VREF_POINT_MASK         0x7Fu

#define GLY_LATENCY(rank)           (0x0070u + 4u * (rank))
#define GLY_LATENCY_MASK            0x3FFu

#define GLY_TRK_STATUS              0x0080u
#define GLY_TRK_STATUS_STATE_SHIFT  0
#define GLY_TRK_STATUS_STATE_MASK   (0x3u << GLY_TRK_STATUS_STATE_SHIFT)
#define GLY_TRK_STATUS_SETTLE_OK    (1u << 2)
#define GLY_TRK_STATUS_OSC_REJECT   (1u << 3)
#define GLY_TRK_STATUS_BASELINE_SHIFT 4
#define GLY_TRK_STATUS_BASELINE_MASK (0xFu << GLY_TRK_STATUS_BASELINE_SHIFT)
#define GLY_TRK_STATUS_ROUNDS_SHIFT 8
#define GLY_TRK_STATUS_ROUNDS_MASK  (0xFFu << GLY_TRK_STATUS_ROUNDS_SHIFT)
#define GLY_TRK_STATUS_OSC_COUNT_SHIFT 16
#define GLY_TRK_STATUS_OSC_COUNT_MASK (0xFFFFu << GLY_TRK_STATUS_OSC_COUNT_SHIFT)

#define GLY_TRK_RANGES              0x0084u
#define GLY_TRK_RANGES_OSC_START_IDX_SHIFT 0
#define GLY_TRK_RANGES_OSC_START_IDX_MASK  (0x1Fu << GLY_TRK_RANGES_OSC_START_IDX_SHIFT)
#define GLY_TRK_RANGES_OSC_START_CNT_SHIFT 5
#define GLY_TRK_RANGES_OSC_START_CNT_MASK  (0x3Fu << GLY_TRK_RANGES_OSC_START_CNT_SHIFT)
#define GLY_TRK_RANGES_OSC_READ_IDX_SHIFT  16
#define GLY_TRK_RANGES_OSC_READ_IDX_MASK   (0x1Fu << GLY_TRK_RANGES_OSC_READ_IDX_SHIFT)
#define GLY_TRK_RANGES_OSC_READ_CNT_SHIFT  21
#define GLY_TRK_RANGES_OSC_READ_CNT_MASK   (0x3Fu << GLY_TRK_RANGES_OSC_READ_CNT_SHIFT)

#define GLY_TRK_PRED                0x0088u
#define GLY_TRK_PRED_LEAD_SHIFT      0
#define GLY_TRK_PRED_LEAD_MASK       (0xFFFFu << GLY_TRK_PRED_LEAD_SHIFT)
#define GLY_TRK_PRED_OSC_BOUND_SHIFT 16
#define GLY_TRK_PRED_OSC_BOUND_MASK  (0xFFFFu << GLY_TRK_PRED_OSC_BOUND_SHIFT)

#define GLY_TRK_LOOP                0x0094u
#define GLY_TRK_LOOP_VOTES_SHIFT    0
#define GLY_TRK_LOOP_VOTES_MASK     (0xFu << GLY_TRK_LOOP_VOTES_SHIFT)
#define GLY_TRK_LOOP_KP_SHIFT_SHIFT 4
#define GLY_TRK_LOOP_KP_SHIFT_MASK  (0xFu << GLY_TRK_LOOP_KP_SHIFT_SHIFT)
#define GLY_TRK_LOOP_KR_SHIFT_SHIFT 8
#define GLY_TRK_LOOP_KR_SHIFT_MASK  (0xFu << GLY_TRK_LOOP_KR_SHIFT_SHIFT)
/* 1/16 step per unit of D / T */
#define GLY_TRK_LOOP_DET_GAIN_SHIFT 16
#define GLY_TRK_LOOP_DET_GAIN_MASK  (0xFFu << GLY_TRK_LOOP_DET_GAIN_SHIFT)
/* 1/16 step */
#define GLY_TRK_LOOP_DIR_MIN_SHIFT  24
#define GLY_TRK_LOOP_DIR_MIN_MASK   (0xFFu << GLY_TRK_LOOP_DIR_MIN_SHIFT)

#define GLY_SETTLE_CHK              0x0098u
#define GLY_SETTLE_CHK_CHECK_SHIFT  0
#define GLY_SETTLE_CHK_CHECK_MASK   (0x7u << GLY_SETTLE_CHK_CHECK_SHIFT)
/* 1/16 step */
#define GLY_SETTLE_CHK_BOUND_SHIFT  8
#define GLY_SETTLE_CHK_BOUND_MASK   (0xFFu << GLY_SETTLE_CHK_BOUND_SHIFT)
#define GLY_SETTLE_CHK_READS_SHIFT  16
#define GLY_SETTLE_CHK_READS_MASK   (0xFFu << GLY_SETTLE_CHK_READS_SHIFT)
#define GLY_SETTLE_CHK_VOTES_SHIFT  24
#define GLY_SETTLE_CHK_VOTES_MASK   (0xFu << GLY_SETTLE_CHK_VOTES_SHIFT)

/* per-rank results of the last run, step status in bits 4e+2..4e */
#define GLY_STEP_STATUS(rank)       (0x00A0u + 4u * (rank))
#define GLY_STEP_STATUS_SHIFT(e)    (4u * (e))
#define GLY_STEP_STATUS_MASK        0x7u
#define GLY_GROUP_FAIL(rank)        (0x00B0u + 4u * (rank))

/* step program, two words per entry */
#define GLY_PROG_ENTRIES            8u
#define GLY_PROG_WORD0(e)           (0x0100u + 8u * (e))
#define GLY_PROG_WORD1(e)           (0x0104u + 8u * (e))
#define GLY_PROG_TYPE_SHIFT         0
#define GLY_PROG_TYPE_MASK          (0xFu << GLY_PROG_TYPE_SHIFT)
#define GLY_PROG_ENTRY_START_SHIFT  8
#define GLY_PROG_ENTRY_START_MASK   (0x1Fu << GLY_PROG_ENTRY_START_SHIFT)
#define GLY_PROG_ENTRY_COUNT_SHIFT  16
#define GLY_PROG_ENTRY_COUNT_MASK   (0x3Fu << GLY_PROG_ENTRY_COUNT_SHIFT)
#define GLY_PROG_MID_START_SHIFT    0
#define GLY_PROG_MID_START_MASK     (0x1Fu << GLY_PROG_MID_START_SHIFT)
#define GLY_PROG_MID_COUNT_SHIFT    8
#define GLY_PROG_MID_COUNT_MASK     (0x3Fu << GLY_PROG_MID_COUNT_SHIFT)
#define GLY_PROG_EXIT_START_SHIFT   16
#define GLY_PROG_EXIT_START_MASK    (0x1Fu << GLY_PROG_EXIT_START_SHIFT)
#define GLY_PROG_EXIT_COUNT_SHIFT   24
#define GLY_PROG_EXIT_COUNT_MASK    (0x3Fu << GLY_PROG_EXIT_COUNT_SHIFT)

/* command table, 16 bytes per entry, word 3 reserved */
#define GLY_TABLE_ENTRIES           32u
#define GLY_TABLE_WORD(i, w)        (0x0200u + 16u * (i) + 4u * (w))
#define GLY_TABLE_TYPE_SHIFT        0
#define GLY_TABLE_TYPE_MASK         (0x7u << GLY_TABLE_TYPE_SHIFT)
#define GLY_TABLE_PRE_ALL           (1u << 3)
#define GLY_TABLE_MRR_SLOT          (1u << 4)
#define GLY_TABLE_WAIT_SHIFT        8
#define GLY_TABLE_WAIT_MASK         (0xFFu << GLY_TABLE_WAIT_SHIFT)
#define GLY_TABLE_MR_ADDR_SHIFT     16
#define GLY_TABLE_MR_ADDR_MASK      (0xFFu << GLY_TABLE_MR_ADDR_SHIFT)
#define GLY_TABLE_MR_DATA_SHIFT     24
#define GLY_TABLE_MR_DATA_MASK      (0xFFu << GLY_TABLE_MR_DATA_SHIFT)
#define GLY_TABLE_ROW_MASK          0x3FFFFu
#define GLY_TABLE_COL_SHIFT         0
#define GLY_TABLE_COL_MASK          (0x7FFu << GLY_TABLE_COL_SHIFT)
#define GLY_TABLE_BANK_SHIFT        16
#define GLY_TABLE_BANK_MASK         (0x1Fu << GLY_TABLE_BANK_SHIFT)

/* lane patterns */
#define GLY_LANE(l)                 (0x0400u + 4u * (l))
#define GLY_LANE_PRBS_SEED_SHIFT    0
#define GLY_LANE_PRBS_SEED_MASK     (0x7FFFu << GLY_LANE_PRBS_SEED_SHIFT)
#define GLY_LANE_WR_INVERT          (1u << 16)
#define GLY_LANE_RD_LFSR_SEL        (1u << 17)
#define GLY_LANE_RD_INVERT          (1u << 18)

/* mode-register read captures */
#define GLY_MRR_VALUE(rank, g)      (0x0800u + 0x80u * (rank) + 4u * (g))
#define GLY_MRR_SLOT_SHIFT(slot)    (8u * (slot))
#define GLY_MRR_SLOT_MASK           0xFFu

/* per-lane results, kind 0 read and 1 write */
#define GLY_RESULT(rank, kind, lane) (0x2000u + 0x800u * (rank) + 0x400u * (kind) + 4u * (lane))
#define GLY_RESULT_LEFT_SHIFT       0
#define GLY_RESULT_LEFT_MASK        (0x1FFu << GLY_RESULT_LEFT_SHIFT)
#define GLY_RESULT_RIGHT_SHIFT      9
#define GLY_RESULT_RIGHT_MASK       (0x1FFu << GLY_RESULT_RIGHT_SHIFT)
#define GLY_RESULT_CENTRE_SHIFT     18
#define GLY_RESULT_CENTRE_MASK      (0x1FFu << GLY_RESULT_CENTRE_SHIFT)
#define GLY_RESULT_STATUS_SHIFT     27
#define GLY_RESULT_STATUS_MASK      (0x7u << GLY_RESULT_STATUS_SHIFT)

/* narrowest eye per rank, group and Vref point */
#define GLY_EYE_MAP(rank, g, point) (0x4000u + 0x800u * (rank) + 0x40u * (g) + 4u * (point))
#define GLY_EYE_MAP_WIDTH_SHIFT     0
#define GLY_EYE_MAP_WIDTH_MASK      (0x1FFu << GLY_EYE_MAP_WIDTH_SHIFT)
#define GLY_EYE_MAP_LIVE_SHIFT      9
#define GLY_EYE_MAP_LIVE_MASK       (0xFu << GLY_EYE_MAP_LIVE_SHIFT)
#define GLY_EYE_MAP_VALID           (1u << 15)

/* code window, one 4 KiB page per rank */
#define GLY_CODE(rank, offset, i)   (0x8000u + 0x1000u * (rank) + (offset) + 4u * (i))
#define GLY_CODE_OFS_RD             0x000u
#define GLY_CODE_OFS_WR             0x400u
#define GLY_CODE_OFS_RE             0x800u
#define GLY_CODE_OFS_WDQS           0x880u
#define GLY_CODE_OFS_VREF           0x900u

enum gly_step_type {
  GLY_STEP_END = 0,
  GLY_STEP_TABLE = 1,
  GLY_STEP_LATENCY = 2,
  GLY_STEP_WLVL = 3,
  GLY_STEP_GATE = 4,
  GLY_STEP_READ_EYE = 5,
  GLY_STEP_WRITE_EYE = 6
};

enum gly_step_status {
  GLY_SST_NONE = 0,
  GLY_SST_OK = 1,
  GLY_SST_ITEM_FAIL = 2,
  GLY_SST_STEP_FAIL = 3,
  GLY_SST_TIMEOUT = 4,
  GLY_SST_ABORTED = 5
};

enum gly_table_cmd {
  GLY_CMD_ACT = 0,
  GLY_CMD_RD = 1,
  GLY_CMD_WR = 2,
  GLY_CMD_PRE = 3,
  GLY_CMD_MRW = 4,
  GLY_CMD_MRR = 5,
  GLY_CMD_WAIT = 7
};

enum gly_lane_status {
  GLY_LANE_NOT_TRAINED = 0,
  GLY_LANE_CENTRED = 1,
  GLY_LANE_FAILED = 2
};

enum gly_result_kind {
  GLY_RESULT_READ = 0,
  GLY_RESULT_WRITE = 1
};

enum gly_trk_state {
  GLY_TRK_IDLE = 0,
  GLY_TRK_BASELINE = 1,
  GLY_TRK_SETTLE = 2,
  GLY_TRK_TRACKING = 3
};

#endif
