#ifndef BZM_REGS_H
#define BZM_REGS_H

/* OFFSETS */
#define BZM_ID_OFFSET              0x000u
#define BZM_CTRL_OFFSET            0x004u
#define BZM_FAIR_PERIOD_OFFSET     0x008u
#define BZM_ERR_STATUS_OFFSET      0x00Cu
#define BZM_IRQ_ENABLE_OFFSET      0x010u
#define BZM_FWT_CTRL_OFFSET        0x014u
#define BZM_CNT_CTRL_OFFSET        0x018u
#define BZM_CNT_MERGE_OFFSET       0x020u
#define BZM_CNT_ACQ_STALL_OFFSET   0x024u
#define BZM_CNT_RD_BYTES_LO_OFFSET 0x028u
#define BZM_CNT_RD_BYTES_HI_OFFSET 0x02Cu
#define BZM_CNT_WR_BYTES_LO_OFFSET 0x030u
#define BZM_CNT_WR_BYTES_HI_OFFSET 0x034u
#define BZM_CNT_RD_ERR_OFFSET      0x038u
#define BZM_CNT_WR_ERR_OFFSET      0x03Cu
#define BZM_CNT_POISON_DROP_OFFSET 0x040u

#define BZM_GROUPS                 16u
#define BZM_CNT_ALLOC_OFFSET(g)    (0x080u + 0x4u * (unsigned)(g))

#define BZM_REGIONS                8u
#define BZM_REGION_STRIDE          0x20u
#define BZM_REGION_BASE_LO_OFFSET(r)  (0x100u + BZM_REGION_STRIDE * (unsigned)(r))
#define BZM_REGION_BASE_HI_OFFSET(r)  (0x104u + BZM_REGION_STRIDE * (unsigned)(r))
#define BZM_REGION_LIMIT_LO_OFFSET(r) (0x108u + BZM_REGION_STRIDE * (unsigned)(r))
#define BZM_REGION_LIMIT_HI_OFFSET(r) (0x10Cu + BZM_REGION_STRIDE * (unsigned)(r))
#define BZM_REGION_CTRL_OFFSET(r)     (0x110u + BZM_REGION_STRIDE * (unsigned)(r))

/* RESET VALUES */
#define BZM_ID_VALUE               0x425A4D01u
#define BZM_FAIR_PERIOD_RESET      512u

/* FIELDS (masks are in register position) */
#define BZM_CTRL_MERGE_MODE_SHIFT      0u
#define BZM_CTRL_MERGE_MODE_MASK       0x00000003u
#define BZM_CTRL_DEFAULT_POLICY_SHIFT  4u
#define BZM_CTRL_DEFAULT_POLICY_MASK   0x00000030u
#define BZM_CTRL_CLEAN_BUSY_SHIFT      8u
#define BZM_CTRL_CLEAN_BUSY_MASK       0x00000100u

#define BZM_FAIR_PERIOD_CYCLES_SHIFT   0u
#define BZM_FAIR_PERIOD_CYCLES_MASK    0x0000FFFFu

/* IRQ_ENABLE uses the ERR_STATUS bit positions */
#define BZM_ERR_STATUS_RD_ERR_SHIFT       0u
#define BZM_ERR_STATUS_RD_ERR_MASK        0x00000001u
#define BZM_ERR_STATUS_WR_ERR_SHIFT       1u
#define BZM_ERR_STATUS_WR_ERR_MASK        0x00000002u
#define BZM_ERR_STATUS_POISON_DROP_SHIFT  2u
#define BZM_ERR_STATUS_POISON_DROP_MASK   0x00000004u
#define BZM_ERR_STATUS_FWT_FULL_SHIFT     3u
#define BZM_ERR_STATUS_FWT_FULL_MASK      0x00000008u
#define BZM_ERR_STATUS_ALL_MASK           0x0000000Fu

#define BZM_FWT_CTRL_CLEAR_SHIFT       0u
#define BZM_FWT_CTRL_CLEAR_MASK        0x00000001u
#define BZM_FWT_CTRL_LINES_SHIFT       0u
#define BZM_FWT_CTRL_LINES_MASK        0x0000001Fu

#define BZM_CNT_CTRL_CLEAR_SHIFT       0u
#define BZM_CNT_CTRL_CLEAR_MASK        0x00000001u

#define BZM_CNT_BYTES_PER_BEAT         32u

/* BASE and LIMIT hold address bits 31:12 in the LO word and 47:32 in the HI word */
#define BZM_REGION_GRAIN_SHIFT         12u
#define BZM_REGION_BASE_LO_ADDR_SHIFT  12u
#define BZM_REGION_BASE_LO_ADDR_MASK   0xFFFFF000u
#define BZM_REGION_BASE_HI_ADDR_SHIFT  0u
#define BZM_REGION_BASE_HI_ADDR_MASK   0x0000FFFFu
#define BZM_REGION_LIMIT_LO_ADDR_SHIFT 12u
#define BZM_REGION_LIMIT_LO_ADDR_MASK  0xFFFFF000u
#define BZM_REGION_LIMIT_HI_ADDR_SHIFT 0u
#define BZM_REGION_LIMIT_HI_ADDR_MASK  0x0000FFFFu
#define BZM_REGION_CTRL_ENABLE_SHIFT   0u
#define BZM_REGION_CTRL_ENABLE_MASK    0x00000001u
#define BZM_REGION_CTRL_POLICY_SHIFT   4u
#define BZM_REGION_CTRL_POLICY_MASK    0x00000030u

/* ENCODINGS */
#define BZM_MERGE_MODE_SCOPED          0u
#define BZM_MERGE_MODE_CONSERVATIVE    1u
#define BZM_MERGE_MODE_NO_MERGE        2u

#define BZM_POLICY_WB                  0u
#define BZM_POLICY_WT                  1u
#define BZM_POLICY_STREAM              2u
#define BZM_POLICY_UC                  3u

#define BZM_SCOPE_DIE                  0u
#define BZM_SCOPE_DEVICE               1u
#define BZM_SCOPE_SYSTEM               2u

#define BZM_OP_READ                    0u
#define BZM_OP_WRITE                   1u
#define BZM_OP_ACQUIRE                 2u
#define BZM_OP_RELEASE                 3u
#define BZM_OP_DROP                    4u

#define BZM_RSP_READ_DATA              0u
#define BZM_RSP_WRITE_ACK              1u
#define BZM_RSP_ACQUIRE_ACK            2u
#define BZM_RSP_RELEASE_ACK            3u

#endif
