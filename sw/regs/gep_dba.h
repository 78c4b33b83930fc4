/* Allocator registers */

#ifndef GEP_DBA_H
#define GEP_DBA_H

#define GEP_DBA_UNIT 6u

/* Register byte offsets in the unit window */
#define GEP_DBA_CTRL           0x00u
#define GEP_DBA_DISC_PERIOD_TQ 0x04u
#define GEP_DBA_DISC_LEN_TQ    0x08u
#define GEP_DBA_REPORT_TQ      0x0Cu
#define GEP_DBA_MAX_FRAME_TQ   0x10u
#define GEP_DBA_AHEAD_LIMIT_TQ 0x14u
#define GEP_DBA_CYCLE_TQ       0x18u
#define GEP_DBA_EXCESS_TQ      0x1Cu
#define GEP_DBA_STATUS         0x20u

/* CTRL fields */
#define GEP_DBA_CTRL_POLL_EN (1u << 0)
#define GEP_DBA_CTRL_DISC_EN (1u << 1)

/* STATUS fields */
#define GEP_DBA_STATUS_LIST_LEN_MASK 0x3FFu
#define GEP_DBA_STATUS_INIT_DONE     (1u << 31)

/* Reset values */
#define GEP_DBA_CTRL_RESET           0x1u
#define GEP_DBA_DISC_PERIOD_RESET    62500u
#define GEP_DBA_DISC_LEN_RESET       1024u
#define GEP_DBA_REPORT_RESET         10u
#define GEP_DBA_MAX_FRAME_RESET      88u
#define GEP_DBA_AHEAD_LIMIT_RESET    13335u
#define GEP_DBA_CYCLE_RESET          15625u
#define GEP_DBA_EXCESS_RESET         15625u

/* Tables */
#define GEP_DBA_TBL_ALLOWANCE 0u
#define GEP_DBA_TBL_SERVICE   1u
#define GEP_DBA_TBL_REPORT    2u

/* Allowance entry, bit positions in the 128-bit table word */
#define GEP_DBA_ALW_CRATE_LSB     0u
#define GEP_DBA_ALW_PRATE_LSB     16u
#define GEP_DBA_ALW_GBUCKET_LSB   32u
#define GEP_DBA_ALW_PBUCKET_LSB   48u
#define GEP_DBA_ALW_MAX_GRANT_LSB 64u
#define GEP_DBA_ALW_FIELD_WIDTH   16u

#define GEP_DBA_ALW_CRATE_RESET     0x0400u
#define GEP_DBA_ALW_PRATE_RESET     0x0C00u
#define GEP_DBA_ALW_GBUCKET_RESET   2048u
#define GEP_DBA_ALW_PBUCKET_RESET   2048u
#define GEP_DBA_ALW_MAX_GRANT_RESET 512u

/* Service entry */
#define GEP_DBA_SVC_GTOK_LSB        0u
#define GEP_DBA_SVC_PTOK_LSB        32u
#define GEP_DBA_SVC_LAST_LSB        64u
#define GEP_DBA_SVC_OUTSTANDING_BIT 96u
#define GEP_DBA_SVC_GEN_LSB         97u
#define GEP_DBA_SVC_NEXT_LSB        101u
#define GEP_DBA_SVC_LINKED_BIT      110u
#define GEP_DBA_SVC_LEAVING_BIT     111u

/* Report entry */
#define GEP_DBA_RPT_TOTAL_LSB(set) (16u * (set))
#define GEP_DBA_RPT_SETS_LSB       64u
#define GEP_DBA_RPT_GEN_LSB        67u

#endif
