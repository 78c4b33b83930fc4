/* Reconciliation sublayer registers, offsets in the gep_rs unit window */
#ifndef GEP_RS_H
#define GEP_RS_H

#define GEP_RS_UNIT 1u

#define GEP_RS_BURST_GAP          0x000u
#define GEP_RS_BURST_GAP_MASK     0x0000ffffu
#define GEP_RS_BURST_GAP_RESET    128u

#define GEP_RS_RX_LATENCY         0x004u
#define GEP_RS_RX_LATENCY_MASK    0x000000ffu
#define GEP_RS_RX_LATENCY_RESET   9u

#endif
