/* Burst monitor registers */

#ifndef GEP_USMON_H
#define GEP_USMON_H

#define GEP_USMON_UNIT 8u

/* Register byte offsets in the unit window */
#define GEP_USMON_TOL_TQ          0x00u
#define GEP_USMON_CLOSE_MARGIN_TQ 0x04u
#define GEP_USMON_MISS_LIMIT      0x08u
#define GEP_USMON_STATUS          0x0Cu

/* STATUS fields */
#define GEP_USMON_STATUS_HEAD_MASK 0xFFu
#define GEP_USMON_STATUS_INIT_DONE (1u << 31)

/* Reset values */
#define GEP_USMON_TOL_RESET          8u
#define GEP_USMON_CLOSE_MARGIN_RESET 16u
#define GEP_USMON_MISS_LIMIT_RESET   8u

/* Miss table */
#define GEP_USMON_TBL_MISS         0u
#define GEP_USMON_MISS_COUNT_MASK  0xFFu
#define GEP_USMON_MISS_GEN_LSB     8u
#define GEP_USMON_MISS_REGISTERED  (1u << 12)

#endif
