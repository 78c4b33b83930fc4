/* Host registers, offsets in the gep_host unit window */
#ifndef GEP_HOST_H
#define GEP_HOST_H

#define GEP_HOST_UNIT 0u

/* Identification, answered even while the core is in reset */
#define GEP_HOST_ID                   0x000u
#define GEP_HOST_ID_VALUE             0x47450100u
#define GEP_HOST_BUILD                0x004u
#define GEP_HOST_BUILD_ONU            0x00000001u
#define GEP_HOST_BUILD_LLIDS_SHIFT    16u
#define GEP_HOST_BUILD_LLIDS_MASK     0xffff0000u
#define GEP_HOST_READY                0x008u
#define GEP_HOST_READY_CORE           0x00000001u

/* Interrupts, bits as GEP_IRQ_* */
#define GEP_HOST_IRQ_STATUS           0x010u
#define GEP_HOST_IRQ_ENABLE           0x014u
#define GEP_HOST_IRQ_MASK             0x0001ffffu

/* Indirect table access */
#define GEP_HOST_TBL_CTRL             0x020u
#define GEP_HOST_TBL_CTRL_UNIT_MASK   0x0000000fu
#define GEP_HOST_TBL_CTRL_TABLE_SHIFT 8u
#define GEP_HOST_TBL_CTRL_TABLE_MASK  0x00000f00u
#define GEP_HOST_TBL_CTRL_WRITE       0x00010000u
#define GEP_HOST_TBL_CTRL_GO          0x80000000u
#define GEP_HOST_TBL_INDEX            0x024u
#define GEP_HOST_TBL_STATUS           0x028u
#define GEP_HOST_TBL_STATUS_BUSY      0x00000001u
#define GEP_HOST_TBL_STATUS_ERROR     0x00000002u
#define GEP_HOST_TBL_DATA(word)       (0x030u + 4u * (word))
#define GEP_HOST_TBL_COUNTERS         0u

/* Counter overflow FIFO */
#define GEP_HOST_CNT_OVF              0x040u
#define GEP_HOST_CNT_OVF_VALID        0x80000000u
#define GEP_HOST_CNT_OVF_BYTES        0x02000000u
#define GEP_HOST_CNT_OVF_EVENTS       0x01000000u
#define GEP_HOST_CNT_OVF_ID_SHIFT     16u
#define GEP_HOST_CNT_OVF_ID_MASK      0x003f0000u
#define GEP_HOST_CNT_OVF_LLID_MASK    0x0000ffffu
#define GEP_HOST_CNT_OVF_LEVEL        0x044u
#define GEP_HOST_CNT_OVF_DEPTH        16u

/* Events dropped at a full unit FIFO, cleared by the read */
#define GEP_HOST_CNT_LOST             0x04Cu
#define GEP_HOST_CNT_LOST_COUNT_MASK  0x0000ffffu
#define GEP_HOST_CNT_LOST_UNITS_SHIFT 16u
#define GEP_HOST_CNT_LOST_UNITS_MASK  0x1fff0000u

/* Receive queue */
#define GEP_HOST_RXQ_INFO             0x050u
#define GEP_HOST_RXQ_INFO_READY       0x80000000u
#define GEP_HOST_RXQ_INFO_LLID_SHIFT  16u
#define GEP_HOST_RXQ_INFO_LLID_MASK   0x7fff0000u
#define GEP_HOST_RXQ_INFO_LENGTH_MASK 0x00000fffu
#define GEP_HOST_RXQ_DATA             0x054u
#define GEP_HOST_RXQ_CTRL             0x058u
#define GEP_HOST_RXQ_CTRL_DISCARD     0x00000001u
#define GEP_HOST_RXQ_LEVEL            0x05cu
#define GEP_HOST_RXQ_LEVEL_WORDS_MASK 0x000007ffu
#define GEP_HOST_RXQ_LEVEL_FRAMES_SHIFT 16u
#define GEP_HOST_RXQ_LEVEL_FRAMES_MASK  0x001f0000u

/* Transmit queue */
#define GEP_HOST_TXQ_DATA             0x060u
#define GEP_HOST_TXQ_SEND             0x064u
#define GEP_HOST_TXQ_SEND_LLID_SHIFT  16u
#define GEP_HOST_TXQ_SEND_LENGTH_MASK 0x00000fffu
#define GEP_HOST_TXQ_STATUS           0x068u
#define GEP_HOST_TXQ_STATUS_FREE_MASK 0x000007ffu
#define GEP_HOST_TXQ_STATUS_OPEN_SHIFT 16u
#define GEP_HOST_TXQ_STATUS_OPEN_MASK 0x0fff0000u
#define GEP_HOST_TXQ_MIN_BYTES        14u
#define GEP_HOST_TXQ_MAX_BYTES        2000u
#define GEP_HOST_QUEUE_WORDS          1024u
#define GEP_HOST_QUEUE_FRAMES         16u

/* MDIO master */
#define GEP_HOST_MDIO_CTRL            0x070u
#define GEP_HOST_MDIO_CTRL_DEVAD_MASK 0x0000001fu
#define GEP_HOST_MDIO_CTRL_PRTAD_SHIFT 8u
#define GEP_HOST_MDIO_CTRL_PRTAD_MASK 0x00001f00u
#define GEP_HOST_MDIO_CTRL_OP_SHIFT   16u
#define GEP_HOST_MDIO_CTRL_OP_MASK    0x00030000u
#define GEP_HOST_MDIO_CTRL_GO         0x80000000u
#define GEP_HOST_MDIO_OP_ADDRESS      0u
#define GEP_HOST_MDIO_OP_WRITE        1u
#define GEP_HOST_MDIO_OP_READ_INC     2u
#define GEP_HOST_MDIO_OP_READ         3u
#define GEP_HOST_MDIO_DATA            0x074u
#define GEP_HOST_MDIO_RDATA           0x078u
#define GEP_HOST_MDIO_STATUS          0x07cu
#define GEP_HOST_MDIO_STATUS_BUSY     0x00000001u
#define GEP_HOST_MDIO_DIV             0x080u
#define GEP_HOST_MDIO_DIV_MASK        0x00000fffu
#define GEP_HOST_MDIO_DIV_MIN         125u
#define GEP_HOST_MDIO_DIV_RESET       125u

#endif
