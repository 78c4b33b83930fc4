/* Downstream encryption registers and tables, offsets in the gep_crypt unit window */
#ifndef GEP_CRYPT_H
#define GEP_CRYPT_H

#define GEP_CRYPT_UNIT 12u

/* OLT registers */
#define GEP_CRYPT_STATUS                0x000u
#define GEP_CRYPT_STATUS_INIT_DONE      0x00000001u
#define GEP_CRYPT_STATUS_ENABLED_SHIFT  16u
#define GEP_CRYPT_STATUS_ENABLED_MASK   0x03ff0000u

#define GEP_CRYPT_LIFETIME              0x004u
#define GEP_CRYPT_LIFETIME_RESET        0x80000000u
#define GEP_CRYPT_LIFETIME_MAX          0x80000000u

#define GEP_CRYPT_CMD                   0x008u
#define GEP_CRYPT_CMD_QUEUE_MASK        0x000003ffu
#define GEP_CRYPT_CMD_QUEUE_SHIFT       0u
#define GEP_CRYPT_CMD_OP_MASK           0x00030000u
#define GEP_CRYPT_CMD_OP_SHIFT          16u
#define GEP_CRYPT_CMD_SLOT              0x00100000u
#define GEP_CRYPT_OP_DISABLE            0u
#define GEP_CRYPT_OP_ENABLE             1u
#define GEP_CRYPT_OP_SWITCH             2u

#define GEP_CRYPT_EXPIRED               0x00Cu
#define GEP_CRYPT_EXPIRED_VALID         0x80000000u
#define GEP_CRYPT_EXPIRED_QUEUE_MASK    0x000003ffu

#define GEP_CRYPT_EXP_LOST              0x010u
#define GEP_CRYPT_EXP_LOST_MASK         0x000000ffu

/* OLT tables; the broadcast queue's index is the LLID count (HOST_BUILD) */
#define GEP_CRYPT_TBL_KEY               0u
#define GEP_CRYPT_TBL_KEY_STATE         1u
#define GEP_CRYPT_KEY_INDEX(queue, slot) (2u * (unsigned)(queue) + (unsigned)(slot))

/* Key entry: bits 127:0, key byte 0 in bits 127:120, write only */
#define GEP_CRYPT_KEY_BYTES             16u

/* Key state entry, read only */
#define GEP_CRYPT_KS_ACTIVATION_LSB     0u
#define GEP_CRYPT_KS_ACTIVATION_WIDTH   32u
#define GEP_CRYPT_KS_ENABLE_LSB         32u
#define GEP_CRYPT_KS_ACTIVE_LSB         33u
#define GEP_CRYPT_KS_EXPIRED_LSB        34u
#define GEP_CRYPT_KS_LOADED0_LSB        35u
#define GEP_CRYPT_KS_LOADED1_LSB        36u

/* ONU registers */
#define GEP_CRYPT_ONU_CTRL              0x004u
#define GEP_CRYPT_ONU_CTRL_DECRYPT      0x00000001u
#define GEP_CRYPT_ONU_CTRL_UKEY0        0x00000002u
#define GEP_CRYPT_ONU_CTRL_UKEY1        0x00000004u
#define GEP_CRYPT_ONU_CTRL_BKEY0        0x00000008u
#define GEP_CRYPT_ONU_CTRL_BKEY1        0x00000010u

#define GEP_CRYPT_ONU_LAST              0x008u
#define GEP_CRYPT_ONU_LAST_UINDEX       0x00000001u
#define GEP_CRYPT_ONU_LAST_USEEN        0x00000002u
#define GEP_CRYPT_ONU_LAST_BINDEX       0x00000100u
#define GEP_CRYPT_ONU_LAST_BSEEN        0x00000200u

/* Key register k holds bytes 4k to 4k + 3, byte 4k in bits 31:24 */
#define GEP_CRYPT_UKEY0(k)              (0x010u + 4u * (unsigned)(k))
#define GEP_CRYPT_UKEY1(k)              (0x020u + 4u * (unsigned)(k))
#define GEP_CRYPT_BKEY0(k)              (0x030u + 4u * (unsigned)(k))
#define GEP_CRYPT_BKEY1(k)              (0x040u + 4u * (unsigned)(k))

/* Preamble bytes 4 and 5: code in byte 5 bits 7:6, IV time bits 13:0 */
#define GEP_CRYPT_CODE_RESERVED         0u
#define GEP_CRYPT_CODE_CLEAR            1u
#define GEP_CRYPT_CODE_KEY0             2u
#define GEP_CRYPT_CODE_KEY1             3u

/* Counters and interrupt */
#define GEP_CNT_CRYPT_BLANKED           27u
#define GEP_CNT_CRYPT_DISCARD           21u
#define GEP_IRQ_CRYPT                   (1u << 16)

#endif
