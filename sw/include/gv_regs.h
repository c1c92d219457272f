/* =============================================================================
 * gv_regs.h : Gravina-BDT registers and table window map
 * =============================================================================
 */

#ifndef GV_REGS_H
#define GV_REGS_H

/* Field masks are given in place. A field value is (word & MASK) >> SHIFT. */

/* =============================================================================
 * Address map, byte addresses on the APB port
 * =============================================================================
 */

#define GV_ADDR_BITS                     20u
#define GV_REG_BASE                      0x00000u
#define GV_REG_END                       0x0FFFFu
#define GV_TABLE_BASE                    0x10000u
#define GV_TABLE_END                     0x7FFFFu
#define GV_SPY_BASE                      0x80000u
#define GV_SPY_END                       0xFFFFFu

/* =============================================================================
 * Register offsets
 * =============================================================================
 */

#define GV_REG_ID                        0x000u
#define GV_REG_BUILD                     0x004u
#define GV_REG_CTRL                      0x008u
#define GV_REG_STATUS                    0x00Cu
#define GV_REG_LATENCY                   0x010u
#define GV_REG_BANK_SEL                  0x014u
#define GV_REG_SWAP_CTRL                 0x018u
#define GV_REG_SWAP_STATUS               0x01Cu
#define GV_REG_VETO_LO                   0x020u
#define GV_REG_VETO_HI                   0x024u
#define GV_REG_ACCEPT_LO                 0x028u
#define GV_REG_ACCEPT_HI                 0x02Cu
#define GV_REG_RULE0                     0x030u
#define GV_REG_RULE1                     0x034u
#define GV_REG_RULE2                     0x038u
#define GV_REG_RULE3                     0x03Cu
#define GV_REG_BOUNDARY                  0x040u
#define GV_REG_SNAP_SEQ                  0x044u
#define GV_REG_SPY_CTRL                  0x048u
#define GV_REG_SPY_STATUS                0x04Cu
#define GV_REG_DAQ_WATER                 0x050u
#define GV_REG_DAQ_STATUS                0x054u
#define GV_REG_DAQ_DROPS                 0x058u
#define GV_REG_SPY_PAGE                  0x05Cu
#define GV_REG_LAST_TAG                  0x060u
#define GV_REG_EVENTS                    0x064u
#define GV_REG_ACCEPTS                   0x068u
#define GV_REG_MARKER_DROP               0x100u
#define GV_REG_MARKER_IDLE               0x104u
#define GV_REG_TAG_SEQ                   0x108u
#define GV_REG_LANE_CNT0                 0x200u
#define GV_REG_LANE_CNT_STRIDE           0x020u
#define GV_REG_RATE0                     0x400u

/* Lanes 0 to 7 carry objects, lanes 8 to 11 tracks. The 12-lane input
 * (BUILD.OBJ_LANES set) adds object lanes 12 to 15. */
#define GV_N_LANES                       12u
#define GV_N_OBJ_LANES                   8u
#define GV_TRACK_LANE0                   8u
#define GV_N_TRACK_LANES                 4u
#define GV_N_LANES_DENSE                 16u
#define GV_N_OBJ_LANES_DENSE             12u
#define GV_DENSE_LANE0                   12u

/* Rule r, lane counter c of lane l, rate of trigger bit i */
#define GV_REG_RULE(r)                   (GV_REG_RULE0 + 4u * (unsigned)(r))
#define GV_REG_LANE_CNT(l, c) \
  (GV_REG_LANE_CNT0 + GV_REG_LANE_CNT_STRIDE * (unsigned)(l) + 4u * (unsigned)(c))
#define GV_REG_RATE(i)                   (GV_REG_RATE0 + 4u * (unsigned)(i))

/* Lane counters, in address order within a lane */
#define GV_LCNT_ABSENT                   0u
#define GV_LCNT_CRC                      1u
#define GV_LCNT_TAG                      2u
#define GV_LCNT_SKEW                     3u
#define GV_LCNT_STRAY                    4u
#define GV_LCNT_TRUNC                    5u
#define GV_LCNT_COUNT                    6u

/* =============================================================================
 * Register fields
 * =============================================================================
 */

/* ID */
#define GV_ID_VALUE                      0x47564254u

/* BUILD */
#define GV_BUILD_TREE_LANES_SHIFT        0u
#define GV_BUILD_TREE_LANES_MASK         0x000000FFu
#define GV_BUILD_PAIRWISE_SHIFT          8u
#define GV_BUILD_PAIRWISE_MASK           0x00000100u
#define GV_BUILD_SPY_SHIFT               9u
#define GV_BUILD_SPY_MASK                0x00000200u
#define GV_BUILD_MULTICLASS_SHIFT        10u
#define GV_BUILD_MULTICLASS_MASK         0x00000400u
#define GV_BUILD_TRACK_SHIFT             11u
#define GV_BUILD_TRACK_MASK              0x00000800u
#define GV_BUILD_OBJ_LANES_SHIFT         12u
#define GV_BUILD_OBJ_LANES_MASK          0x00001000u
#define GV_BUILD_NATURAL_LAT_SHIFT       16u
#define GV_BUILD_NATURAL_LAT_MASK        0x00FF0000u
#define GV_BUILD_VERSION_SHIFT           24u
#define GV_BUILD_VERSION_MASK            0xFF000000u
#define GV_BUILD_MAJOR_SHIFT             28u
#define GV_BUILD_MAJOR_MASK              0xF0000000u
#define GV_BUILD_MINOR_SHIFT             24u
#define GV_BUILD_MINOR_MASK              0x0F000000u
#define GV_BUILD_VERSION                 0x13u

/* CTRL */
#define GV_CTRL_RUN_EN_SHIFT             0u
#define GV_CTRL_RUN_EN_MASK              0x00000001u
#define GV_CTRL_CNT_CLR_SHIFT            1u
#define GV_CTRL_CNT_CLR_MASK             0x00000002u

/* STATUS */
#define GV_STATUS_RUN_EN_SHIFT           0u
#define GV_STATUS_RUN_EN_MASK            0x00000001u
#define GV_STATUS_BUSY_SHIFT             1u
#define GV_STATUS_BUSY_MASK              0x00000002u
#define GV_STATUS_BANK_SHIFT             2u
#define GV_STATUS_BANK_MASK              0x00000004u
#define GV_STATUS_SWAP_ARMED_SHIFT       3u
#define GV_STATUS_SWAP_ARMED_MASK        0x00000008u
#define GV_STATUS_SWAP_DRAIN_SHIFT       4u
#define GV_STATUS_SWAP_DRAIN_MASK        0x00000010u
#define GV_STATUS_RUN_EVENT_SHIFT        5u
#define GV_STATUS_RUN_EVENT_MASK         0x00000020u

/* LATENCY, a run constant from the natural latency to 255 */
#define GV_LATENCY_SHIFT                 0u
#define GV_LATENCY_MASK                  0x000000FFu
#define GV_LATENCY_MIN                   58u
#define GV_LATENCY_MAX                   255u
#define GV_LATENCY_RESET                 58u

/* BANK_SEL */
#define GV_BANK_SEL_SHIFT                0u
#define GV_BANK_SEL_MASK                 0x00000001u

/* SWAP_CTRL */
#define GV_SWAP_CTRL_TAG_SHIFT           0u
#define GV_SWAP_CTRL_TAG_MASK            0x0000FFFFu
#define GV_SWAP_CTRL_ARM_SHIFT           16u
#define GV_SWAP_CTRL_ARM_MASK            0x00010000u
#define GV_SWAP_CTRL_CANCEL_SHIFT        17u
#define GV_SWAP_CTRL_CANCEL_MASK         0x00020000u

/* SWAP_STATUS */
#define GV_SWAP_STATUS_ARMED_SHIFT       0u
#define GV_SWAP_STATUS_ARMED_MASK        0x00000001u
#define GV_SWAP_STATUS_DRAIN_SHIFT       1u
#define GV_SWAP_STATUS_DRAIN_MASK        0x00000002u
#define GV_SWAP_STATUS_DONE_SHIFT        2u
#define GV_SWAP_STATUS_DONE_MASK         0x00000004u
#define GV_SWAP_STATUS_CANCELLED_SHIFT   3u
#define GV_SWAP_STATUS_CANCELLED_MASK    0x00000008u
#define GV_SWAP_STATUS_CODE_SHIFT        4u
#define GV_SWAP_STATUS_CODE_MASK         0x00000070u
#define GV_SWAP_STATUS_TAG_SHIFT         16u
#define GV_SWAP_STATUS_TAG_MASK          0xFFFF0000u

/* SWAP_STATUS.CODE values */
#define GV_SWAP_CODE_NONE                0u
#define GV_SWAP_CODE_NOT_AHEAD           1u
#define GV_SWAP_CODE_NO_MARKER           2u
#define GV_SWAP_CODE_BUSY                3u
#define GV_SWAP_CODE_NOT_ARMED           4u
#define GV_SWAP_CODE_BAD_CMD             5u

/* VETO and ACCEPT masks, trigger bit i in LO (i < 32) or HI (i - 32) */
#define GV_N_TRIG                        64u

/* RULE0 to RULE3, run constants. An enabled rule needs W from 1 to 256. */
#define GV_N_RULES                       4u
#define GV_RULE_W_SHIFT                  0u
#define GV_RULE_W_MASK                   0x000001FFu
#define GV_RULE_N_SHIFT                  16u
#define GV_RULE_N_MASK                   0x01FF0000u
#define GV_RULE_EN_SHIFT                 31u
#define GV_RULE_EN_MASK                  0x80000000u
#define GV_RULE_W_MAX                    256u

/* BOUNDARY, period in clocks */
#define GV_BOUNDARY_OFF                  0u

/* SPY_CTRL, exactly one bit per write */
#define GV_SPY_CTRL_FREEZE_SHIFT         0u
#define GV_SPY_CTRL_FREEZE_MASK          0x00000001u
#define GV_SPY_CTRL_RELEASE_SHIFT        1u
#define GV_SPY_CTRL_RELEASE_MASK         0x00000002u

/* SPY_STATUS */
#define GV_SPY_STATUS_FREEZING_SHIFT     0u
#define GV_SPY_STATUS_FREEZING_MASK      0x00000001u
#define GV_SPY_STATUS_FROZEN_SHIFT       1u
#define GV_SPY_STATUS_FROZEN_MASK        0x00000002u
#define GV_SPY_STATUS_HELD_SHIFT         2u
#define GV_SPY_STATUS_HELD_MASK          0x00001FFCu
#define GV_SPY_STATUS_NEWEST_SHIFT       16u
#define GV_SPY_STATUS_NEWEST_MASK        0x01FF0000u

/* SPY_PAGE, 12-lane input only, written while frozen */
#define GV_SPY_PAGE_SHIFT                0u
#define GV_SPY_PAGE_MASK                 0x00000001u

/* DAQ_WATER */
#define GV_DAQ_WATER_HIGH_SHIFT          0u
#define GV_DAQ_WATER_HIGH_MASK           0x0000003Fu
#define GV_DAQ_WATER_LOW_SHIFT           8u
#define GV_DAQ_WATER_LOW_MASK            0x00003F00u
#define GV_DAQ_WATER_RESET               0x00000818u

/* DAQ_STATUS */
#define GV_DAQ_STATUS_HELD_SHIFT         0u
#define GV_DAQ_STATUS_HELD_MASK          0x0000003Fu
#define GV_DAQ_STATUS_BUSY_SHIFT         8u
#define GV_DAQ_STATUS_BUSY_MASK          0x00000100u

/* LAST_TAG */
#define GV_LAST_TAG_TAG_SHIFT            0u
#define GV_LAST_TAG_TAG_MASK             0x0000FFFFu
#define GV_LAST_TAG_VALID_SHIFT          16u
#define GV_LAST_TAG_VALID_MASK           0x00010000u

/* =============================================================================
 * Table window, inactive bank
 * =============================================================================
 */

/* Byte address of table word w. Words below GV_TBL_GLOBAL0 are refused. */
#define GV_TBL_ADDR(w)                   (4u * (unsigned)(w))

/* Lane blocks */
#define GV_TBL_LANE0                     0x10000u
#define GV_TBL_LANE_WORDS                2048u
#define GV_TBL_TREES_PER_LANE            8u
#define GV_TBL_NODE0                     0u
#define GV_TBL_TREE_WORDS                128u
#define GV_TBL_NODE_WORDS                2u
#define GV_TBL_LEAF0                     1024u
#define GV_TBL_TREE_LEAF_ROWS            32u
#define GV_TBL_CLASS                     1280u
#define GV_TBL_LEVELS                    6u
#define GV_TBL_LANE(l)                   (GV_TBL_LANE0 + GV_TBL_LANE_WORDS * (unsigned)(l))

/* Node n of level k in tree t of lane l, heap index 2^k - 1 + n, word 0 or 1 */
#define GV_NODE_WORD_SPLIT               0u
#define GV_NODE_WORD_THR                 1u
#define GV_TBL_HEAP(k, n)                ((1u << (unsigned)(k)) - 1u + (unsigned)(n))
#define GV_TBL_NODE_WORD(l, t, k, n, w)                                                   \
  (GV_TBL_LANE(l) + GV_TBL_NODE0 + GV_TBL_TREE_WORDS * (unsigned)(t) +                    \
   GV_TBL_NODE_WORDS * GV_TBL_HEAP(k, n) + (unsigned)(w))
#define GV_TBL_NODE_SPLIT(l, t, k, n)    GV_TBL_NODE_WORD(l, t, k, n, GV_NODE_WORD_SPLIT)
#define GV_TBL_NODE_THR(l, t, k, n)      GV_TBL_NODE_WORD(l, t, k, n, GV_NODE_WORD_THR)

/* Leaf row of level-5 node n in tree t of lane l, leaves 2n and 2n + 1 */
#define GV_TBL_LEAF_ROW(l, t, n) \
  (GV_TBL_LANE(l) + GV_TBL_LEAF0 + GV_TBL_TREE_LEAF_ROWS * (unsigned)(t) + (unsigned)(n))

/* Class numbers of the eight trees of lane l */
#define GV_TBL_CLASS_WORD(l)             (GV_TBL_LANE(l) + GV_TBL_CLASS)

/* Feature vector, track group from entry 128. Indices 144 to 255 are never valid. */
#define GV_N_FEAT                        144u
#define GV_FEAT_TRACK0                   128u
#define GV_FEAT_INDEX_MAX                255u

/* Node split word, weights two's complement */
#define GV_NODE_FA_SHIFT                 0u
#define GV_NODE_FA_MASK                  0x000000FFu
#define GV_NODE_FB_SHIFT                 8u
#define GV_NODE_FB_MASK                  0x0000FF00u
#define GV_NODE_WA_SHIFT                 16u
#define GV_NODE_WA_MASK                  0x00FF0000u
#define GV_NODE_WB_SHIFT                 24u
#define GV_NODE_WB_MASK                  0xFF000000u
#define GV_NODE_SPLIT(fa, fb, wa, wb)                                                     \
  ((((unsigned)(fa) << GV_NODE_FA_SHIFT) & GV_NODE_FA_MASK) |                             \
   (((unsigned)(fb) << GV_NODE_FB_SHIFT) & GV_NODE_FB_MASK) |                             \
   (((unsigned)(wa) << GV_NODE_WA_SHIFT) & GV_NODE_WA_MASK) |                             \
   (((unsigned)(wb) << GV_NODE_WB_SHIFT) & GV_NODE_WB_MASK))

/* Node threshold word, threshold two's complement in 25 bits */
#define GV_NODE_THR_SHIFT                0u
#define GV_NODE_THR_MASK                 0x01FFFFFFu
#define GV_NODE_THR_MIN                  (-16777216)
#define GV_NODE_THR_MAX                  16777215
#define GV_NODE_DFLT_SHIFT               31u
#define GV_NODE_DFLT_MASK                0x80000000u
#define GV_NODE_THR(thr, dflt)                                                            \
  ((((unsigned)(thr) << GV_NODE_THR_SHIFT) & GV_NODE_THR_MASK) |                          \
   (((unsigned)(dflt) << GV_NODE_DFLT_SHIFT) & GV_NODE_DFLT_MASK))

/* A release 1.0 node (feature f, key threshold T, default direction d) */
#define GV_NODE_AXIS_SPLIT(f)            GV_NODE_SPLIT(f, 0u, 1u, 0u)
#define GV_NODE_AXIS_THR(thr, dflt)      GV_NODE_THR(thr, dflt)

/* Leaf row word */
#define GV_LEAF_LEFT_SHIFT               0u
#define GV_LEAF_LEFT_MASK                0x0000FFFFu
#define GV_LEAF_RIGHT_SHIFT              16u
#define GV_LEAF_RIGHT_MASK               0xFFFF0000u

/* Class word, tree t in bits 2t+1:2t */
#define GV_CLASS_SHIFT(t)                (2u * (unsigned)(t))
#define GV_CLASS_MASK(t)                 (0x3u << GV_CLASS_SHIFT(t))

/* Model-wide tables */
#define GV_TBL_GLOBAL0                   0xC000u
#define GV_TBL_BASE_SCORE0               0xC000u
#define GV_TBL_CUT0                      0xC040u
#define GV_TBL_TRIG0                     0xC100u
#define GV_TBL_PRESCALE0                 0xC200u
#define GV_TBL_TRACK0                    0xC300u
#define GV_N_CLASS                       4u
#define GV_N_CUTS                        64u

#define GV_TBL_BASE_SCORE(c)             (GV_TBL_BASE_SCORE0 + (unsigned)(c))
#define GV_TBL_CUT_THR(j)                (GV_TBL_CUT0 + 2u * (unsigned)(j))
#define GV_TBL_CUT_CFG(j)                (GV_TBL_CUT0 + 2u * (unsigned)(j) + 1u)
#define GV_TBL_TRIG_MASK_LO(i)           (GV_TBL_TRIG0 + 4u * (unsigned)(i))
#define GV_TBL_TRIG_MASK_HI(i)           (GV_TBL_TRIG0 + 4u * (unsigned)(i) + 1u)
#define GV_TBL_TRIG_MODE(i)              (GV_TBL_TRIG0 + 4u * (unsigned)(i) + 2u)
#define GV_TBL_PRESCALE(i)               (GV_TBL_PRESCALE0 + (unsigned)(i))
#define GV_TBL_TRACK_SELECT              (GV_TBL_TRACK0 + 0u)
#define GV_TBL_ETA_BOUND(r)              (GV_TBL_TRACK0 + 1u + (unsigned)(r))
#define GV_TBL_ASSOC_WINDOW(r)           (GV_TBL_TRACK0 + 4u + (unsigned)(r))
#define GV_N_ETA_BOUNDS                  3u
#define GV_N_ETA_REGIONS                 4u

/* Base score word */
#define GV_BASE_SCORE_SHIFT              0u
#define GV_BASE_SCORE_MASK               0x00FFFFFFu

/* Cut threshold word */
#define GV_CUT_THR_SHIFT                 0u
#define GV_CUT_THR_MASK                  0x00FFFFFFu

/* Cut configuration word, score number in index bits 1:0 */
#define GV_CUT_INDEX_SHIFT               0u
#define GV_CUT_INDEX_MASK                0x000000FFu
#define GV_CUT_SRC_SHIFT                 8u
#define GV_CUT_SRC_MASK                  0x00000100u
#define GV_CUT_OP_SHIFT                  9u
#define GV_CUT_OP_MASK                   0x00000200u
#define GV_CUT_SRC_SCORE                 0u
#define GV_CUT_SRC_FEATURE               1u
#define GV_CUT_OP_GE                     0u
#define GV_CUT_OP_LT                     1u

/* A release 1.1 cut word (6:0 index, 7 src, 8 op) in this layout */
#define GV_CUT_CFG_FROM_1_1(w)                                                            \
  (((unsigned)(w) & 0x7Fu) | ((((unsigned)(w) >> 7) & 1u) << GV_CUT_SRC_SHIFT) |         \
   ((((unsigned)(w) >> 8) & 1u) << GV_CUT_OP_SHIFT))

/* Trigger mode word */
#define GV_TRIG_MODE_SHIFT               0u
#define GV_TRIG_MODE_MASK                0x00000001u
#define GV_TRIG_MODE_AND                 0u
#define GV_TRIG_MODE_OR                  1u

/* Prescale word */
#define GV_PRESCALE_SHIFT                0u
#define GV_PRESCALE_MASK                 0x0000FFFFu

/* Track selection word */
#define GV_TRACK_MIN_STUBS_SHIFT         0u
#define GV_TRACK_MIN_STUBS_MASK          0x00000007u
#define GV_TRACK_MAX_CHI2_SHIFT          4u
#define GV_TRACK_MAX_CHI2_MASK           0x00000070u
#define GV_TRACK_WEIGHT_CLIP_SHIFT       16u
#define GV_TRACK_WEIGHT_CLIP_MASK        0x03FF0000u

/* Eta bound in eta LSB and association window in z0 LSB, unsigned */
#define GV_ETA_BOUND_SHIFT               0u
#define GV_ETA_BOUND_MASK                0x00000FFFu
#define GV_ASSOC_WINDOW_SHIFT            0u
#define GV_ASSOC_WINDOW_MASK             0x00000FFFu

/* =============================================================================
 * Spy buffer window, readable while frozen
 * =============================================================================
 */

#define GV_SPY_ENTRIES                   512u
#define GV_SPY_ENTRY_STRIDE              0x400u
#define GV_SPY_ENTRY(e)                  (GV_SPY_BASE + GV_SPY_ENTRY_STRIDE * (unsigned)(e))
#define GV_SPY_WORD(e, w)                (GV_SPY_ENTRY(e) + 4u * (unsigned)(w))

/* Words of an entry, 0 to GV_SPY_WORDS - 1. Word 131 is refused. */
#define GV_SPY_WORDS                     188u
#define GV_SPY_OBJ_LO(s)                 (2u * (unsigned)(s))
#define GV_SPY_OBJ_HI(s)                 (2u * (unsigned)(s) + 1u)
#define GV_SPY_INFO                      112u
#define GV_SPY_LANE_FLAGS                113u
#define GV_REC_BEATS                     4u
#define GV_SPY_RECORD(b, j)              (114u + 4u * (unsigned)(b) + (unsigned)(j))
#define GV_SPY_TRACK_LANE_FLAGS          130u
#define GV_N_TRACKS                      28u
#define GV_SPY_TRACK_LO(t)               (132u + 2u * (unsigned)(t))
#define GV_SPY_TRACK_HI(t)               (133u + 2u * (unsigned)(t))

/* Page 1 of a 12-lane input entry, object slots 56 to 95 at words 0 to 79 */
#define GV_SPY_PAGE1_SLOT0               56u
#define GV_SPY_PAGE1_WORDS               80u
#define GV_SPY_PAGE1_OBJ_LO(s)           (2u * ((unsigned)(s) - GV_SPY_PAGE1_SLOT0))
#define GV_SPY_PAGE1_OBJ_HI(s)           (2u * ((unsigned)(s) - GV_SPY_PAGE1_SLOT0) + 1u)

/* Info word */
#define GV_SPY_INFO_TAG_SHIFT            0u
#define GV_SPY_INFO_TAG_MASK             0x0000FFFFu
#define GV_SPY_INFO_BANK_SHIFT           16u
#define GV_SPY_INFO_BANK_MASK            0x00010000u
#define GV_SPY_INFO_TAG_SEQ_SHIFT        17u
#define GV_SPY_INFO_TAG_SEQ_MASK         0x00020000u

/* Lane flags, {skew, tag, crc, absent}: lane l below 8 in the lane flags word,
 * lanes 8 to 15 in the track lane flags word */
#define GV_LANE_FLAGS_SHIFT(l)           (4u * (unsigned)(l))
#define GV_TRACK_LANE_FLAGS_SHIFT(l)     (4u * ((unsigned)(l) - GV_TRACK_LANE0))
#define GV_LANE_FLAG_ABSENT              0x1u
#define GV_LANE_FLAG_CRC                 0x2u
#define GV_LANE_FLAG_TAG                 0x4u
#define GV_LANE_FLAG_SKEW                0x8u

#endif /* GV_REGS_H */
