/* ONU priority queue registers, offsets in the gep_orpt unit window */
#ifndef GEP_ORPT_H
#define GEP_ORPT_H

#define GEP_ORPT_UNIT 11u

#define GEP_ORPT_STRETCH             0x000u
#define GEP_ORPT_STRETCH_MASK        0x0000ffffu
#define GEP_ORPT_STRETCH_RESET       3748u

#define GEP_ORPT_OVERHEAD            0x004u
#define GEP_ORPT_OVERHEAD_MASK       0x000000ffu
#define GEP_ORPT_OVERHEAD_RESET      24u

#define GEP_ORPT_TAIL                0x008u
#define GEP_ORPT_TAIL_MASK           0x000000ffu
#define GEP_ORPT_TAIL_RESET          2u

#define GEP_ORPT_MPCP_BYTES          0x00cu
#define GEP_ORPT_MPCP_BYTES_MASK     0x00000fffu
#define GEP_ORPT_MPCP_BYTES_RESET    89u

#define GEP_ORPT_HOST_BYTES          0x010u
#define GEP_ORPT_HOST_BYTES_MASK     0x00000fffu
#define GEP_ORPT_HOST_BYTES_RESET    1514u

#define GEP_ORPT_MPCP_WAIT           0x014u
#define GEP_ORPT_MPCP_WAIT_MASK      0x0000001fu
#define GEP_ORPT_MPCP_WAIT_RESET     16u

/* Queue-set thresholds in bytes, set 0 to 3 */
#define GEP_ORPT_THRESHOLD(set)      (0x020u + 4u * (set))
#define GEP_ORPT_THRESHOLD_MASK      0x0000ffffu

/* Per-queue status, queue 0 (highest priority) to 7 */
#define GEP_ORPT_QUEUE(queue)        (0x040u + 4u * (queue))
#define GEP_ORPT_QUEUE_FRAMES_MASK   0x000000ffu
#define GEP_ORPT_QUEUE_WORDS_SHIFT   16u
#define GEP_ORPT_QUEUE_WORDS_MASK    0x07ff0000u

#define GEP_ORPT_STATUS              0x060u
#define GEP_ORPT_STATUS_BUSY_MASK    0x000000ffu
#define GEP_ORPT_STATUS_GRANT_OPEN   (1u << 8)

#endif
