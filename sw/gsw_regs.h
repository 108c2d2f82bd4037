/* ==========================================================================
 * gsw_regs.h : management and configuration register map
 * ========================================================================== */

#ifndef GSW_REGS_H
#define GSW_REGS_H

#include <stdint.h>

/* --------------------------------------------------------------------------
 * Address map
 * -------------------------------------------------------------------------- */
#define GSW_NUM_PORTS               8u
#define GSW_PORT_BASE(p)            (0x1000u + 0x100u * (uint32_t)(p))
#define GSW_CFG_BASE(b)             (0x8000u + 0x1000u * (uint32_t)(b))
#define GSW_CFG_ADDR(b, off)        (GSW_CFG_BASE(b) + (uint32_t)(off))

/* --------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */
#define GSW_ID                      0x0000u
#define GSW_VERSION                 0x0004u
#define GSW_SCRATCH                 0x0008u
#define GSW_LINK_SUMMARY            0x000Cu
#define GSW_ACKNAK_LIMIT            0x0010u
#define GSW_REPLAY_LIMIT            0x0014u
#define GSW_UPDATEFC_LIMIT          0x0018u
#define GSW_COUNTER_CLEAR           0x001Cu
#define GSW_INT_CFG_CPL             0x0020u
#define GSW_INT_UR_CPL              0x0024u
#define GSW_INT_POSTED_DROP         0x0028u
#define GSW_INT_CPL_DROP            0x002Cu
#define GSW_INT_MSG_BCAST           0x0030u
#define GSW_INT_MSG_INTX            0x0034u
#define GSW_INT_MSG_ERR             0x0038u
#define GSW_INT_MSG_OTHER           0x003Cu
#define GSW_INT_CA_CPL              0x0040u
#define GSW_INT_MSG_DROP            0x0044u
#define GSW_INT_BCAST_DROP          0x0048u
#define GSW_INT_ERR_FWD_DROP        0x004Cu
#define GSW_INT_UP_DROP             0x0050u

#define GSW_ID_VALUE                0x47535750u
#define GSW_VERSION_MAJOR_MASK      0xFFFF0000u
#define GSW_VERSION_MAJOR_SHIFT     16u
#define GSW_VERSION_MINOR_MASK      0x0000FFFFu

#define GSW_LIMIT_MASK              0x0000FFFFu
#define GSW_COUNTER_CLEAR_ALL       0x00000001u

#define GSW_LINK_SUMMARY_SHIFT(p)   (4u * (uint32_t)(p))
#define GSW_LINK_SUMMARY_DL_MASK    0x3u
#define GSW_LINK_SUMMARY_UP_MASK    0x4u

#define GSW_DL_INACTIVE             0u
#define GSW_DL_INIT                 1u
#define GSW_DL_ACTIVE               2u

/* --------------------------------------------------------------------------
 * Port registers, offsets within GSW_PORT_BASE(p)
 * -------------------------------------------------------------------------- */
#define GSW_PORT_STATUS             0x00u
#define GSW_PORT_VC_ARB             0x04u
#define GSW_PORT_PORT_ARB           0x08u
#define GSW_PORT_TLP_RX             0x40u
#define GSW_PORT_TLP_TX             0x44u
#define GSW_PORT_BYTES_RX           0x48u
#define GSW_PORT_BYTES_TX           0x4Cu
#define GSW_PORT_NAK_RX             0x50u
#define GSW_PORT_NAK_TX             0x54u
#define GSW_PORT_REPLAY             0x58u
#define GSW_PORT_STALL_PH           0x60u
#define GSW_PORT_STALL_PD           0x64u
#define GSW_PORT_STALL_NPH          0x68u
#define GSW_PORT_STALL_NPD          0x6Cu
#define GSW_PORT_STALL_CPLH         0x70u
#define GSW_PORT_STALL_CPLD         0x74u
#define GSW_PORT_POSTED_DROP        0x78u
#define GSW_PORT_CPL_DROP           0x7Cu
#define GSW_PORT_WRITE_WAIT         0x80u

#define GSW_PORT_STATUS_DL_MASK     0x00000003u
#define GSW_PORT_STATUS_LINK_UP     0x00000004u
#define GSW_PORT_STATUS_VC0_READY   0x00000010u
#define GSW_PORT_STATUS_VC1_READY   0x00000020u
#define GSW_PORT_STATUS_LINK_DIS    0x00000100u
#define GSW_PORT_STATUS_CONTAINED   0x00000200u
#define GSW_PORT_STATUS_PRESENCE    0x00001000u
#define GSW_PORT_STATUS_POWER_GOOD  0x00002000u
#define GSW_PORT_STATUS_POWER_FAULT 0x00004000u

#define GSW_VC_ARB_WRR              0x00000001u
#define GSW_VC_ARB_VC0_WEIGHT_MASK  0x00000F00u
#define GSW_VC_ARB_VC0_WEIGHT_SHIFT 8u
#define GSW_VC_ARB_VC1_WEIGHT_MASK  0x0000F000u
#define GSW_VC_ARB_VC1_WEIGHT_SHIFT 12u

#define GSW_PORT_ARB_SHIFT(s)       (4u * (uint32_t)(s))
#define GSW_PORT_ARB_WEIGHT_MASK    0xFu

/* --------------------------------------------------------------------------
 * Configuration space of one bridge, byte offsets
 * -------------------------------------------------------------------------- */
#define GSW_VENDOR_ID               0x5357u
#define GSW_DEVICE_ID               0x0808u
#define GSW_REVISION_ID             0x01u

#define GSW_CFG_ID                  0x000u
#define GSW_CFG_CMD                 0x004u
#define GSW_CFG_CLASS               0x008u
#define GSW_CFG_HDR_TYPE            0x00Cu
#define GSW_CFG_BUS                 0x018u
#define GSW_CFG_MEM                 0x020u
#define GSW_CFG_PREF                0x024u
#define GSW_CFG_PREF_BASE_HI        0x028u
#define GSW_CFG_PREF_LIMIT_HI       0x02Cu
#define GSW_CFG_CAP_PTR             0x034u
#define GSW_CFG_INTR                0x03Cu

#define GSW_CFG_CMD_MEM_ENABLE      0x00000002u
#define GSW_CFG_CMD_BUS_MASTER      0x00000004u
#define GSW_CFG_CMD_PARITY          0x00000040u
#define GSW_CFG_CMD_SERR            0x00000100u
#define GSW_CFG_CMD_INT_DISABLE     0x00000400u
#define GSW_CFG_STS_CAP_LIST        0x00100000u

#define GSW_CFG_BUS_PRI_MASK        0x000000FFu
#define GSW_CFG_BUS_SEC_MASK        0x0000FF00u
#define GSW_CFG_BUS_SEC_SHIFT       8u
#define GSW_CFG_BUS_SUB_MASK        0x00FF0000u
#define GSW_CFG_BUS_SUB_SHIFT       16u

#define GSW_CFG_MEM_BASE_MASK       0x0000FFF0u
#define GSW_CFG_MEM_LIMIT_MASK      0xFFF00000u

#define GSW_CFG_BCTL_PARITY         0x00010000u
#define GSW_CFG_BCTL_SERR           0x00020000u
#define GSW_CFG_BCTL_SEC_BUS_RESET  0x00400000u

/* PCI Express capability */
#define GSW_CFG_PCIE_CAP            0x040u
#define GSW_CFG_DEV_CAP             0x044u
#define GSW_CFG_DEV_CTL             0x048u
#define GSW_CFG_LNK_CAP             0x04Cu
#define GSW_CFG_LNK_CTL             0x050u
#define GSW_CFG_SLOT_CAP            0x054u
#define GSW_CFG_SLOT_CTL            0x058u
#define GSW_CFG_LNK_CAP2            0x06Cu
#define GSW_CFG_LNK_CTL2            0x070u

#define GSW_CFG_PORT_TYPE_MASK      0x00F00000u
#define GSW_CFG_PORT_TYPE_SHIFT     20u
#define GSW_CFG_PORT_TYPE_UP        0x5u
#define GSW_CFG_PORT_TYPE_DOWN      0x6u

#define GSW_CFG_DEV_CTL_MPS_MASK    0x000000E0u
#define GSW_CFG_DEV_CTL_MPS_SHIFT   5u
#define GSW_CFG_DEV_CTL_MRRS_MASK   0x00007000u
#define GSW_CFG_DEV_CTL_MRRS_SHIFT  12u

#define GSW_CFG_LNK_CTL_DISABLE     0x00000010u
#define GSW_CFG_LNK_STS_WIDTH_MASK  0x03F00000u
#define GSW_CFG_LNK_STS_DLL_ACTIVE  0x20000000u

#define GSW_CFG_SLOT_CAP_BUTTON     0x00000001u
#define GSW_CFG_SLOT_CAP_POWER_CTL  0x00000002u
#define GSW_CFG_SLOT_CAP_ATTN_IND   0x00000008u
#define GSW_CFG_SLOT_CAP_POWER_IND  0x00000010u
#define GSW_CFG_SLOT_CAP_HOT_PLUG   0x00000040u
#define GSW_CFG_SLOT_CAP_NO_CMD_CPL 0x00040000u
#define GSW_CFG_SLOT_CAP_NUM_MASK   0xFFF80000u
#define GSW_CFG_SLOT_CAP_NUM_SHIFT  19u
#define GSW_CFG_SLOT_CAP_VALUE(p)   (0x0000005Bu | ((uint32_t)(p) << 19))

#define GSW_CFG_SLOT_CTL_BUTTON_EN  0x00000001u
#define GSW_CFG_SLOT_CTL_FAULT_EN   0x00000002u
#define GSW_CFG_SLOT_CTL_PRES_EN    0x00000008u
#define GSW_CFG_SLOT_CTL_CMD_CPL_EN 0x00000010u
#define GSW_CFG_SLOT_CTL_HP_INT_EN  0x00000020u
#define GSW_CFG_SLOT_CTL_ATTN_MASK  0x000000C0u
#define GSW_CFG_SLOT_CTL_ATTN_SHIFT 6u
#define GSW_CFG_SLOT_CTL_PIND_MASK  0x00000300u
#define GSW_CFG_SLOT_CTL_PIND_SHIFT 8u
#define GSW_CFG_SLOT_CTL_POWER_OFF  0x00000400u
#define GSW_CFG_SLOT_CTL_DLL_EN     0x00001000u
#define GSW_CFG_SLOT_CTL_RESET      0x000003C0u
#define GSW_CFG_SLOT_STS_BUTTON     0x00010000u
#define GSW_CFG_SLOT_STS_FAULT      0x00020000u
#define GSW_CFG_SLOT_STS_PRES_CHG   0x00080000u
#define GSW_CFG_SLOT_STS_CMD_CPL    0x00100000u
#define GSW_CFG_SLOT_STS_PRESENCE   0x00400000u
#define GSW_CFG_SLOT_STS_DLL_CHG    0x01000000u
#define GSW_CFG_SLOT_STS_RW1C       0x011B0000u
#define GSW_SLOT_POWER_ON_TIMEOUT   16384u

#define GSW_IND_ON                  0x1u
#define GSW_IND_BLINK               0x2u
#define GSW_IND_OFF                 0x3u

/* MSI capability */
#define GSW_CFG_MSI_CTL             0x080u
#define GSW_CFG_MSI_ADDR            0x084u
#define GSW_CFG_MSI_ADDR_HI         0x088u
#define GSW_CFG_MSI_DATA            0x08Cu
#define GSW_CFG_MSI_MASK            0x090u
#define GSW_CFG_MSI_PENDING         0x094u

#define GSW_CFG_MSI_ENABLE          0x00010000u
#define GSW_CFG_MSI_MMC_MASK        0x000E0000u
#define GSW_CFG_MSI_MME_MASK        0x00700000u
#define GSW_CFG_MSI_64BIT           0x00800000u
#define GSW_CFG_MSI_PVM             0x01000000u
#define GSW_CFG_MSI_CTL_RESET       0x01800005u
#define GSW_CFG_MSI_ADDR_MASK       0xFFFFFFFCu
#define GSW_CFG_MSI_DATA_MASK       0x0000FFFFu
#define GSW_CFG_MSI_VECTOR0         0x00000001u

/* INTx message codes, wire w = 0 (INTA) to 3 (INTD) */
#define GSW_MSG_ASSERT_INTX(w)      (0x20u + (uint32_t)(w))
#define GSW_MSG_DEASSERT_INTX(w)    (0x24u + (uint32_t)(w))
#define GSW_INTX_SWIZZLE(p, w)      (((uint32_t)(w) + (uint32_t)(p) - 1u) & 3u)

/* Virtual channel capability */
#define GSW_CFG_VC_HDR              0x100u
#define GSW_CFG_VC_CAP1             0x104u
#define GSW_CFG_VC0_CTL             0x114u
#define GSW_CFG_VC0_STS             0x118u
#define GSW_CFG_VC1_CTL             0x120u
#define GSW_CFG_VC1_STS             0x124u

#define GSW_CFG_VC_TC_MAP_MASK      0x000000FFu
#define GSW_CFG_VC_ENABLE           0x80000000u
#define GSW_CFG_VC_NEG_PENDING      0x00020000u

/* Advanced error reporting */
#define GSW_CFG_AER_HDR             0x140u
#define GSW_CFG_AER_UNC_STS         0x144u
#define GSW_CFG_AER_UNC_MASK        0x148u
#define GSW_CFG_AER_UNC_SEV         0x14Cu
#define GSW_CFG_AER_COR_STS         0x150u
#define GSW_CFG_AER_COR_MASK        0x154u
#define GSW_CFG_AER_CAP_CTL         0x158u
#define GSW_CFG_AER_HDR_LOG(k)      (0x15Cu + 4u * (uint32_t)(k))

#define GSW_AER_UNC_DL_PROTOCOL     0x00000010u
#define GSW_AER_UNC_SURPRISE_DOWN   0x00000020u
#define GSW_AER_UNC_POISONED        0x00001000u
#define GSW_AER_UNC_FC_PROTOCOL     0x00002000u
#define GSW_AER_UNC_UNEXPECTED_CPL  0x00010000u
#define GSW_AER_UNC_RX_OVERFLOW     0x00020000u
#define GSW_AER_UNC_MALFORMED       0x00040000u
#define GSW_AER_UNC_UNSUPPORTED     0x00100000u
#define GSW_AER_UNC_ACS_VIOLATION   0x00200000u
#define GSW_AER_UNC_SEV_RESET       0x00062030u
#define GSW_AER_UNC_SEV_RESET_UP    0x00062010u

#define GSW_AER_COR_RECEIVER        0x00000001u
#define GSW_AER_COR_BAD_TLP         0x00000040u
#define GSW_AER_COR_BAD_DLLP        0x00000080u
#define GSW_AER_COR_REPLAY_ROLLOVER 0x00000100u
#define GSW_AER_COR_REPLAY_TIMEOUT  0x00001000u
#define GSW_AER_COR_ADVISORY        0x00002000u
#define GSW_AER_COR_MASK_RESET      0x00002000u

#define GSW_AER_FEP_MASK            0x0000001Fu

/* Access control services, bridges 1 to 7 */
#define GSW_CFG_ACS_HDR             0x180u
#define GSW_CFG_ACS_CAP_CTL         0x184u

#define GSW_ACS_CAP_MASK            0x0000001Fu
#define GSW_ACS_SRC_VALID           0x00010000u
#define GSW_ACS_TRANS_BLOCK         0x00020000u
#define GSW_ACS_REQ_REDIRECT        0x00040000u
#define GSW_ACS_CPL_REDIRECT        0x00080000u
#define GSW_ACS_UPSTREAM_FWD        0x00100000u

/* Downstream port containment, bridges 1 to 7 */
#define GSW_CFG_DPC_HDR             0x1A0u
#define GSW_CFG_DPC_CAP_CTL         0x1A4u
#define GSW_CFG_DPC_STS_SRC         0x1A8u

#define GSW_DPC_TRIGGER_EN_MASK     0x00030000u
#define GSW_DPC_TRIGGER_EN_SHIFT    16u
#define GSW_DPC_TRIGGER_FATAL       0x1u
#define GSW_DPC_TRIGGER_NONFATAL    0x2u
#define GSW_DPC_CPL_CTL_CA          0x00040000u
#define GSW_DPC_INT_EN              0x00080000u
#define GSW_DPC_ERR_COR_EN          0x00100000u
#define GSW_DPC_TRIGGER_STS         0x00000001u
#define GSW_DPC_REASON_MASK         0x00000006u
#define GSW_DPC_REASON_SHIFT        1u
#define GSW_DPC_REASON_UNCOR        0x0u
#define GSW_DPC_REASON_NONFATAL     0x1u
#define GSW_DPC_REASON_FATAL        0x2u
#define GSW_DPC_INT_STS             0x00000008u
#define GSW_DPC_SOURCE_ID_MASK      0xFFFF0000u
#define GSW_DPC_SOURCE_ID_SHIFT     16u

#endif /* GSW_REGS_H */
