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

/* Reset values */
#define TGR_LATENCY_RESET     500u
#define TGR_WINDOW_RESET      4u
#define TGR_CAL_DELAY_RESET   100u
#define TGR_MON_PERIOD_RESET  1024u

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

#endif
