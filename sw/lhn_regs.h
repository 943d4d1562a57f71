/* -----------------------------------------------------------------------------
 * lhn_regs.h
 * Register offsets and fields of the home node
 * --------------------------------------------------------------------------- */

#ifndef LHN_REGS_H
#define LHN_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * --------------------------------------------------------------------------- */

#define LHN_REG_ID                        0x000u
#define LHN_REG_BUILD                     0x004u
#define LHN_REG_CTRL                      0x008u
#define LHN_REG_INIT_STATUS               0x00Cu
#define LHN_REG_ERR_STATUS                0x010u
#define LHN_REG_IRQ_ENABLE                0x014u
#define LHN_REG_IRQ_STATUS                0x018u
#define LHN_REG_INJ_CTRL                  0x020u
#define LHN_REG_MAINT_CTRL                0x030u
#define LHN_REG_MAINT_STATUS              0x034u
#define LHN_REG_MAINT_BASE_LO             0x038u
#define LHN_REG_MAINT_BASE_HI             0x03Cu
#define LHN_REG_MAINT_LIM_LO              0x040u
#define LHN_REG_MAINT_LIM_HI              0x044u
#define LHN_REG_ERR_COUNT_BASE            0x080u
#define LHN_REG_PROTO_COUNT_BASE          0x100u
#define LHN_REG_CAPTURE_BASE              0x200u

#define LHN_REG_CAPTURE_STRIDE            16u
#define LHN_REG_CAPTURE_ADDR_LO_OFS       0x0u
#define LHN_REG_CAPTURE_ADDR_HI_OFS       0x4u
#define LHN_REG_CAPTURE_LOC_OFS           0x8u
#define LHN_REG_CAPTURE_INFO_OFS          0xCu

#define LHN_REG_ERR_COUNT(c)              (LHN_REG_ERR_COUNT_BASE + 4u * (c))
#define LHN_REG_PROTO_COUNT(p)            (LHN_REG_PROTO_COUNT_BASE + 4u * (p))
#define LHN_REG_CAPTURE(c)                (LHN_REG_CAPTURE_BASE + LHN_REG_CAPTURE_STRIDE * (c))
#define LHN_REG_CAPTURE_ADDR_LO(c)        (LHN_REG_CAPTURE(c) + LHN_REG_CAPTURE_ADDR_LO_OFS)
#define LHN_REG_CAPTURE_ADDR_HI(c)        (LHN_REG_CAPTURE(c) + LHN_REG_CAPTURE_ADDR_HI_OFS)
#define LHN_REG_CAPTURE_LOC(c)            (LHN_REG_CAPTURE(c) + LHN_REG_CAPTURE_LOC_OFS)
#define LHN_REG_CAPTURE_INFO(c)           (LHN_REG_CAPTURE(c) + LHN_REG_CAPTURE_INFO_OFS)

#define LHN_NUM_SLICES                    4u
#define LHN_NUM_PORTS                     17u
#define LHN_IO_PORT_ID                    16u
#define LHN_NUM_ERR_CLASSES               10u

/* -----------------------------------------------------------------------------
 * Identification and control
 * --------------------------------------------------------------------------- */

#define LHN_ID_VALUE                      0x4C484E01u

#define LHN_BUILD_SLICES_SHIFT            0u
#define LHN_BUILD_SLICES_MASK             0x000000FFu
#define LHN_BUILD_PORTS_SHIFT             8u
#define LHN_BUILD_PORTS_MASK              0x0000FF00u
#define LHN_BUILD_ENTRIES_SHIFT           16u
#define LHN_BUILD_ENTRIES_MASK            0x00FF0000u
#define LHN_BUILD_RESET                   0x00401104u

#define LHN_CTRL_IRQ_EN                   0x00000001u
#define LHN_CTRL_RESET                    0x00000001u

#define LHN_INIT_STATUS_SLICE_DONE_SHIFT  0u
#define LHN_INIT_STATUS_SLICE_DONE_MASK   0x0000000Fu

/* -----------------------------------------------------------------------------
 * Error classes and status bits
 * --------------------------------------------------------------------------- */

#define LHN_ERR_SF_CORR                   0u
#define LHN_ERR_SF_UNCORR                 1u
#define LHN_ERR_TAG_CORR                  2u
#define LHN_ERR_TAG_UNCORR                3u
#define LHN_ERR_DATA_CORR                 4u
#define LHN_ERR_DATA_UNCORR               5u
#define LHN_ERR_MEM_READ                  6u
#define LHN_ERR_MEM_WRITE                 7u
#define LHN_ERR_POISON_WR                 8u
#define LHN_ERR_PROTOCOL                  9u

#define LHN_STATUS_MAINT_DONE_BIT         10u

#define LHN_STATUS_SF_CORR                (1u << LHN_ERR_SF_CORR)
#define LHN_STATUS_SF_UNCORR              (1u << LHN_ERR_SF_UNCORR)
#define LHN_STATUS_TAG_CORR               (1u << LHN_ERR_TAG_CORR)
#define LHN_STATUS_TAG_UNCORR             (1u << LHN_ERR_TAG_UNCORR)
#define LHN_STATUS_DATA_CORR              (1u << LHN_ERR_DATA_CORR)
#define LHN_STATUS_DATA_UNCORR            (1u << LHN_ERR_DATA_UNCORR)
#define LHN_STATUS_MEM_READ               (1u << LHN_ERR_MEM_READ)
#define LHN_STATUS_MEM_WRITE              (1u << LHN_ERR_MEM_WRITE)
#define LHN_STATUS_POISON_WR              (1u << LHN_ERR_POISON_WR)
#define LHN_STATUS_PROTOCOL               (1u << LHN_ERR_PROTOCOL)
#define LHN_STATUS_MAINT_DONE             (1u << LHN_STATUS_MAINT_DONE_BIT)
#define LHN_STATUS_MASK                   0x000007FFu

#define LHN_IRQ_ENABLE_RESET              0x0000000Au

/* -----------------------------------------------------------------------------
 * Error injection
 * --------------------------------------------------------------------------- */

#define LHN_INJ_CTRL_ARM                  0x00000001u
#define LHN_INJ_CTRL_ARRAY_SHIFT          1u
#define LHN_INJ_CTRL_ARRAY_MASK           0x00000006u
#define LHN_INJ_CTRL_DOUBLE               0x00000008u
#define LHN_INJ_CTRL_SLICE_MASK_SHIFT     4u
#define LHN_INJ_CTRL_SLICE_MASK_MASK      0x000000F0u
#define LHN_INJ_CTRL_PENDING_SHIFT        8u
#define LHN_INJ_CTRL_PENDING_MASK         0x00000F00u

#define LHN_INJ_ARRAY_SF                  0u
#define LHN_INJ_ARRAY_TAG                 1u
#define LHN_INJ_ARRAY_DATA                2u

/* -----------------------------------------------------------------------------
 * Maintenance
 * --------------------------------------------------------------------------- */

#define LHN_MAINT_CTRL_OP_SHIFT           0u
#define LHN_MAINT_CTRL_OP_MASK            0x00000003u
#define LHN_MAINT_CTRL_START              0x00000010u

#define LHN_MAINT_OP_CLEAN                0u
#define LHN_MAINT_OP_CLEAN_INV            1u
#define LHN_MAINT_OP_FLUSH                2u

#define LHN_MAINT_STATUS_BUSY             0x00000001u
#define LHN_MAINT_STATUS_DONE             0x00000002u
#define LHN_MAINT_STATUS_REFUSED          0x00000004u
#define LHN_MAINT_STATUS_SLICE_BUSY_SHIFT 4u
#define LHN_MAINT_STATUS_SLICE_BUSY_MASK  0x000000F0u
#define LHN_MAINT_STATUS_SLICE_DONE_SHIFT 8u
#define LHN_MAINT_STATUS_SLICE_DONE_MASK  0x00000F00u
#define LHN_MAINT_STATUS_PROGRESS_SHIFT   12u
#define LHN_MAINT_STATUS_PROGRESS_MASK    0x01FFF000u

#define LHN_MAINT_ADDR_LO_MASK            0xFFFFFFC0u
#define LHN_MAINT_ADDR_HI_MASK            0x0000FFFFu

/* -----------------------------------------------------------------------------
 * First-error capture
 * --------------------------------------------------------------------------- */

#define LHN_CAPTURE_ADDR_HI_MASK          0x0000FFFFu

#define LHN_CAPTURE_LOC_SET_SHIFT         0u
#define LHN_CAPTURE_LOC_SET_MASK          0x000007FFu
#define LHN_CAPTURE_LOC_WAY_SHIFT         12u
#define LHN_CAPTURE_LOC_WAY_MASK          0x0000F000u
#define LHN_CAPTURE_LOC_SLICE_SHIFT       16u
#define LHN_CAPTURE_LOC_SLICE_MASK        0x00030000u
#define LHN_CAPTURE_LOC_PORT_SHIFT        20u
#define LHN_CAPTURE_LOC_PORT_MASK         0x01F00000u

#define LHN_CAPTURE_INFO_SYNDROME_SHIFT   0u
#define LHN_CAPTURE_INFO_SYNDROME_MASK    0x000000FFu
#define LHN_CAPTURE_INFO_OPCODE_SHIFT     8u
#define LHN_CAPTURE_INFO_OPCODE_MASK      0x00000F00u
#define LHN_CAPTURE_INFO_VALID            0x80000000u

/* Protocol error causes, in CAPTURE_INFO.SYNDROME of the protocol class */
#define LHN_PROTO_BAD_OPCODE              0x01u
#define LHN_PROTO_READ_ONCE_PORT          0x02u
#define LHN_PROTO_BAD_ATOMIC_OP           0x03u
#define LHN_PROTO_ATOMIC_ALIGN            0x04u
#define LHN_PROTO_TXN_ID_REUSE            0x05u
#define LHN_PROTO_RESEND_NO_RETRY         0x06u
#define LHN_PROTO_DAT_UNEXPECTED          0x07u
#define LHN_PROTO_ACK_UNEXPECTED          0x08u
#define LHN_PROTO_READ_FROM_OWNER         0x09u
#define LHN_PROTO_FWD_NO_DATA             0x0Au
#define LHN_PROTO_SNP_RESP_UNEXP          0x0Bu
#define LHN_PROTO_IO_BAD_BURST            0x0Cu
#define LHN_PROTO_BAD_STATE               0x0Du
#define LHN_PROTO_BAD_SNP_STATE           0x0Eu
#define LHN_PROTO_OWNER_NO_DATA           0x0Fu

#endif /* LHN_REGS_H */
