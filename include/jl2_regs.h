/* ============================================================================
 * jl2_regs.h : Jinju-L2 register offsets and fields
 * ============================================================================
 */
#ifndef JL2_REGS_H
#define JL2_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets
 * ------------------------------------------------------------------------- */
#define JL2_ID                      0x000u
#define JL2_CONFIG                  0x004u
#define JL2_CONFIG1                 0x008u
#define JL2_STATUS                  0x00Cu
#define JL2_ERR_STATUS              0x010u
#define JL2_ERR_INFO                0x014u
#define JL2_ERR_ADDR                0x018u
#define JL2_ERR_ADDR_HI             0x01Cu
#define JL2_IRQ_ENABLE              0x020u

#define JL2_ID_VALUE                0x4A4C0200u

/* ----------------------------------------------------------------------------
 * CONFIG
 * ------------------------------------------------------------------------- */
#define JL2_CONFIG_LOG2_CAPACITY_SHIFT  0u
#define JL2_CONFIG_LOG2_CAPACITY_MASK   0x0000001Fu
#define JL2_CONFIG_WAYS_SHIFT           5u
#define JL2_CONFIG_WAYS_MASK            0x000003E0u
#define JL2_CONFIG_MSHRS_SHIFT          10u
#define JL2_CONFIG_MSHRS_MASK           0x0000FC00u
#define JL2_CONFIG_IQ_DEPTH_SHIFT       16u
#define JL2_CONFIG_IQ_DEPTH_MASK        0x000F0000u
#define JL2_CONFIG_VICTIMS_SHIFT        20u
#define JL2_CONFIG_VICTIMS_MASK         0x00F00000u
#define JL2_CONFIG_SNOOP_DEPTH_SHIFT    24u
#define JL2_CONFIG_SNOOP_DEPTH_MASK     0x0F000000u

/* ----------------------------------------------------------------------------
 * CONFIG1
 * ------------------------------------------------------------------------- */
#define JL2_CONFIG1_PADDR_WIDTH_SHIFT   0u
#define JL2_CONFIG1_PADDR_WIDTH_MASK    0x0000003Fu
#define JL2_CONFIG1_NODE_ID_SHIFT       8u
#define JL2_CONFIG1_NODE_ID_MASK        0x00007F00u

/* ----------------------------------------------------------------------------
 * STATUS
 * ------------------------------------------------------------------------- */
#define JL2_STATUS_READY_SHIFT          0u
#define JL2_STATUS_READY_MASK           0x00000001u
#define JL2_STATUS_IDLE_SHIFT           1u
#define JL2_STATUS_IDLE_MASK            0x00000002u
#define JL2_STATUS_MSHRS_BUSY_SHIFT     2u
#define JL2_STATUS_MSHRS_BUSY_MASK      0x000000FCu
#define JL2_STATUS_IQ_ENTRIES_SHIFT     8u
#define JL2_STATUS_IQ_ENTRIES_MASK      0x00000F00u
#define JL2_STATUS_VICTIMS_BUSY_SHIFT   12u
#define JL2_STATUS_VICTIMS_BUSY_MASK    0x0000F000u
#define JL2_STATUS_OUTSTANDING_SHIFT    16u
#define JL2_STATUS_OUTSTANDING_MASK     0x003F0000u

/* ----------------------------------------------------------------------------
 * Error types, ERR_STATUS bit (type - 1), IRQ_ENABLE bit likewise
 * ------------------------------------------------------------------------- */
#define JL2_ERR_NONE                0u
#define JL2_ERR_CRD_OVF             1u
#define JL2_ERR_IN_OVF              2u
#define JL2_ERR_RSP_NOMATCH         3u
#define JL2_ERR_DAT_NOMATCH         4u
#define JL2_ERR_BAD_STATE           5u
#define JL2_ERR_UPG_LOST            6u
#define JL2_ERR_TYPES               6u

#define JL2_ERR_BIT(type)           (1u << ((type) - 1u))
#define JL2_ERR_STATUS_MASK         0x0000003Fu
#define JL2_ERR_INFO_TYPE_SHIFT     0u
#define JL2_ERR_INFO_TYPE_MASK      0x0000000Fu
#define JL2_IRQ_ENABLE_MASK         0x0000003Fu

#endif /* JL2_REGS_H */
