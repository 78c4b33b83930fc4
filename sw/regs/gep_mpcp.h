/* MPCP engine registers */

#ifndef GEP_MPCP_H
#define GEP_MPCP_H

#define GEP_MPCP_UNIT 5u

/* Register byte offsets in the unit window */
#define GEP_MPCP_CTRL          0x00u
#define GEP_MPCP_TIME_NOW      0x04u
#define GEP_MPCP_TIME_SET      0x08u
#define GEP_MPCP_TIME_LOAD     0x0Cu
#define GEP_MPCP_SA_HI         0x10u
#define GEP_MPCP_SA_LO         0x14u
#define GEP_MPCP_TIMEOUT       0x18u
#define GEP_MPCP_DRIFT_GUARD   0x1Cu
#define GEP_MPCP_QUARANTINE    0x20u
#define GEP_MPCP_SYNC_TIME     0x24u
#define GEP_MPCP_DISC_INFO     0x28u
#define GEP_MPCP_LASER         0x2Cu
#define GEP_MPCP_SCAN_INTERVAL 0x30u
#define GEP_MPCP_DEREG         0x34u
#define GEP_MPCP_STATUS        0x38u
#define GEP_MPCP_SEED          0x3Cu
#define GEP_MPCP_REQ_LEN       0x40u

/*
 * In the OLT build a DEREG write ends with PSLVERR and no effect while the
 * DEREG FIFO is full. Write a refused LLID again.
 */

/* CTRL fields */
#define GEP_MPCP_CTRL_DRIFT_DEREG_EN (1u << 0)
#define GEP_MPCP_CTRL_TIMEOUT_EN     (1u << 1)

/* LASER fields, TQ */
#define GEP_MPCP_LASER_ON_MASK   0x00FFu
#define GEP_MPCP_LASER_OFF_SHIFT 8u
#define GEP_MPCP_LASER_OFF_MASK  0xFF00u

/* TIME_LOAD takes the phase, 0 to 4 */
#define GEP_MPCP_TIME_LOAD_PHASE_MASK 0x7u

/* STATUS fields, OLT */
#define GEP_MPCP_STATUS_FREE_MASK     0x3FFu
#define GEP_MPCP_STATUS_PENDING_SHIFT 16u
#define GEP_MPCP_STATUS_PENDING_MASK  0xF0000u

/* STATUS fields, ONU */
#define GEP_MPCP_STATUS_REGISTERED (1u << 0)
#define GEP_MPCP_STATUS_STATE_SHIFT 1u
#define GEP_MPCP_STATUS_STATE_MASK  0x6u
#define GEP_MPCP_STATUS_LLID_SHIFT  16u
#define GEP_MPCP_STATUS_LLID_MASK   0x7FFF0000u

#define GEP_MPCP_ONU_UNREGISTERED 0u
#define GEP_MPCP_ONU_WAIT         1u
#define GEP_MPCP_ONU_ACK_PENDING  2u
#define GEP_MPCP_ONU_REGISTERED   3u

/* Reset values */
#define GEP_MPCP_CTRL_RESET          0x3u
#define GEP_MPCP_TIMEOUT_RESET       3125000u
#define GEP_MPCP_DRIFT_GUARD_RESET   16u
#define GEP_MPCP_QUARANTINE_RESET    6250000u
#define GEP_MPCP_SYNC_TIME_RESET     32u
#define GEP_MPCP_DISC_INFO_RESET     0x0020u
#define GEP_MPCP_LASER_RESET         0x0808u
#define GEP_MPCP_SCAN_INTERVAL_RESET 16u
#define GEP_MPCP_SEED_RESET          0xACE1u
#define GEP_MPCP_REQ_LEN_RESET       8u

/* Largest RTT in TQ that a received MPCPDU may measure (20 km, OLT) */
#define GEP_MPCP_RTT_LIMIT 12500u
/* Tables (OLT) */
#define GEP_MPCP_TBL_LINK      0u
#define GEP_MPCP_TBL_FREE_RING 1u

/* LINK entry fields, bit positions in the 128-bit entry */
#define GEP_MPCP_LINK_LAST_LSB     0u
#define GEP_MPCP_LINK_RTT_LSB      32u
#define GEP_MPCP_LINK_MAC_LSB      48u
#define GEP_MPCP_LINK_GEN_LSB      96u
#define GEP_MPCP_LINK_STATE_LSB    100u
#define GEP_MPCP_LINK_DBA_DONE_BIT 103u
#define GEP_MPCP_LINK_DSQ_DONE_BIT 104u

#define GEP_MPCP_LINK_FREE       0u
#define GEP_MPCP_LINK_PENDING    1u
#define GEP_MPCP_LINK_REGISTERED 2u
#define GEP_MPCP_LINK_RETIRING   3u
#define GEP_MPCP_LINK_QUARANTINE 4u

#endif
