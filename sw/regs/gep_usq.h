/* Upstream buffer and ONU egress registers, offsets in the gep_usq unit window */
#ifndef GEP_USQ_H
#define GEP_USQ_H

#define GEP_USQ_UNIT 9u

#define GEP_USQ_ADMIT             0x000u
#define GEP_USQ_ADMIT_OLT_MASK    0x00001fffu
#define GEP_USQ_ADMIT_OLT_RESET   252u
#define GEP_USQ_ADMIT_ONU_MASK    0x0000000fu
#define GEP_USQ_ADMIT_ONU_RESET   4u

#define GEP_USQ_LEVEL             0x004u
#define GEP_USQ_LEVEL_OLT_MASK    0x00003fffu
#define GEP_USQ_LEVEL_ONU_MASK    0x0000000fu

#define GEP_USQ_FRAMES            0x008u
#define GEP_USQ_FRAMES_MASK       0x00001fffu

#define GEP_USQ_STATUS            0x00cu
#define GEP_USQ_STATUS_NULL       (1u << 0)
#define GEP_USQ_STATUS_RECEIVING  (1u << 1)
#define GEP_USQ_STATUS_DROPPING   (1u << 2)

#endif
