/* ONU grant execution and laser registers, offsets in the gep_ogate unit window */
#ifndef GEP_OGATE_H
#define GEP_OGATE_H

#define GEP_OGATE_UNIT 10u

#define GEP_OGATE_CTRL                 0x000u
#define GEP_OGATE_CTRL_DRIFT_DEREG_EN  (1u << 0)
#define GEP_OGATE_CTRL_DETECT_EN       (1u << 1)
#define GEP_OGATE_CTRL_LASER_FORCE     (1u << 2)
#define GEP_OGATE_CTRL_RESET           0x3u

#define GEP_OGATE_GUARD                0x004u
#define GEP_OGATE_GUARD_MASK           0x0000ffffu
#define GEP_OGATE_GUARD_RESET          8u

#define GEP_OGATE_LASER_ON             0x008u
#define GEP_OGATE_LASER_ON_MASK        0x0000ffffu
#define GEP_OGATE_LASER_ON_RESET       16u

#define GEP_OGATE_LASER_OFF            0x00cu
#define GEP_OGATE_LASER_OFF_MASK       0x0000ffffu
#define GEP_OGATE_LASER_OFF_RESET      16u

#define GEP_OGATE_SYNC                 0x010u
#define GEP_OGATE_SYNC_MASK            0x0000ffffu
#define GEP_OGATE_SYNC_RESET           0u

#define GEP_OGATE_DELAY                0x014u
#define GEP_OGATE_DELAY_MASK           0x000000ffu
#define GEP_OGATE_DELAY_MAX            160u
#define GEP_OGATE_DELAY_RESET          80u

#define GEP_OGATE_TX_LEAD              0x018u
#define GEP_OGATE_TX_LEAD_MASK         0x000000ffu
#define GEP_OGATE_TX_LEAD_RESET        2u

#define GEP_OGATE_IDLE_RUN             0x01cu
#define GEP_OGATE_IDLE_RUN_MASK        0x000000ffu
#define GEP_OGATE_IDLE_RUN_RESET       8u

#define GEP_OGATE_STATUS               0x020u
#define GEP_OGATE_STATUS_GRANTS_MASK   0x00000007u
#define GEP_OGATE_STATUS_LASER         (1u << 8)

#define GEP_OGATE_DRIFT                0x024u

#endif
