/* Downstream shared buffer registers and tables, offsets in the gep_dsq unit window */
#ifndef GEP_DSQ_H
#define GEP_DSQ_H

#define GEP_DSQ_UNIT 3u

#define GEP_DSQ_STATUS              0x000u
#define GEP_DSQ_STATUS_INIT_DONE    0x00000001u
#define GEP_DSQ_STATUS_FREE_SHIFT   16u
#define GEP_DSQ_STATUS_FREE_MASK    0x07ff0000u

#define GEP_DSQ_BCAST_DROP          0x004u
#define GEP_DSQ_BCAST_DROP_RESET    1024u
#define GEP_DSQ_BCAST_XOFF          0x008u
#define GEP_DSQ_BCAST_XOFF_RESET    2047u
#define GEP_DSQ_BCAST_XON           0x00cu
#define GEP_DSQ_BCAST_XON_RESET     0u
#define GEP_DSQ_THR_MASK            0x000007ffu

#define GEP_DSQ_BCAST_STATE         0x010u
#define GEP_DSQ_BCAST_FRAMES_MASK   0x0000ffffu
#define GEP_DSQ_BCAST_CELLS_SHIFT   16u
#define GEP_DSQ_BCAST_CELLS_MASK    0x07ff0000u
#define GEP_DSQ_BCAST_XOFF_BIT      0x80000000u

/* Tables */
#define GEP_DSQ_TBL_QUEUE           0u
#define GEP_DSQ_TBL_THRESH          1u

/* Threshold entry, in cells */
#define GEP_DSQ_THR_DROP_LSB        0u
#define GEP_DSQ_THR_XOFF_LSB        16u
#define GEP_DSQ_THR_XON_LSB         32u
#define GEP_DSQ_THR_WIDTH           11u

/* Queue entry */
#define GEP_DSQ_Q_OPEN_LSB          0u
#define GEP_DSQ_Q_WRITING_LSB       1u
#define GEP_DSQ_Q_XOFF_LSB          2u
#define GEP_DSQ_Q_HAS_CELL_LSB      3u
#define GEP_DSQ_Q_HEAD_CELL_LSB     4u
#define GEP_DSQ_Q_HEAD_CELL_WIDTH   10u
#define GEP_DSQ_Q_HEAD_OFF_LSB      14u
#define GEP_DSQ_Q_HEAD_OFF_WIDTH    6u
#define GEP_DSQ_Q_TAIL_CELL_LSB     20u
#define GEP_DSQ_Q_TAIL_CELL_WIDTH   10u
#define GEP_DSQ_Q_TAIL_OFF_LSB      30u
#define GEP_DSQ_Q_TAIL_OFF_WIDTH    6u
#define GEP_DSQ_Q_FRAMES_LSB        36u
#define GEP_DSQ_Q_FRAMES_WIDTH      16u
#define GEP_DSQ_Q_CELLS_LSB         52u
#define GEP_DSQ_Q_CELLS_WIDTH       11u
#define GEP_DSQ_Q_BYTES_LSB         63u
#define GEP_DSQ_Q_BYTES_WIDTH       18u

#define GEP_DSQ_CELLS               1024u
#define GEP_DSQ_CELL_BYTES          256u

#endif
