/* Register map of the Rendezvous-JEC seeded-cone jet and tau finder. */
#ifndef RJEC_CONE_REGS_H
#define RJEC_CONE_REGS_H

/* REGISTERS (byte offsets from the block base) */
#define RJEC_CONE_ID                    0x000u
#define RJEC_CONE_VERSION               0x004u
#define RJEC_CONE_LATENCY               0x008u
#define RJEC_CONE_COUNTER_CLEAR         0x00Cu
#define RJEC_CONE_JET_RADIUS2           0x010u
#define RJEC_CONE_JET_SEED_PT           0x014u
#define RJEC_CONE_JET_LIMIT             0x018u
#define RJEC_CONE_JET_AREA              0x01Cu
#define RJEC_CONE_TAU_SEED_PT           0x020u
#define RJEC_CONE_TAU_SIGNAL_RADIUS2    0x024u
#define RJEC_CONE_TAU_ISOLATION_RADIUS2 0x028u
#define RJEC_CONE_TAU_LIMIT             0x02Cu
#define RJEC_CONE_COUNTER(k)            (0x040u + 4u * (k))

/* FIELDS */
#define RJEC_CONE_ID_VALUE              0x434F4E45u
#define RJEC_CONE_VERSION_VALUE         0x00010000u
#define RJEC_CONE_LATENCY_JET(v)        ((v) & 0xFFu)
#define RJEC_CONE_LATENCY_TAU(v)        (((v) >> 8) & 0xFFu)
#define RJEC_CONE_LATENCY_SEARCH(v)     (((v) >> 16) & 0xFFu)
#define RJEC_CONE_RADIUS2_MASK          0xFFFFu
#define RJEC_CONE_SEED_PT_MASK          0xFFFFu
#define RJEC_CONE_JET_LIMIT_MASK        0x1Fu
#define RJEC_CONE_JET_LIMIT_MIN         1u
#define RJEC_CONE_JET_LIMIT_MAX         16u
#define RJEC_CONE_JET_AREA_MASK         0xFFu
#define RJEC_CONE_TAU_LIMIT_MASK        0xFu
#define RJEC_CONE_TAU_LIMIT_MIN         1u
#define RJEC_CONE_TAU_LIMIT_MAX         8u

/* RESET VALUES */
#define RJEC_CONE_JET_RADIUS2_RESET           10486u
#define RJEC_CONE_JET_SEED_PT_RESET           8u
#define RJEC_CONE_JET_LIMIT_RESET             16u
#define RJEC_CONE_JET_AREA_RESET              32u
#define RJEC_CONE_TAU_SEED_PT_RESET           8u
#define RJEC_CONE_TAU_SIGNAL_RADIUS2_RESET    656u
#define RJEC_CONE_TAU_ISOLATION_RADIUS2_RESET 10486u
#define RJEC_CONE_TAU_LIMIT_RESET             8u

/* COUNTERS */
#define RJEC_CONE_COUNT_STRAY           0u
#define RJEC_CONE_COUNT_MISSING_TRAILER 1u
#define RJEC_CONE_COUNT_OVER_LENGTH     2u
#define RJEC_CONE_COUNT_LENGTH          3u
#define RJEC_CONE_COUNT_CRC             4u
#define RJEC_CONE_COUNT_OVERRUN         5u
#define RJEC_CONE_NUM_COUNTERS          6u

#endif
