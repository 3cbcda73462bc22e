/* Register and table map of the Rendezvous-JEC calibration engine. */
#ifndef RJEC_REGS_H
#define RJEC_REGS_H

/* REGISTERS (byte offsets from the block base) */
#define RJEC_ID                 0x0000u
#define RJEC_VERSION            0x0004u
#define RJEC_BUILD_OPTIONS      0x0008u
#define RJEC_LATENCY            0x000Cu
#define RJEC_CONTROL            0x0010u
#define RJEC_STATUS             0x0014u
#define RJEC_COUNTER_CLEAR      0x0018u
#define RJEC_HT_PT_MIN          0x0020u
#define RJEC_HT_ETA_MAX         0x0024u
#define RJEC_MHT_PT_MIN         0x0028u
#define RJEC_MHT_ETA_MAX        0x002Cu
#define RJEC_RHO_LIMIT          0x0030u
#define RJEC_EVENT_TIMEOUT      0x0034u
#define RJEC_COUNTER(k)         (0x0040u + 4u * (k))

/* FIELDS */
#define RJEC_ID_VALUE                   0x524A4543u
#define RJEC_VERSION_VALUE              0x00010000u
#define RJEC_BUILD_OPTIONS_PILEUP       (1u << 0)
#define RJEC_BUILD_OPTIONS_RESIDUAL     (1u << 1)
#define RJEC_LATENCY_JET(v)             ((v) & 0xFFu)
#define RJEC_LATENCY_SUM(v)             (((v) >> 8) & 0xFFu)
#define RJEC_CONTROL_MODE_RUN           (1u << 0)
#define RJEC_STATUS_CONFIG_ACTIVE       (1u << 0)
#define RJEC_STATUS_EVENT_OPEN          (1u << 1)
#define RJEC_STATUS_DRAINING            (1u << 2)

/* COUNTERS */
#define RJEC_COUNT_STRAY                0u
#define RJEC_COUNT_MISSING_TRAILER      1u
#define RJEC_COUNT_OVER_LENGTH          2u
#define RJEC_COUNT_LENGTH               3u
#define RJEC_COUNT_CRC                  4u
#define RJEC_COUNT_BAD_RHO              5u
#define RJEC_COUNT_ETA_RANGE            6u
#define RJEC_COUNT_EVENTS               7u
#define RJEC_NUM_COUNTERS               8u

/* TABLES (entry n at base + 4n) */
#define RJEC_TABLE_EDGE                 0x0400u
#define RJEC_TABLE_INV_WIDTH            0x0600u
#define RJEC_TABLE_FACTOR               0x0800u
#define RJEC_TABLE_KNOT                 0x1000u
#define RJEC_TABLE_RESIDUAL             0x2000u
#define RJEC_TABLE_COEF                 0x4000u

#define RJEC_EDGE(k)                    (RJEC_TABLE_EDGE + 4u * (k))
#define RJEC_INV_WIDTH(bin)             (RJEC_TABLE_INV_WIDTH + 4u * (bin))
#define RJEC_FACTOR(bin)                (RJEC_TABLE_FACTOR + 4u * (bin))
#define RJEC_KNOT(bin, m)               (RJEC_TABLE_KNOT + 4u * (8u * (bin) + (m)))
#define RJEC_RESIDUAL(i, j)             (RJEC_TABLE_RESIDUAL + 4u * (32u * (i) + (j)))
#define RJEC_COEF(bin, seg, power)      (RJEC_TABLE_COEF + 4u * (8u * (4u * (bin) + (seg)) + (power)))

#endif
