/* ==========================================================================
 * jsn_regs.h : Jacksnipe-CC register map for software
 * ========================================================================== */

#ifndef JSN_REGS_H
#define JSN_REGS_H

/* --------------------------------------------------------------------------
 * Global registers (byte addresses from the block base)
 * -------------------------------------------------------------------------- */

#define JSN_REG_ID               0x00000u
#define JSN_REG_CONFIG           0x00004u
#define JSN_REG_CLOCK_ENABLE     0x0000Cu
#define JSN_REG_INT_STATUS       0x00010u
#define JSN_REG_INT_MASK         0x00014u
#define JSN_REG_TICK_DIV         0x00018u
#define JSN_REG_PACER_LEAD       0x0001Cu
#define JSN_REG_TOD_LO           0x00020u
#define JSN_REG_TOD_HI           0x00024u
#define JSN_REG_EVENT_LO         0x00030u
#define JSN_REG_EVENT_HI         0x00034u
#define JSN_REG_EVENT_STATUS     0x00038u
#define JSN_REG_EVENT_THRESHOLD  0x0003Cu
#define JSN_REG_REPORT_PORT      0x00040u
#define JSN_REG_GROUP_TIMEOUT    0x00044u
#define JSN_REG_PROBE_INTERVAL   0x00048u
#define JSN_REG_SWQ_STATUS0      0x00050u
#define JSN_REG_SWQ_POP0         0x00054u
#define JSN_REG_SWQ_STATUS1      0x00058u
#define JSN_REG_SWQ_POP1         0x0005Cu
#define JSN_REG_COUNT_BASE       0x00100u

#define JSN_REG_COUNT(n)         (JSN_REG_COUNT_BASE + 4u * (unsigned)(n))

#define JSN_REG_GUARD_COUNT_BASE 0x00200u

#define JSN_REG_GUARD_COUNT(n)   (JSN_REG_GUARD_COUNT_BASE + 4u * (unsigned)(n))

#define JSN_ID_VALUE             0x4A530100u

/* Reset values */
#define JSN_TICK_DIV_RESET       64u
#define JSN_PACER_LEAD_RESET     240u
#define JSN_REPORT_PORT_RESET    0x4A53u
#define JSN_PROBE_INTERVAL_RESET 1024u
#define JSN_PROBE_INTERVAL_MASK  0x00FFFFFFu
#define JSN_EVENT_THRESHOLD_RESET 1u

/* CONFIG */
#define JSN_CONFIG_STREAMS_SHIFT   0u
#define JSN_CONFIG_STREAMS_MASK    0x000000FFu
#define JSN_CONFIG_PATHS_SHIFT     8u
#define JSN_CONFIG_PATHS_MASK      0x0000FF00u
#define JSN_CONFIG_CONTEXTS_SHIFT  16u
#define JSN_CONFIG_CONTEXTS_MASK   0x00FF0000u

/* CLOCK_ENABLE, one bit per clock gate, 1 keeps the gate open */
#define JSN_GATE_INGEST          (1u << 0)
#define JSN_GATE_BUFMGR          (1u << 1)
#define JSN_GATE_DRAM_RD         (1u << 2)
#define JSN_GATE_PACER           (1u << 3)
#define JSN_GATE_PATHRATE        (1u << 4)
#define JSN_GATE_FRAMER0         (1u << 5)
#define JSN_GATE_FRAMER1         (1u << 6)
#define JSN_GATE_REPORT0         (1u << 7)
#define JSN_GATE_REPORT1         (1u << 8)
#define JSN_GATE_REPORT_FIFO     (1u << 9)
#define JSN_GATE_RETX            (1u << 10)
#define JSN_GATE_TEMPLATE        (1u << 11)
#define JSN_GATE_STATS           (1u << 12)
#define JSN_NUM_CLOCK_GATES      13u
#define JSN_CLOCK_ENABLE_MASK    0x00001FFFu

/* INT_STATUS and INT_MASK causes. Causes 0, 3 and 4 follow a level and
   ignore a write of 1, the others are cleared by writing 1. */
#define JSN_INT_EVENT_LEVEL      (1u << 0)
#define JSN_INT_EVENT_LOST       (1u << 1)
#define JSN_INT_DRAM_ERROR       (1u << 2)
#define JSN_INT_SWQ0_FRAME       (1u << 3)
#define JSN_INT_SWQ1_FRAME       (1u << 4)
#define JSN_INT_COMMIT_REFUSED   (1u << 5)
#define JSN_INT_INGEST_ERROR     (1u << 6)
#define JSN_INT_STRAY_RESPONSE   (1u << 7)
#define JSN_INT_LOSS_COUNTED     (1u << 8)
#define JSN_NUM_INT_CAUSES       9u
#define JSN_INT_MASK_ALL         0x000001FFu

/* EVENT_THRESHOLD: queue level that sets cause 0 */
#define JSN_EVENT_THRESHOLD_MIN  1u
#define JSN_EVENT_THRESHOLD_MAX  64u
#define JSN_EVENT_THRESHOLD_MASK 0x0000007Fu

/* TICK_DIV */
#define JSN_TICK_DIV_MIN         1u
#define JSN_TICK_DIV_MAX         65535u

/* EVENT_HI */
#define JSN_EVENT_HI_VALID         (1u << 31)
#define JSN_EVENT_HI_COUNT_SHIFT   19u
#define JSN_EVENT_HI_COUNT_MASK    0x7FF80000u
#define JSN_EVENT_HI_KIND_SHIFT    16u
#define JSN_EVENT_HI_KIND_MASK     0x00070000u
#define JSN_EVENT_HI_STREAM_SHIFT  0u
#define JSN_EVENT_HI_STREAM_MASK   0x0000007Fu

/* EVENT_STATUS */
#define JSN_EVENT_STATUS_OVERFLOW     (1u << 31)
#define JSN_EVENT_STATUS_LEVEL_SHIFT  0u
#define JSN_EVENT_STATUS_LEVEL_MASK   0x0000FFFFu

/* SWQ_STATUS0 and SWQ_STATUS1 */
#define JSN_SWQ_STATUS_LENGTH_SHIFT  0u
#define JSN_SWQ_STATUS_LENGTH_MASK   0x00003FFFu
#define JSN_SWQ_STATUS_ERROR         (1u << 15)
#define JSN_SWQ_STATUS_FRAMES_SHIFT  16u
#define JSN_SWQ_STATUS_FRAMES_MASK   0x00FF0000u

/* SWQ_POP0 and SWQ_POP1 */
#define JSN_SWQ_POP                  (1u << 0)

/* Event kinds */
#define JSN_EVENT_NONE           0u
#define JSN_EVENT_DROP_OLDEST    1u
#define JSN_EVENT_DROP_WRITE     2u
#define JSN_EVENT_UNRECOVERABLE  3u

/* Global counter indices */
#define JSN_COUNT_INGEST_DISABLED   0u
#define JSN_COUNT_INGEST_PROTOCOL   1u
#define JSN_COUNT_WRITE_ERROR       2u
#define JSN_COUNT_DROP_OLDEST       3u
#define JSN_COUNT_STRAY_WRITE_RESP  4u
#define JSN_COUNT_STRAY_READ_RESP   5u
#define JSN_COUNT_READ_ERROR        6u
#define JSN_COUNT_PACKETS_INGESTED  7u
#define JSN_COUNT_PACKETS_GRANTED   8u
#define JSN_COUNT_EVENTS_LOST       9u
#define JSN_COUNT_EARLY_RECLAIM     10u
#define JSN_COUNT_REPORTS_ACCEPTED_0 11u
#define JSN_COUNT_REPORTS_ACCEPTED_1 12u
#define JSN_COUNT_SW_FRAMES_0       13u
#define JSN_COUNT_SW_FRAMES_1       14u
#define JSN_COUNT_SW_DROPS_0        15u
#define JSN_COUNT_SW_DROPS_1        16u
#define JSN_COUNT_REPORT_FIFO_DROPS 17u
#define JSN_COUNT_ACK_REJECTED      18u
#define JSN_COUNT_RETX_GRANTED      19u
#define JSN_COUNT_UNRECOVERABLE     20u
#define JSN_COUNT_PROBES            21u
#define JSN_COUNT_PARITY_FRAMES     22u
#define JSN_COUNT_GROUPS_POISONED   23u
#define JSN_COUNT_COMMIT_REFUSED    24u
#define JSN_COUNT_RATE_DECREASE     25u
#define JSN_COUNT_REPORTS_REJECTED_0 26u
#define JSN_COUNT_REPORTS_REJECTED_1 27u
#define JSN_NUM_GLOBAL_COUNTS       28u

/* Port guard counter indices */
#define JSN_GUARD_RESETS            0u
#define JSN_GUARD_AW_HELD           1u
#define JSN_GUARD_AR_HELD           2u
#define JSN_GUARD_W_HELD            3u
#define JSN_GUARD_W_ZERO            4u
#define JSN_GUARD_B_DRAINED         5u
#define JSN_GUARD_R_DRAINED         6u
#define JSN_GUARD_EGRESS_HELD_0     7u
#define JSN_GUARD_EGRESS_HELD_1     8u
#define JSN_GUARD_ABORT_0           9u
#define JSN_GUARD_ABORT_1           10u
#define JSN_GUARD_INGEST_DROP       11u
#define JSN_GUARD_REPORT_DROP_0     12u
#define JSN_GUARD_REPORT_DROP_1     13u
#define JSN_NUM_GUARD_COUNTS        14u

/* --------------------------------------------------------------------------
 * Path registers
 * -------------------------------------------------------------------------- */

#define JSN_REG_PATH_BASE        0x01000u
#define JSN_PATH_BLOCK_BYTES     0x80u

#define JSN_PATH_PORT            0x00u
#define JSN_PATH_RATE            0x04u
#define JSN_PATH_DEPTH           0x08u
#define JSN_PATH_RETX_FRACTION   0x0Cu
#define JSN_PATH_FLOOR           0x10u
#define JSN_PATH_CEILING         0x14u
#define JSN_PATH_LOSS_LIMIT      0x18u
#define JSN_PATH_RTT_LIMIT       0x1Cu
#define JSN_PATH_STEP            0x20u
#define JSN_PATH_SHIFT           0x24u
#define JSN_PATH_RATE_NOW        0x28u  /* read only */
#define JSN_PATH_SRTT            0x2Cu  /* read only */

#define JSN_REG_PATH(p, offset) \
  (JSN_REG_PATH_BASE + JSN_PATH_BLOCK_BYTES * (unsigned)(p) + (offset))

#define JSN_PATH_PORT_MASK           0x00000001u
#define JSN_PATH_RETX_FRACTION_MASK  0x0000FFFFu
#define JSN_PATH_LOSS_LIMIT_MASK     0x0000FFFFu

/* SHIFT: decrease shift n (0 turns the rate law off) and RTT gain g */
#define JSN_SHIFT_N_SHIFT            0u
#define JSN_SHIFT_N_MASK             0x0000000Fu
#define JSN_SHIFT_G_SHIFT            8u
#define JSN_SHIFT_G_MASK             0x00000F00u
#define JSN_SHIFT_G_MAX              8u

/* --------------------------------------------------------------------------
 * Stream registers
 * -------------------------------------------------------------------------- */

#define JSN_REG_STREAM_BASE      0x04000u
#define JSN_STREAM_BLOCK_BYTES   0x40u

#define JSN_STREAM_CTRL          0x00u
#define JSN_STREAM_SEGMENT       0x04u
#define JSN_STREAM_RING_BASE_LO  0x08u
#define JSN_STREAM_RING_BASE_HI  0x0Cu
#define JSN_STREAM_RING_SLOTS    0x10u
#define JSN_STREAM_RING_STRIDE   0x14u
#define JSN_STREAM_RATE          0x18u
#define JSN_STREAM_RETENTION     0x1Cu
#define JSN_STREAM_MODE          0x20u
#define JSN_STREAM_MODE_PARITY   0x24u
#define JSN_STREAM_MODE_ACTIVE   0x28u
#define JSN_STREAM_PARITY_ACTIVE 0x2Cu
#define JSN_STREAM_STATUS        0x30u
#define JSN_STREAM_NEXT_SEQ      0x34u
#define JSN_STREAM_SEND_SLOT     0x38u
#define JSN_STREAM_TAIL_SLOT     0x3Cu

#define JSN_REG_STREAM(s, offset) \
  (JSN_REG_STREAM_BASE + JSN_STREAM_BLOCK_BYTES * (unsigned)(s) + (offset))

/* CTRL */
#define JSN_CTRL_ENABLE          (1u << 0)
#define JSN_CTRL_COMMIT          (1u << 1)
#define JSN_CTRL_SESSION_SHIFT   8u
#define JSN_CTRL_SESSION_MASK    0x0000FF00u

/* SEGMENT, RING_* and RETENTION */
#define JSN_SEGMENT_MIN          1u
#define JSN_SEGMENT_MAX          128u
#define JSN_SEGMENT_RESET        128u
#define JSN_RING_BASE_LO_MASK    0xFFFFFFC0u
#define JSN_RING_BASE_HI_MASK    0x000000FFu
#define JSN_RING_SLOTS_MAX       16u
#define JSN_RING_STRIDE_MIN      1u
#define JSN_RING_STRIDE_MAX      4095u
#define JSN_RING_STRIDE_RESET    129u
#define JSN_RETENTION_MASK       0x00FFFFFFu

/* MODE and MODE_ACTIVE */
#define JSN_MODE_IPV6            (1u << 0)
#define JSN_MODE_VLAN            (1u << 1)
#define JSN_MODE_TWO_PATH        (1u << 2)
#define JSN_MODE_BACKPRESSURE    (1u << 3)
#define JSN_MODE_TEMPLATE_SHIFT  8u
#define JSN_MODE_TEMPLATE_MASK   0x0000FF00u
#define JSN_MODE_PATH_A_SHIFT    16u
#define JSN_MODE_PATH_A_MASK     0x001F0000u
#define JSN_MODE_PATH_B_SHIFT    24u
#define JSN_MODE_PATH_B_MASK     0x1F000000u

/* MODE_PARITY and PARITY_ACTIVE */
#define JSN_PARITY_K_SHIFT       0u
#define JSN_PARITY_K_MASK        0x0000003Fu
#define JSN_PARITY_R_SHIFT       8u
#define JSN_PARITY_R_MASK        0x00000700u
#define JSN_PARITY_CTX_A_SHIFT   16u
#define JSN_PARITY_CTX_A_MASK    0x001F0000u
#define JSN_PARITY_CTX_B_SHIFT   24u
#define JSN_PARITY_CTX_B_MASK    0x1F000000u
#define JSN_PARITY_K_MAX         32u
#define JSN_PARITY_R_MAX         4u

/* STATUS */
#define JSN_STATUS_ENABLED       (1u << 0)

/* NEXT_SEQ is written only while the stream is disabled and its ring empty */

/* --------------------------------------------------------------------------
 * Template window (write only)
 * -------------------------------------------------------------------------- */

#define JSN_REG_TEMPLATE_BASE    0x08000u
#define JSN_TEMPLATE_BYTES       128u

#define JSN_REG_TEMPLATE(t, word) \
  (JSN_REG_TEMPLATE_BASE + JSN_TEMPLATE_BYTES * (unsigned)(t) + 4u * (unsigned)(word))

/* --------------------------------------------------------------------------
 * Software receive queue windows (read only), oldest frame of port p
 * -------------------------------------------------------------------------- */

#define JSN_REG_SWQ_BASE         0x10000u
#define JSN_SWQ_WINDOW_BYTES     0x1000u

#define JSN_REG_SWQ_DATA(p, word) \
  (JSN_REG_SWQ_BASE + JSN_SWQ_WINDOW_BYTES * (unsigned)(p) + 4u * (unsigned)(word))

/* --------------------------------------------------------------------------
 * Statistics counters (read only), 64 bits each: read the low word first,
 * which latches the high word returned by the next high-word read
 * -------------------------------------------------------------------------- */

#define JSN_REG_STAT_STREAM_BASE   0x20000u
#define JSN_STAT_STREAM_BLOCK_BYTES 0x80u
#define JSN_REG_STAT_PATH_BASE     0x24000u
#define JSN_STAT_PATH_BLOCK_BYTES  0x20u
#define JSN_REG_STAT_PORT_BASE     0x24400u
#define JSN_STAT_PORT_BLOCK_BYTES  0x20u
#define JSN_STAT_HIGH              4u

#define JSN_REG_STAT_STREAM(s, c) \
  (JSN_REG_STAT_STREAM_BASE + JSN_STAT_STREAM_BLOCK_BYTES * (unsigned)(s) + 8u * (unsigned)(c))
#define JSN_REG_STAT_PATH(p, c) \
  (JSN_REG_STAT_PATH_BASE + JSN_STAT_PATH_BLOCK_BYTES * (unsigned)(p) + 8u * (unsigned)(c))
#define JSN_REG_STAT_PORT(n, c) \
  (JSN_REG_STAT_PORT_BASE + JSN_STAT_PORT_BLOCK_BYTES * (unsigned)(n) + 8u * (unsigned)(c))

/* Stream counters */
#define JSN_STAT_PACKETS_INGESTED  0u
#define JSN_STAT_BYTES_INGESTED    1u
#define JSN_STAT_PACKETS_SENT      2u
#define JSN_STAT_RETRANSMITTED     3u
#define JSN_STAT_PARITY_FRAMES     4u
#define JSN_STAT_PROBES            5u
#define JSN_STAT_DROPS             6u
#define JSN_STAT_UNRECOVERABLE     7u
#define JSN_STAT_EARLY_RECLAIMS    8u
#define JSN_STAT_PROTOCOL_ERRORS   9u
#define JSN_NUM_STREAM_STATS       10u

/* Path counters */
#define JSN_STAT_PATH_FRAMES          0u
#define JSN_STAT_PATH_BYTES           1u
#define JSN_STAT_PATH_RATE_DECREASES  2u
#define JSN_NUM_PATH_STATS            3u

/* Egress port counters */
#define JSN_STAT_PORT_FRAMES       0u
#define JSN_STAT_PORT_BYTES        1u
#define JSN_STAT_PORT_ABORTS       2u
#define JSN_NUM_PORT_STATS         3u

#endif /* JSN_REGS_H */
