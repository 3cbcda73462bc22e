/* Register map of the Rendezvous-JEC Level-1 menu unit. */
#ifndef RJEC_MENU_REGS_H
#define RJEC_MENU_REGS_H

/* REGISTERS (byte offsets from the block base) */
#define RJEC_MENU_ID                      0x000u
#define RJEC_MENU_VERSION                 0x004u
#define RJEC_MENU_LATENCY                 0x008u
#define RJEC_MENU_COUNTER_CLEAR           0x00Cu
#define RJEC_MENU_CONTROL                 0x010u
#define RJEC_MENU_STATUS                  0x014u
#define RJEC_MENU_LATCH                   0x018u
#define RJEC_MENU_FINAL_MASK              0x020u
#define RJEC_MENU_VETO_MASK               0x024u
#define RJEC_MENU_SUM(s)                  (0x040u + 4u * (s))
#define RJEC_MENU_COUNTER(k)              (0x080u + 4u * (k))

/* OBJECT CUTS (cut k 0 to 15) */
#define RJEC_MENU_CUT_STRIDE              0x010u
#define RJEC_MENU_CUT_CTRL(k)             (0x100u + RJEC_MENU_CUT_STRIDE * (k))
#define RJEC_MENU_CUT_PT(k)               (0x104u + RJEC_MENU_CUT_STRIDE * (k))
#define RJEC_MENU_CUT_ETA(k)              (0x108u + RJEC_MENU_CUT_STRIDE * (k))

/* PAIR CONDITIONS (condition p 0 to 7) */
#define RJEC_MENU_PAIR_STRIDE             0x020u
#define RJEC_MENU_PAIR_CTRL(p)            (0x200u + RJEC_MENU_PAIR_STRIDE * (p))
#define RJEC_MENU_PAIR_DETA(p)            (0x204u + RJEC_MENU_PAIR_STRIDE * (p))
#define RJEC_MENU_PAIR_DPHI(p)            (0x208u + RJEC_MENU_PAIR_STRIDE * (p))
#define RJEC_MENU_PAIR_DR2_MIN(p)         (0x20Cu + RJEC_MENU_PAIR_STRIDE * (p))
#define RJEC_MENU_PAIR_DR2_MAX(p)         (0x210u + RJEC_MENU_PAIR_STRIDE * (p))
#define RJEC_MENU_PAIR_MASS_MIN(p)        (0x214u + RJEC_MENU_PAIR_STRIDE * (p))
#define RJEC_MENU_PAIR_MASS_MAX(p)        (0x218u + RJEC_MENU_PAIR_STRIDE * (p))

/* ALGORITHMS, PRESCALES AND RATES (algorithm a 0 to 31, rate i 0 to 65) */
#define RJEC_MENU_ALGO_STRIDE             0x008u
#define RJEC_MENU_ALGO_TRUE(a)            (0x300u + RJEC_MENU_ALGO_STRIDE * (a))
#define RJEC_MENU_ALGO_FALSE(a)           (0x304u + RJEC_MENU_ALGO_STRIDE * (a))
#define RJEC_MENU_PRESCALE(a)             (0x400u + 4u * (a))
#define RJEC_MENU_RATE(i)                 (0x500u + 4u * (i))

/* SIZES */
#define RJEC_MENU_NUM_CUTS                16u
#define RJEC_MENU_NUM_SUM_CONDS           4u
#define RJEC_MENU_NUM_PAIR_CONDS          8u
#define RJEC_MENU_NUM_CONDS               28u
#define RJEC_MENU_NUM_ALGOS               32u
#define RJEC_MENU_NUM_RATES               66u

/* FIELDS */
#define RJEC_MENU_ID_VALUE                0x4D454E55u
#define RJEC_MENU_VERSION_VALUE           0x00010000u
#define RJEC_MENU_LATENCY_OUTPUT(v)       ((v) & 0xFFu)
#define RJEC_MENU_LATENCY_DECISION(v)     (((v) >> 8) & 0xFFu)
#define RJEC_MENU_LATENCY_CONDITION(v)    (((v) >> 16) & 0xFFu)
#define RJEC_MENU_CONTROL_MODE            0x1u
#define RJEC_MENU_MODE_CONFIG             0x0u
#define RJEC_MENU_MODE_RUN                0x1u
#define RJEC_MENU_STATUS_CONFIG_ACTIVE    0x1u
#define RJEC_MENU_LATCH_RATES             0x1u
#define RJEC_MENU_COUNTER_CLEAR_ALL       0x1Fu
#define RJEC_MENU_MASK_ALGO(a)            (1u << (a))

#define RJEC_MENU_SUM_THRESHOLD_MASK      0xFFFFFu
#define RJEC_MENU_SUM_MHT                 0x80000000u
#define RJEC_MENU_SUM_HT                  0x0u
#define RJEC_MENU_SUM_WORD(mht, t)        (((mht) ? RJEC_MENU_SUM_MHT : 0u) | ((t) & 0xFFFFFu))

#define RJEC_MENU_CUT_TAU                 0x1u
#define RJEC_MENU_CUT_JET                 0x0u
#define RJEC_MENU_CUT_TYPE_MASK           0x1u
#define RJEC_MENU_CUT_N_SHIFT             8u
#define RJEC_MENU_CUT_N_MASK              0x1F00u
#define RJEC_MENU_CUT_QUALITY_MASK_SHIFT  16u
#define RJEC_MENU_CUT_QUALITY_MASK_MASK   0xFF0000u
#define RJEC_MENU_CUT_QUALITY_VALUE_SHIFT 24u
#define RJEC_MENU_CUT_QUALITY_VALUE_MASK  0xFF000000u
#define RJEC_MENU_CUT_CTRL_WORD(tau, n, qmask, qvalue) \
  (((tau) ? RJEC_MENU_CUT_TAU : 0u) | (((n) << 8) & 0x1F00u) | \
   (((qmask) << 16) & 0xFF0000u) | (((qvalue) << 24) & 0xFF000000u))
#define RJEC_MENU_CUT_PT_MASK             0xFFFFu
#define RJEC_MENU_CUT_ETA_MASK            0x7FFu

#define RJEC_MENU_PAIR_CUT_A_SHIFT        0u
#define RJEC_MENU_PAIR_CUT_A_MASK         0xFu
#define RJEC_MENU_PAIR_CUT_B_SHIFT        4u
#define RJEC_MENU_PAIR_CUT_B_MASK         0xF0u
#define RJEC_MENU_PAIR_DETA_ENABLE        0x100u
#define RJEC_MENU_PAIR_DPHI_ENABLE        0x200u
#define RJEC_MENU_PAIR_DR2_ENABLE         0x400u
#define RJEC_MENU_PAIR_MASS_ENABLE        0x800u
#define RJEC_MENU_PAIR_CTRL_WORD(a, b, enables) \
  (((a) & 0xFu) | (((b) << 4) & 0xF0u) | ((enables) & 0xF00u))
#define RJEC_MENU_PAIR_DETA_MIN_MASK      0xFFFu
#define RJEC_MENU_PAIR_DETA_MAX_SHIFT     16u
#define RJEC_MENU_PAIR_DETA_MAX_MASK      0x0FFF0000u
#define RJEC_MENU_PAIR_DETA_WORD(lo, hi)  (((lo) & 0xFFFu) | (((hi) << 16) & 0x0FFF0000u))
#define RJEC_MENU_PAIR_DPHI_MIN_MASK      0x3FFu
#define RJEC_MENU_PAIR_DPHI_MAX_SHIFT     16u
#define RJEC_MENU_PAIR_DPHI_MAX_MASK      0x03FF0000u
#define RJEC_MENU_PAIR_DPHI_WORD(lo, hi)  (((lo) & 0x3FFu) | (((hi) << 16) & 0x03FF0000u))
#define RJEC_MENU_PAIR_DR2_MASK           0x1FFFFu

#define RJEC_MENU_ALGO_COND_MASK          0x0FFFFFFFu
#define RJEC_MENU_COND_MULT(k)            (1u << (k))
#define RJEC_MENU_COND_SUM(s)             (1u << (16u + (s)))
#define RJEC_MENU_COND_PAIR(p)            (1u << (20u + (p)))
#define RJEC_MENU_PRESCALE_MASK           0xFFFFFFu

/* RESET VALUES (every configuration register resets to 0) */
#define RJEC_MENU_CONTROL_RESET           0u
#define RJEC_MENU_STATUS_RESET            1u
#define RJEC_MENU_CONFIG_RESET            0u

/* FAULT COUNTERS */
#define RJEC_MENU_COUNT_STRAY             0u
#define RJEC_MENU_COUNT_MISSING_TRAILER   1u
#define RJEC_MENU_COUNT_OVER_LENGTH       2u
#define RJEC_MENU_COUNT_LENGTH            3u
#define RJEC_MENU_COUNT_CRC               4u
#define RJEC_MENU_NUM_COUNTERS            5u

/* RATE COUNTERS */
#define RJEC_MENU_RATE_FIRED(a)           (0u + (a))
#define RJEC_MENU_RATE_PASSED(a)          (32u + (a))
#define RJEC_MENU_RATE_ACCEPT             64u
#define RJEC_MENU_RATE_EVALUATED          65u

#endif
