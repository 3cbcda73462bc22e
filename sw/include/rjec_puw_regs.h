/* Register map of the Rendezvous-JEC pile-up weighting unit. */
#ifndef RJEC_PUW_REGS_H
#define RJEC_PUW_REGS_H

/* REGISTERS (byte offsets from the block base) */
#define RJEC_PUW_ID            0x000u
#define RJEC_PUW_VERSION       0x004u
#define RJEC_PUW_LATENCY       0x008u
#define RJEC_PUW_COUNTER_CLEAR 0x00Cu
#define RJEC_PUW_VERTEX_WINDOW 0x010u
#define RJEC_PUW_RMIN2         0x014u
#define RJEC_PUW_R02           0x018u
#define RJEC_PUW_REGION_EDGE   0x01Cu
#define RJEC_PUW_CENTRAL_A0    0x020u
#define RJEC_PUW_CENTRAL_A     0x024u
#define RJEC_PUW_CENTRAL_P0    0x028u
#define RJEC_PUW_CENTRAL_B     0x02Cu
#define RJEC_PUW_CENTRAL_CUT   0x030u
#define RJEC_PUW_FORWARD_A0    0x040u
#define RJEC_PUW_FORWARD_A     0x044u
#define RJEC_PUW_FORWARD_P0    0x048u
#define RJEC_PUW_FORWARD_B     0x04Cu
#define RJEC_PUW_FORWARD_CUT   0x050u
#define RJEC_PUW_COUNTER(k)    (0x080u + 4u * (k))

/* REGION BLOCKS (A0, A, P0, B and CUT from a region's base) */
#define RJEC_PUW_CENTRAL_BASE  0x020u
#define RJEC_PUW_FORWARD_BASE  0x040u
#define RJEC_PUW_OFFSET_A0     0x000u
#define RJEC_PUW_OFFSET_A      0x004u
#define RJEC_PUW_OFFSET_P0     0x008u
#define RJEC_PUW_OFFSET_B      0x00Cu
#define RJEC_PUW_OFFSET_CUT    0x010u

/* FIELDS */
#define RJEC_PUW_ID_VALUE              0x50555720u
#define RJEC_PUW_VERSION_VALUE         0x00010000u
#define RJEC_PUW_LATENCY_OUTPUT(v)     ((v) & 0xFFu)
#define RJEC_PUW_LATENCY_DECISION(v)   (((v) >> 8) & 0xFFu)
#define RJEC_PUW_VERTEX_WINDOW_MASK    0x3FFu
#define RJEC_PUW_RADIUS2_MASK          0xFFFFu
#define RJEC_PUW_REGION_EDGE_MASK      0x7FFu
#define RJEC_PUW_A0_MASK               0x7FFu
#define RJEC_PUW_SLOPE_MASK            0xFFFFu
#define RJEC_PUW_PT_MASK               0xFFFFu

/* RESET VALUES */
#define RJEC_PUW_VERTEX_WINDOW_RESET   20u
#define RJEC_PUW_RMIN2_RESET           7u
#define RJEC_PUW_R02_RESET             5898u
#define RJEC_PUW_REGION_EDGE_RESET     614u
#define RJEC_PUW_CENTRAL_A0_RESET      640u
#define RJEC_PUW_CENTRAL_A_RESET       512u
#define RJEC_PUW_CENTRAL_P0_RESET      8u
#define RJEC_PUW_CENTRAL_B_RESET       256u
#define RJEC_PUW_CENTRAL_CUT_RESET     4u
#define RJEC_PUW_FORWARD_A0_RESET      768u
#define RJEC_PUW_FORWARD_A_RESET       384u
#define RJEC_PUW_FORWARD_P0_RESET      8u
#define RJEC_PUW_FORWARD_B_RESET       256u
#define RJEC_PUW_FORWARD_CUT_RESET     8u

/* COUNTERS */
#define RJEC_PUW_COUNT_STRAY           0u
#define RJEC_PUW_COUNT_MISSING_TRAILER 1u
#define RJEC_PUW_COUNT_OVER_LENGTH     2u
#define RJEC_PUW_COUNT_LENGTH          3u
#define RJEC_PUW_COUNT_CRC             4u
#define RJEC_PUW_NUM_COUNTERS          5u

#endif
