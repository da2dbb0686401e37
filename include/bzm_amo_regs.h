#ifndef BZM_AMO_REGS_H
#define BZM_AMO_REGS_H

/* OFFSETS */
#define BZM_AMO_ID_OFFSET              0x000u
#define BZM_AMO_CTRL_OFFSET            0x004u
#define BZM_AMO_AGE_LIMIT_OFFSET       0x008u
#define BZM_AMO_ERR_STATUS_OFFSET      0x00Cu
#define BZM_AMO_IRQ_ENABLE_OFFSET      0x010u
#define BZM_AMO_CNT_CTRL_OFFSET        0x018u
#define BZM_AMO_CNT_LOCAL_OFFSET       0x020u
#define BZM_AMO_CNT_FAR_OFFSET         0x024u
#define BZM_AMO_CNT_REDUCE_OFFSET      0x028u
#define BZM_AMO_CNT_BUF_HIT_OFFSET     0x02Cu
#define BZM_AMO_CNT_BUF_MISS_OFFSET    0x030u
#define BZM_AMO_CNT_HOLD_OFFSET        0x034u
#define BZM_AMO_CNT_FAR_PENDING_OFFSET 0x038u
#define BZM_AMO_CNT_FAR_ERR_OFFSET     0x03Cu
#define BZM_AMO_CNT_REL_ERR_OFFSET     0x040u
#define BZM_AMO_CNT_FETCH_ERR_OFFSET   0x044u
#define BZM_AMO_CNT_REFUSED_OFFSET     0x048u

#define BZM_AMO_REGIONS                8u
#define BZM_AMO_REGION_STRIDE          0x20u
#define BZM_AMO_REGION_BASE_LO_OFFSET(r)  (0x100u + BZM_AMO_REGION_STRIDE * (unsigned)(r))
#define BZM_AMO_REGION_BASE_HI_OFFSET(r)  (0x104u + BZM_AMO_REGION_STRIDE * (unsigned)(r))
#define BZM_AMO_REGION_LIMIT_LO_OFFSET(r) (0x108u + BZM_AMO_REGION_STRIDE * (unsigned)(r))
#define BZM_AMO_REGION_LIMIT_HI_OFFSET(r) (0x10Cu + BZM_AMO_REGION_STRIDE * (unsigned)(r))
#define BZM_AMO_REGION_CTRL_OFFSET(r)     (0x110u + BZM_AMO_REGION_STRIDE * (unsigned)(r))

/* RESET VALUES */
#define BZM_AMO_ID_VALUE               0x425A4D41u
#define BZM_AMO_CTRL_RESET             0x00000001u
#define BZM_AMO_AGE_LIMIT_RESET        512u

/* FIELDS (masks are in register position) */
#define BZM_AMO_CTRL_ENABLE_SHIFT          0u
#define BZM_AMO_CTRL_ENABLE_MASK           0x00000001u
#define BZM_AMO_CTRL_DEFAULT_POLICY_SHIFT  4u
#define BZM_AMO_CTRL_DEFAULT_POLICY_MASK   0x00000030u
#define BZM_AMO_CTRL_FLUSH_BUSY_SHIFT      8u
#define BZM_AMO_CTRL_FLUSH_BUSY_MASK       0x00000100u

#define BZM_AMO_AGE_LIMIT_CYCLES_SHIFT     0u
#define BZM_AMO_AGE_LIMIT_CYCLES_MASK      0x0000FFFFu

/* IRQ_ENABLE uses the ERR_STATUS bit positions */
#define BZM_AMO_ERR_STATUS_REFUSED_SHIFT   0u
#define BZM_AMO_ERR_STATUS_REFUSED_MASK    0x00000001u
#define BZM_AMO_ERR_STATUS_FETCH_ERR_SHIFT 1u
#define BZM_AMO_ERR_STATUS_FETCH_ERR_MASK  0x00000002u
#define BZM_AMO_ERR_STATUS_FAR_ERR_SHIFT   2u
#define BZM_AMO_ERR_STATUS_FAR_ERR_MASK    0x00000004u
#define BZM_AMO_ERR_STATUS_REL_ERR_SHIFT   3u
#define BZM_AMO_ERR_STATUS_REL_ERR_MASK    0x00000008u
#define BZM_AMO_ERR_STATUS_DROP_ERR_SHIFT  4u
#define BZM_AMO_ERR_STATUS_DROP_ERR_MASK   0x00000010u
#define BZM_AMO_ERR_STATUS_ALL_MASK        0x0000001Fu

#define BZM_AMO_CNT_CTRL_CLEAR_SHIFT       0u
#define BZM_AMO_CNT_CTRL_CLEAR_MASK        0x00000001u

/* Region fields are those of the slice's region registers */
#define BZM_AMO_REGION_LO_ADDR_MASK        0xFFFFF000u
#define BZM_AMO_REGION_HI_ADDR_MASK        0x0000FFFFu
#define BZM_AMO_REGION_CTRL_ENABLE_MASK    0x00000001u
#define BZM_AMO_REGION_CTRL_POLICY_SHIFT   4u
#define BZM_AMO_REGION_CTRL_POLICY_MASK    0x00000030u

/* REQUEST ENCODINGS */
#define BZM_AMO_OWN_ID_DEFAULT         63u

#define BZM_AMO_REQ_READ               0u
#define BZM_AMO_REQ_WRITE              1u
#define BZM_AMO_REQ_ACQUIRE            2u
#define BZM_AMO_REQ_RELEASE            3u
#define BZM_AMO_REQ_DROP               4u
#define BZM_AMO_REQ_ATOMIC             5u
#define BZM_AMO_REQ_REDUCE             6u

#define BZM_AMO_OP_ADD                 0u
#define BZM_AMO_OP_MIN                 1u
#define BZM_AMO_OP_MAX                 2u
#define BZM_AMO_OP_AND                 3u
#define BZM_AMO_OP_OR                  4u
#define BZM_AMO_OP_XOR                 5u
#define BZM_AMO_OP_INC                 6u
#define BZM_AMO_OP_DEC                 7u
#define BZM_AMO_OP_EXCH                8u
#define BZM_AMO_OP_CAS                 9u

#define BZM_AMO_TYPE_U32               0u
#define BZM_AMO_TYPE_S32               1u
#define BZM_AMO_TYPE_U64               2u
#define BZM_AMO_TYPE_S64               3u
#define BZM_AMO_TYPE_F32               4u

#define BZM_AMO_SEM_RELAXED            0u
#define BZM_AMO_SEM_ACQUIRE            1u
#define BZM_AMO_SEM_RELEASE            2u
#define BZM_AMO_SEM_ACQ_REL            3u

#define BZM_AMO_F32_CANONICAL_NAN      0x7FC00000u

/* AXI ATOMIC ENCODINGS */
#define BZM_AMO_ATOP_STORE             0x10u
#define BZM_AMO_ATOP_LOAD              0x20u
#define BZM_AMO_ATOP_SWAP              0x30u
#define BZM_AMO_ATOP_COMPARE           0x31u
#define BZM_AMO_ATOP_ADD               0x0u
#define BZM_AMO_ATOP_CLR               0x1u
#define BZM_AMO_ATOP_EOR               0x2u
#define BZM_AMO_ATOP_SET               0x3u
#define BZM_AMO_ATOP_SMAX              0x4u
#define BZM_AMO_ATOP_SMIN              0x5u
#define BZM_AMO_ATOP_UMAX              0x6u
#define BZM_AMO_ATOP_UMIN              0x7u

#define BZM_AMO_AWUSER_SCOPE_MASK      0x03u
#define BZM_AMO_AWUSER_OP_SHIFT        2u
#define BZM_AMO_AWUSER_OP_MASK         0x0Cu
#define BZM_AMO_AWUSER_SIGNED_MASK     0x10u
#define BZM_AMO_USER_OP_NONE           0u
#define BZM_AMO_USER_OP_INC            1u
#define BZM_AMO_USER_OP_DEC            2u
#define BZM_AMO_USER_OP_FADD           3u

/* DOWNSTREAM TAGS OF THE UNIT'S OWN REQUESTS (tag[7:5]) */
#define BZM_AMO_OWN_TAG_FETCH          0u
#define BZM_AMO_OWN_TAG_WRITE          1u
#define BZM_AMO_OWN_TAG_DROP           2u
#define BZM_AMO_OWN_TAG_RELEASE        3u
#define BZM_AMO_OWN_TAG_WRITE_SECOND   4u
#define BZM_AMO_OWN_TAG_WRITE_THIRD    5u

#endif
