/* Downstream scheduler registers and tables, offsets in the gep_dss unit window */
#ifndef GEP_DSS_H
#define GEP_DSS_H

#define GEP_DSS_UNIT 4u

#define GEP_DSS_STATUS                0x000u
#define GEP_DSS_STATUS_INIT_DONE      0x00000001u
#define GEP_DSS_STATUS_BUSY           0x00000002u
#define GEP_DSS_STATUS_LISTED         0x00000004u

#define GEP_DSS_CAL_SHIFT             0x004u
#define GEP_DSS_CAL_SHIFT_MASK        0x0000000fu
#define GEP_DSS_CAL_SHIFT_RESET       6u

#define GEP_DSS_SWEEP_INTERVAL        0x008u
#define GEP_DSS_SWEEP_INTERVAL_RESET  1000000u

/* Tables, indexed by LLID, 0x7fff for the broadcast queue */
#define GEP_DSS_TBL_SHAPING           0u
#define GEP_DSS_TBL_SERVICE           1u
#define GEP_DSS_TBL_LINKS             2u

/* Shaping entry */
#define GEP_DSS_SHP_QUANTUM_LSB       0u
#define GEP_DSS_SHP_QUANTUM_WIDTH     16u
#define GEP_DSS_SHP_RATE_LSB          16u
#define GEP_DSS_SHP_RATE_WIDTH        16u
#define GEP_DSS_SHP_INV_RATE_LSB      32u
#define GEP_DSS_SHP_INV_RATE_WIDTH    16u
#define GEP_DSS_SHP_BUCKET_LSB        48u
#define GEP_DSS_SHP_BUCKET_WIDTH      20u
#define GEP_DSS_RATE_FRAC_BITS        10u
#define GEP_DSS_INV_RATE_FRAC_BITS    8u

/* Service entry */
#define GEP_DSS_SVC_DEFICIT_LSB       0u
#define GEP_DSS_SVC_DEFICIT_WIDTH     24u
#define GEP_DSS_SVC_TOKENS_LSB        24u
#define GEP_DSS_SVC_TOKENS_WIDTH      32u
#define GEP_DSS_SVC_LAST_LSB          56u
#define GEP_DSS_SVC_LAST_WIDTH        32u

/* Links entry */
#define GEP_DSS_LNK_NEXT_LSB          0u
#define GEP_DSS_LNK_NEXT_WIDTH        10u
#define GEP_DSS_LNK_LISTED_LSB        10u
#define GEP_DSS_LNK_OWES_LSB          11u

#endif
