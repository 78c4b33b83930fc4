/* MAC framing registers, offsets in the gep_mac unit window */
#ifndef GEP_MAC_H
#define GEP_MAC_H

#define GEP_MAC_UNIT 2u

#define GEP_MAC_MAX_FRAME              0x000u
#define GEP_MAC_MAX_FRAME_MASK         0x0000ffffu
#define GEP_MAC_MAX_FRAME_RESET        2000u

#define GEP_MAC_IPG_NUM                0x004u
#define GEP_MAC_IPG_NUM_MASK           0x0000ffffu
#define GEP_MAC_IPG_NUM_RESET          0u

#define GEP_MAC_IPG_DEN                0x008u
#define GEP_MAC_IPG_DEN_MASK           0x0000ffffu
#define GEP_MAC_IPG_DEN_RESET          1u

#define GEP_MAC_TX_TIMING              0x00Cu
#define GEP_MAC_TX_TIMING_OFFSET_MASK  0x0000ffffu
#define GEP_MAC_TX_TIMING_OFFSET_SHIFT 0u
#define GEP_MAC_TX_TIMING_PHASE_MASK   0x00070000u
#define GEP_MAC_TX_TIMING_PHASE_SHIFT  16u

#endif
