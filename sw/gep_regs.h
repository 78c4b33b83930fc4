/* groton-epon register map */
#ifndef GEP_REGS_H
#define GEP_REGS_H

/* Unit windows: APB address bits 15:12 select the unit */
#define GEP_UNIT_SHIFT       12u
#define GEP_UNIT_BASE(unit)  ((unsigned)(unit) << GEP_UNIT_SHIFT)

#define GEP_UNIT_ID_HOST     0u
#define GEP_UNIT_ID_RS       1u
#define GEP_UNIT_ID_MAC      2u
#define GEP_UNIT_ID_DSQ      3u
#define GEP_UNIT_ID_DSS      4u
#define GEP_UNIT_ID_MPCP     5u
#define GEP_UNIT_ID_DBA      6u
#define GEP_UNIT_ID_USCHED   7u
#define GEP_UNIT_ID_USMON    8u
#define GEP_UNIT_ID_USQ      9u
#define GEP_UNIT_ID_OGATE    10u
#define GEP_UNIT_ID_ORPT     11u
#define GEP_UNIT_ID_CRYPT    12u

#define GEP_HOST_BASE        GEP_UNIT_BASE(GEP_UNIT_ID_HOST)
#define GEP_RS_BASE          GEP_UNIT_BASE(GEP_UNIT_ID_RS)
#define GEP_MAC_BASE         GEP_UNIT_BASE(GEP_UNIT_ID_MAC)
#define GEP_DSQ_BASE         GEP_UNIT_BASE(GEP_UNIT_ID_DSQ)
#define GEP_DSS_BASE         GEP_UNIT_BASE(GEP_UNIT_ID_DSS)
#define GEP_MPCP_BASE        GEP_UNIT_BASE(GEP_UNIT_ID_MPCP)
#define GEP_DBA_BASE         GEP_UNIT_BASE(GEP_UNIT_ID_DBA)
#define GEP_USCHED_BASE      GEP_UNIT_BASE(GEP_UNIT_ID_USCHED)
#define GEP_USMON_BASE       GEP_UNIT_BASE(GEP_UNIT_ID_USMON)
#define GEP_USQ_BASE         GEP_UNIT_BASE(GEP_UNIT_ID_USQ)
#define GEP_OGATE_BASE       GEP_UNIT_BASE(GEP_UNIT_ID_OGATE)
#define GEP_ORPT_BASE        GEP_UNIT_BASE(GEP_UNIT_ID_ORPT)
#define GEP_CRYPT_BASE       GEP_UNIT_BASE(GEP_UNIT_ID_CRYPT)

/* Interrupt bits of IRQ_STATUS and IRQ_ENABLE */
#define GEP_IRQ_REGISTERED   (1u << 0)
#define GEP_IRQ_DEREGISTERED (1u << 1)
#define GEP_IRQ_DRIFT        (1u << 2)
#define GEP_IRQ_CNT_WRAP     (1u << 3)
#define GEP_IRQ_RXQ_READY    (1u << 4)
#define GEP_IRQ_TXQ_DONE     (1u << 5)
#define GEP_IRQ_MDIO_DONE    (1u << 6)
#define GEP_IRQ_GATE_LATE    (1u << 7)
#define GEP_IRQ_REG_DROP     (1u << 8)
#define GEP_IRQ_BURST_MISS   (1u << 9)
#define GEP_IRQ_MAC_ERROR    (1u << 10)
/* Bit 11 is not used and reads 0 */
#define GEP_IRQ_CNT_OVF_LOST (1u << 12)
#define GEP_IRQ_RXQ_DROP     (1u << 13)
#define GEP_IRQ_TBL_DONE     (1u << 14)
#define GEP_IRQ_CNT_EVT_LOST (1u << 15)
/* GEP_IRQ_CRYPT, bit 16, is in regs/gep_crypt.h */

/* Counter ids, one counter word per id in every row */
#define GEP_CNT_RS_SLD_DISCARD     0u
#define GEP_CNT_RS_CRC8_DISCARD    1u
#define GEP_CNT_RS_LLID_DISCARD    2u
#define GEP_CNT_MAC_RX_FCS_ERR     3u
#define GEP_CNT_MAC_RX_RUNT        4u
#define GEP_CNT_MAC_RX_OVERSIZE    5u
#define GEP_CNT_MAC_TX_UNDERRUN    6u
#define GEP_CNT_MAC_TX_DATA        7u
#define GEP_CNT_MAC_RX_DATA        8u
#define GEP_CNT_DSQ_DROP           9u
#define GEP_CNT_DSQ_FLUSH          10u
#define GEP_CNT_DSQ_RESET_DISCARD  11u
#define GEP_CNT_USQ_DROP           12u
#define GEP_CNT_USQ_DELIVERED      13u
#define GEP_CNT_MPCP_BAD_OPCODE    14u
#define GEP_CNT_MPCP_STALE         15u
#define GEP_CNT_MPCP_REG_DROP      16u
#define GEP_CNT_MPCP_DRIFT         17u
#define GEP_CNT_MPCP_TIMEOUT       18u
#define GEP_CNT_MPCP_RX            19u
#define GEP_CNT_MPCP_TX            20u
#define GEP_CNT_DSS_GATE_LATE      21u
#define GEP_CNT_USMON_EARLY        22u
#define GEP_CNT_USMON_LATE         23u
#define GEP_CNT_USMON_MISSING      24u
#define GEP_CNT_USMON_FOREIGN      25u
#define GEP_CNT_HOST_RXQ_DROP      26u
#define GEP_CNT_ORPT_DROP          27u
#define GEP_CNT_ONU_EGRESS_DROP    28u
#define GEP_CNT_MPCP_DEREG         29u
#define GEP_CNT_MPCP_REG           30u
#define GEP_CNT_OGATE_GRANT_DROP   31u
#define GEP_CNT_IDS                32u

/* Global-row counter ids, counted in the global row whatever the LLID */
#define GEP_CNT_RS_RX_CUT          32u
#define GEP_CNT_RS_FALSE_CARRIER   33u
#define GEP_CNT_MPCP_RATE_DROP     34u
#define GEP_CNT_GLOBAL_IDS         64u
/* GEP_CNT_CRYPT_BLANKED (OLT) and GEP_CNT_CRYPT_DISCARD (ONU) share ids 27
 * and 21 with units the same build does not contain, see regs/gep_crypt.h */

/*
 * Counter table: unit 0, table 0. Row r holds the counters of LLID r, and
 * the row numbered by the build's LLID count (HOST_BUILD) is the global row.
 * A counter word is read into TBL_DATA0 (bits 31:0) and TBL_DATA1 (63:32).
 */
#define GEP_CNT_INDEX(row, id)     ((unsigned)(row) * GEP_CNT_IDS + (unsigned)(id))
#define GEP_CNT_GLOBAL_INDEX(llids, id) GEP_CNT_INDEX((llids), (id))
#define GEP_CNT_INDEX_LIMIT(llids) \
  ((unsigned)(llids) * GEP_CNT_IDS + GEP_CNT_GLOBAL_IDS)
#define GEP_CNT_EVENTS_BITS        24u
#define GEP_CNT_BYTES_BITS         40u
#define GEP_CNT_EVENTS(word)       ((unsigned)((word) & 0xffffffull))
#define GEP_CNT_BYTES(word)        ((unsigned long long)(word) >> GEP_CNT_EVENTS_BITS)

/*
 * Dual-rate upstream registers, byte offsets in the unit windows. Units 6
 * and 7 exist in the OLT build only, and in the ONU build the offsets of
 * RS_BURST_GAP_1G, RS_RX_PATH and SYNC_TIME_1G answer as unknown.
 */
#define GEP_RS_BURST_GAP_1G           0x008u
#define GEP_RS_BURST_GAP_1G_MASK      0x0000ffffu
#define GEP_RS_BURST_GAP_1G_RESET     32u
#define GEP_RS_RX_PATH                0x00Cu
#define GEP_RS_RX_PATH_1G             (1u << 0)
#define GEP_RS_RX_PATH_GMII_RESET     (1u << 1)

#define GEP_MPCP_DISC_INFO_MASK       0x0000ffffu
#define GEP_MPCP_DISC_INFO_OLT_RESET  0x0003u
#define GEP_MPCP_DISC_INFO_ONU_RESET  0x0022u
#define GEP_MPCP_SYNC_TIME_1G         0x44u
#define GEP_MPCP_SYNC_TIME_1G_MASK    0x0000ffffu
#define GEP_MPCP_SYNC_TIME_1G_RESET   53u

#define GEP_DBA_DISC_RATES            0x024u
#define GEP_DBA_DISC_RATE_10G         (1u << 0)
#define GEP_DBA_DISC_RATE_1G          (1u << 1)
#define GEP_DBA_DISC_RATES_RESET      0x1u
#define GEP_DBA_DISC_LEN_1G_TQ        0x028u
#define GEP_DBA_DISC_LEN_1G_RESET     1024u
#define GEP_DBA_REPORT_1G_TQ          0x02Cu
#define GEP_DBA_REPORT_1G_RESET       52u
#define GEP_DBA_MAX_FRAME_1G_TQ       0x030u
#define GEP_DBA_MAX_FRAME_1G_RESET    825u
#define GEP_DBA_1G_TQ_MASK            0x0000ffffu

#define GEP_USCHED_SYNC_1G_TQ         0x24u
#define GEP_USCHED_SYNC_1G_RESET      53u
#define GEP_USCHED_BURST_LEAD_1G_CYC  0x28u
#define GEP_USCHED_BURST_LEAD_1G_RESET 36u
#define GEP_USCHED_1G_MASK            0x0000ffffu
#define GEP_USCHED_RX_DELAY_10G       0x2Cu
#define GEP_USCHED_RX_DELAY_10G_RESET 0u
#define GEP_USCHED_RX_DELAY_1G        0x30u
#define GEP_USCHED_RX_DELAY_1G_RESET  653u
#define GEP_USCHED_RX_DELAY_MASK      0x00003fffu

#include "regs/gep_host.h"
#include "regs/gep_rs.h"
#include "regs/gep_mac.h"
#include "regs/gep_dsq.h"
#include "regs/gep_dss.h"
#include "regs/gep_mpcp.h"
#include "regs/gep_dba.h"
#include "regs/gep_usched.h"
#include "regs/gep_usmon.h"
#include "regs/gep_usq.h"
#include "regs/gep_ogate.h"
#include "regs/gep_orpt.h"
#include "regs/gep_crypt.h"

#endif
