/* ============================================================================
 * jl2_hn_regs.h : home node register offsets and fields
 * ============================================================================
 */
#ifndef JL2_HN_REGS_H
#define JL2_HN_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets
 * ------------------------------------------------------------------------- */
#define JL2_HN_ID                       0x000u
#define JL2_HN_CONFIG                   0x004u
#define JL2_HN_CONFIG1                  0x008u
#define JL2_HN_STATUS                   0x00Cu
#define JL2_HN_ERR_STATUS               0x010u
#define JL2_HN_ERR_INFO                 0x014u
#define JL2_HN_ERR_ADDR                 0x018u
#define JL2_HN_ERR_ADDR_HI              0x01Cu
#define JL2_HN_IRQ_ENABLE               0x020u

#define JL2_HN_ID_VALUE                 0x4A480100u

/* ----------------------------------------------------------------------------
 * CONFIG
 * ------------------------------------------------------------------------- */
#define JL2_HN_CONFIG_NCACHES_SHIFT         0u
#define JL2_HN_CONFIG_NCACHES_MASK          0x0000007Fu
#define JL2_HN_CONFIG_TRACKERS_SHIFT        7u
#define JL2_HN_CONFIG_TRACKERS_MASK         0x00003F80u
#define JL2_HN_CONFIG_BINV_SHIFT            14u
#define JL2_HN_CONFIG_BINV_MASK             0x0007C000u
#define JL2_HN_CONFIG_REQ_DEPTH_SHIFT       19u
#define JL2_HN_CONFIG_REQ_DEPTH_MASK        0x00780000u
#define JL2_HN_CONFIG_LOG2_SF_ENTRIES_SHIFT 23u
#define JL2_HN_CONFIG_LOG2_SF_ENTRIES_MASK  0x07800000u
#define JL2_HN_CONFIG_LOG2_SF_WAYS_SHIFT    27u
#define JL2_HN_CONFIG_LOG2_SF_WAYS_MASK     0x38000000u

/* ----------------------------------------------------------------------------
 * CONFIG1
 * ------------------------------------------------------------------------- */
#define JL2_HN_CONFIG1_PADDR_WIDTH_SHIFT    0u
#define JL2_HN_CONFIG1_PADDR_WIDTH_MASK     0x0000003Fu
#define JL2_HN_CONFIG1_NODE_ID_SHIFT        8u
#define JL2_HN_CONFIG1_NODE_ID_MASK         0x00007F00u
#define JL2_HN_CONFIG1_SLICE_BITS_SHIFT     16u
#define JL2_HN_CONFIG1_SLICE_BITS_MASK      0x00070000u
#define JL2_HN_CONFIG1_SLICE_SHIFT          24u
#define JL2_HN_CONFIG1_SLICE_MASK           0x3F000000u

/* ----------------------------------------------------------------------------
 * STATUS
 * ------------------------------------------------------------------------- */
#define JL2_HN_STATUS_READY_SHIFT           0u
#define JL2_HN_STATUS_READY_MASK            0x00000001u
#define JL2_HN_STATUS_IDLE_SHIFT            1u
#define JL2_HN_STATUS_IDLE_MASK             0x00000002u
#define JL2_HN_STATUS_TRACKERS_BUSY_SHIFT   2u
#define JL2_HN_STATUS_TRACKERS_BUSY_MASK    0x000001FCu
#define JL2_HN_STATUS_BINV_BUSY_SHIFT       9u
#define JL2_HN_STATUS_BINV_BUSY_MASK        0x00003E00u
#define JL2_HN_STATUS_REQ_QUEUED_SHIFT      16u
#define JL2_HN_STATUS_REQ_QUEUED_MASK       0x000F0000u

/* ----------------------------------------------------------------------------
 * Error types, ERR_STATUS bit (type - 1), IRQ_ENABLE bit likewise
 * ------------------------------------------------------------------------- */
#define JL2_HN_ERR_NONE                 0u
#define JL2_HN_ERR_CRD_OVF              1u
#define JL2_HN_ERR_IN_OVF               2u
#define JL2_HN_ERR_RSP_NOMATCH          3u
#define JL2_HN_ERR_DAT_NOMATCH          4u
#define JL2_HN_ERR_BAD_SRC              5u
#define JL2_HN_ERR_BAD_SLICE            6u
#define JL2_HN_ERR_BAD_OP               7u
#define JL2_HN_ERR_MEM_RD               8u
#define JL2_HN_ERR_MEM_WR               9u
#define JL2_HN_ERR_TYPES                9u

#define JL2_HN_ERR_BIT(type)            (1u << ((type) - 1u))
#define JL2_HN_ERR_STATUS_MASK          0x000001FFu
#define JL2_HN_ERR_INFO_TYPE_SHIFT      0u
#define JL2_HN_ERR_INFO_TYPE_MASK       0x0000000Fu
#define JL2_HN_ERR_INFO_NODE_SHIFT      8u
#define JL2_HN_ERR_INFO_NODE_MASK       0x00007F00u
#define JL2_HN_IRQ_ENABLE_MASK          0x000001FFu

#endif /* JL2_HN_REGS_H */
