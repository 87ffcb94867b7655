/* Tangara-ROC register map */

#ifndef TGR_REGS_H
#define TGR_REGS_H

#include <stdint.h>

/* Register offsets */
#define TGR_ID             0x000u
#define TGR_STATUS         0x004u
#define TGR_LATENCY        0x008u
#define TGR_WINDOW         0x00Cu
#define TGR_CAL_DELAY      0x010u
#define TGR_CAL_TAG        0x014u
#define TGR_LANE_CTRL      0x018u
#define TGR_MON_PERIOD     0x01Cu
#define TGR_READBACK       0x020u
#define TGR_COUNTER_CLEAR  0x024u
#define TGR_FINE_CTRL      0x028u
#define TGR_GATE_START     0x02Cu
#define TGR_GATE_LENGTH    0x030u
#define TGR_LOST_HITS      0x040u
#define TGR_LATE_HITS      0x044u
#define TGR_TRIG_LOST      0x048u
#define TGR_SKIPPED        0x04Cu
#define TGR_EVENTS         0x050u
#define TGR_CORRECTED      0x054u
#define TGR_UNCORRECTABLE  0x058u
#define TGR_LEAKED         0x05Cu
#define TGR_TRUNCATED      0x060u
#define TGR_SCRUBBED       0x064u
#define TGR_GATED_HITS     0x068u

/* Identification value */
#define TGR_ID_VALUE       0x54475231u

/* STATUS bits */
#define TGR_STATUS_SYNCED     (1u << 0)
#define TGR_STATUS_FLIST_ERR  (1u << 1)
#define TGR_STATUS_PRBS       (1u << 2)
#define TGR_STATUS_RAW        (1u << 3)

/* LANE_CTRL bits */
#define TGR_LANE_CTRL_PRBS     (1u << 0)
#define TGR_LANE_CTRL_MONITOR  (1u << 1)

/* FINE_CTRL bits */
#define TGR_FINE_CTRL_SEND  (1u << 0)
#define TGR_FINE_CTRL_GATE  (1u << 1)

/* Value ranges */
#define TGR_LATENCY_MIN     16u
#define TGR_LATENCY_MAX     500u
#define TGR_WINDOW_MIN      1u
#define TGR_WINDOW_MAX      4u
#define TGR_CAL_DELAY_MIN   1u
#define TGR_CAL_DELAY_MAX   511u
#define TGR_CAL_TAG_MAX     31u
#define TGR_MON_PERIOD_MIN  32u
#define TGR_MON_PERIOD_MAX  65535u
#define TGR_GATE_START_MAX  1023u
#define TGR_GATE_LENGTH_MIN 1u
#define TGR_GATE_LENGTH_MAX 1024u

/* Reset values */
#define TGR_LATENCY_RESET     500u
#define TGR_WINDOW_RESET      4u
#define TGR_CAL_DELAY_RESET   100u
#define TGR_MON_PERIOD_RESET  1024u
#define TGR_FINE_CTRL_RESET   0u
#define TGR_GATE_START_RESET  0u
#define TGR_GATE_LENGTH_RESET 1024u

/* Fast command codes */
#define TGR_FC_NOP   0u
#define TGR_FC_TRIG  1u
#define TGR_FC_BCR   2u
#define TGR_FC_ECR   3u
#define TGR_FC_CAL   4u

/* Lane block types */
#define TGR_BT_IDLE     0x1Eu
#define TGR_BT_HEADER   0x78u
#define TGR_BT_TRAILER  0xE1u
#define TGR_BT_SERVICE  0x4Bu

/* Service frame kinds */
#define TGR_SVC_READBACK  0x01u
#define TGR_SVC_MONITOR   0x02u

/* tgr_quad address map */
#define TGR_QUAD_SELECT_SHIFT  12u
#define TGR_QUAD_INSTANCE(k)   ((uint32_t)(k) << TGR_QUAD_SELECT_SHIFT)
#define TGR_QUAD_AGG           (4u << TGR_QUAD_SELECT_SHIFT)

/* tgr_agg register offsets */
#define TGR_AGG_ID              0x000u
#define TGR_AGG_STATUS          0x004u
#define TGR_AGG_MODE            0x008u
#define TGR_AGG_AM_PERIOD       0x00Cu
#define TGR_AGG_START_LEVEL     0x010u
#define TGR_AGG_COUNTER_CLEAR   0x024u
#define TGR_AGG_FRAMES(s)       (0x040u + 4u * (uint32_t)(s))
#define TGR_AGG_PROTO_ERRORS(s) (0x050u + 4u * (uint32_t)(s))
#define TGR_AGG_ABORTS          0x060u
#define TGR_AGG_MARKER_ROUNDS   0x064u
#define TGR_AGG_SCRUBBED        0x068u

/* tgr_agg identification value */
#define TGR_AGG_ID_VALUE        0x54475241u

/* tgr_agg STATUS fields */
#define TGR_AGG_STATUS_BONDED        (1u << 0)
#define TGR_AGG_STATUS_LANES_SHIFT   1u
#define TGR_AGG_STATUS_LANES_MASK    (3u << 1)
#define TGR_AGG_STATUS_CHANGE        (1u << 3)
#define TGR_AGG_STATUS_RAW_SHIFT     4u
#define TGR_AGG_STATUS_RAW_MASK      (0xFu << 4)
#define TGR_AGG_STATUS_LANE_ON_SHIFT 8u
#define TGR_AGG_STATUS_LANE_ON_MASK  (0xFu << 8)
#define TGR_AGG_STATUS_PRBS          (1u << 12)

/* tgr_agg MODE fields */
#define TGR_AGG_MODE_BONDED       (1u << 0)
#define TGR_AGG_MODE_LANES_SHIFT  1u
#define TGR_AGG_MODE_LANES_MASK   (3u << 1)
#define TGR_AGG_MODE_PRBS         (1u << 3)

/* Lanes codes */
#define TGR_AGG_LANES_1  0u
#define TGR_AGG_LANES_2  1u
#define TGR_AGG_LANES_4  2u

/* tgr_agg value ranges and reset values */
#define TGR_AGG_AM_PERIOD_MIN      16u
#define TGR_AGG_AM_PERIOD_MAX      65535u
#define TGR_AGG_AM_PERIOD_RESET    1024u
#define TGR_AGG_START_LEVEL_MIN    1u
#define TGR_AGG_START_LEVEL_MAX    32u
#define TGR_AGG_START_LEVEL_RESET  8u

/* Block types added by tgr_agg */
#define TGR_BT_MARKER  0x2Du
#define TGR_BT_ABORT   0x55u

/* Marker pattern in P[63:32] */
#define TGR_AGG_MARKER_PATTERN  0xA6C35A93u

/* Abort reasons */
#define TGR_AGG_ABORT_PROTOCOL      1u
#define TGR_AGG_ABORT_SOURCE_RESET  2u

#endif
