/* Upstream timeline registers */

#ifndef GEP_USCHED_H
#define GEP_USCHED_H

#define GEP_USCHED_UNIT 7u

/* Register byte offsets in the unit window */
#define GEP_USCHED_LEAD_TQ        0x00u
#define GEP_USCHED_SYNC_TQ        0x04u
#define GEP_USCHED_MAX_RTT_TQ     0x08u
#define GEP_USCHED_ONU_PROC_TQ    0x0Cu
#define GEP_USCHED_GATE_TQ        0x10u
#define GEP_USCHED_BURST_LEAD_CYC 0x14u
#define GEP_USCHED_DISC_LASER     0x18u
#define GEP_USCHED_NEXT_FREE      0x1Cu
#define GEP_USCHED_RING           0x20u

/* DISC_LASER and RING fields */
#define GEP_USCHED_DISC_LASER_ON_LSB  0u
#define GEP_USCHED_DISC_LASER_OFF_LSB 16u
#define GEP_USCHED_RING_TAIL_LSB      0u
#define GEP_USCHED_RING_HEAD_LSB      8u

/* Reset values */
#define GEP_USCHED_LEAD_RESET       216u
#define GEP_USCHED_SYNC_RESET       32u
#define GEP_USCHED_MAX_RTT_RESET    12500u
#define GEP_USCHED_ONU_PROC_RESET   64u
#define GEP_USCHED_GATE_RESET       5u
#define GEP_USCHED_BURST_LEAD_RESET 36u
#define GEP_USCHED_DISC_LASER_RESET 0x00200020u

/* Link-timing table */
#define GEP_USCHED_TBL_LINK_TIMING 0u
#define GEP_USCHED_LT_RTT_LSB       0u
#define GEP_USCHED_LT_LASER_ON_LSB  16u
#define GEP_USCHED_LT_LASER_OFF_LSB 32u

#endif
