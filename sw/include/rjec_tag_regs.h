/* Register map of the Rendezvous-JEC boosted-tree jet tagger. */
#ifndef RJEC_TAG_REGS_H
#define RJEC_TAG_REGS_H

/* REGISTERS (byte offsets from the block base) */
#define RJEC_TAG_ID                    0x000u
#define RJEC_TAG_VERSION               0x004u
#define RJEC_TAG_LATENCY               0x008u
#define RJEC_TAG_COUNTER_CLEAR         0x00Cu
#define RJEC_TAG_CONTROL               0x010u
#define RJEC_TAG_STATUS                0x014u
#define RJEC_TAG_BIAS                  0x018u
#define RJEC_TAG_WP(k)                 (0x01Cu + 4u * (k))
#define RJEC_TAG_COUNTER(k)            (0x080u + 4u * (k))

/* TABLE WINDOWS (tree t 0 to 63, node n 0 to 14, leaf j 0 to 15) */
#define RJEC_TAG_NODE_BASE             0x1000u
#define RJEC_TAG_LEAF_BASE             0x2000u
#define RJEC_TAG_TREE_STRIDE           0x040u
#define RJEC_TAG_NODE(t, n)            (RJEC_TAG_NODE_BASE + RJEC_TAG_TREE_STRIDE * (t) + 4u * (n))
#define RJEC_TAG_LEAF(t, j)            (RJEC_TAG_LEAF_BASE + RJEC_TAG_TREE_STRIDE * (t) + 4u * (j))
#define RJEC_TAG_NUM_TREES             64u
#define RJEC_TAG_NODES_PER_TREE        15u
#define RJEC_TAG_LEAVES_PER_TREE       16u

/* FIELDS */
#define RJEC_TAG_ID_VALUE              0x54414720u
#define RJEC_TAG_VERSION_VALUE         0x00010000u
#define RJEC_TAG_LATENCY_OUTPUT(v)     ((v) & 0xFFu)
#define RJEC_TAG_LATENCY_ENTRY(v)      (((v) >> 8) & 0xFFu)
#define RJEC_TAG_LATENCY_RELEASE(v)    (((v) >> 16) & 0xFFu)
#define RJEC_TAG_CONTROL_MODE          0x1u
#define RJEC_TAG_MODE_CONFIG           0x0u
#define RJEC_TAG_MODE_RUN              0x1u
#define RJEC_TAG_STATUS_CONFIG_ACTIVE  0x1u
#define RJEC_TAG_BIAS_MASK             0x3FFFFu
#define RJEC_TAG_WP_MASK               0xFFFFFu
#define RJEC_TAG_NUM_WP                3u
#define RJEC_TAG_NODE_THRESHOLD_MASK   0x7FFFu
#define RJEC_TAG_NODE_FEATURE_SHIFT    16u
#define RJEC_TAG_NODE_FEATURE_MASK     0xF0000u
#define RJEC_TAG_NODE_WORD(f, th)      ((((f) << 16) & 0xF0000u) | ((th) & 0x7FFFu))
#define RJEC_TAG_LEAF_VALUE_MASK       0xFFFu

/* RESET VALUES (the tables are not reset) */
#define RJEC_TAG_CONTROL_RESET         0u
#define RJEC_TAG_STATUS_RESET          1u
#define RJEC_TAG_BIAS_RESET            0u
#define RJEC_TAG_WP_RESET              0u

/* COUNTERS */
#define RJEC_TAG_COUNT_STRAY           0u
#define RJEC_TAG_COUNT_MISSING_TRAILER 1u
#define RJEC_TAG_COUNT_OVER_LENGTH     2u
#define RJEC_TAG_COUNT_LENGTH          3u
#define RJEC_TAG_COUNT_CRC             4u
#define RJEC_TAG_COUNT_BROKEN_JET      5u
#define RJEC_TAG_NUM_COUNTERS          6u

#endif
