/* Minas-RMT register map */

#ifndef MNS_REGS_H
#define MNS_REGS_H

/* Identification */
#define MNS_ID                      0x0000u
#define MNS_ID_VALUE                0x4D4E5352u
#define MNS_VERSION                 0x0004u
#define MNS_VERSION_VALUE           0x00010000u
#define MNS_VERSION_MAJOR_SHIFT     16u
#define MNS_VERSION_MAJOR_MASK      0xFFFF0000u
#define MNS_VERSION_MINOR_MASK      0x0000FFFFu

/* Control and status */
#define MNS_CONTROL                 0x0008u
#define MNS_CONTROL_MGMT_PAUSE      0x00000001u
#define MNS_STATUS                  0x000Cu
#define MNS_STATUS_INIT_DONE        0x00000001u
#define MNS_STATUS_BUSY             0x00000002u

/* Interrupts, W1C status and enable share the bits */
#define MNS_IRQ_STATUS              0x0010u
#define MNS_IRQ_ENABLE              0x0014u
#define MNS_IRQ_COMMIT_DONE         0x00000001u
#define MNS_IRQ_ECC_DOUBLE          0x00000002u
#define MNS_IRQ_ECC_CORRECTED       0x00000004u
#define MNS_IRQ_MGMT_ERROR          0x00000008u
#define MNS_IRQ_SYNC                0x00000010u
#define MNS_IRQ_SCRUB_PASS          0x00000020u
#define MNS_IRQ_ALL                 0x0000003Fu

/* Per-module flags, modules 0 to 31 in LO, module 32 in bit 0 of HI */
#define MNS_COMMIT_DONE_LO          0x0018u
#define MNS_COMMIT_DONE_HI          0x001Cu
#define MNS_ECC_DOUBLE_LO           0x0020u
#define MNS_ECC_DOUBLE_HI           0x0024u
#define MNS_ACTIVE_BANK_LO          0x0054u
#define MNS_ACTIVE_BANK_HI          0x0058u
#define MNS_DROP_MODE_LO            0x005Cu
#define MNS_DROP_MODE_HI            0x0060u
#define MNS_COMMIT_PENDING_LO       0x0064u
#define MNS_COMMIT_PENDING_HI       0x0068u
#define MNS_MODULE_HI_MASK          0x00000001u

/* ECC */
#define MNS_ECC_CORRECTED           0x0028u
#define MNS_ECC_LOG                 0x002Cu
#define MNS_ECC_LOG_ROW_MASK        0x0000FFFFu
#define MNS_ECC_LOG_ROW_SHIFT       0u
#define MNS_ECC_LOG_RAM_MASK        0x00FF0000u
#define MNS_ECC_LOG_RAM_SHIFT       16u
#define MNS_ECC_LOG_MODULE_MASK     0x3F000000u
#define MNS_ECC_LOG_MODULE_SHIFT    24u
#define MNS_ECC_LOG_MODULE_VALID    0x40000000u
#define MNS_ECC_LOG_VALID           0x80000000u

/* Error injection */
#define MNS_ERR_INJECT              0x0030u
#define MNS_ERR_INJECT_RES_MASK     0x000000FFu
#define MNS_ERR_INJECT_RES_SHIFT    0u
#define MNS_ERR_INJECT_STAGE_MASK   0x00000700u
#define MNS_ERR_INJECT_STAGE_SHIFT  8u
#define MNS_ERR_INJECT_EGRESS       0x00000800u
#define MNS_ERR_INJECT_SINGLE       0x00010000u
#define MNS_ERR_INJECT_DOUBLE       0x00020000u
#define MNS_ERR_INJECT_ARM          0x80000000u

/* Management stream errors */
#define MNS_MGMT_ERROR_COUNT        0x0034u
#define MNS_MGMT_ERROR_HEADER_LO    0x0038u
#define MNS_MGMT_ERROR_HEADER_HI    0x003Cu
#define MNS_MGMT_ERROR_CAUSE        0x0040u
#define MNS_MGMT_ERROR_CAUSE_MASK   0x0000000Fu

#define MNS_MGMT_BAD_OPCODE         1u
#define MNS_MGMT_RESERVED_BITS      2u
#define MNS_MGMT_BAD_MODULE         3u
#define MNS_MGMT_BAD_RESOURCE       4u
#define MNS_MGMT_BAD_LENGTH         5u
#define MNS_MGMT_BAD_INDEX          6u
#define MNS_MGMT_EARLY_LAST         7u
#define MNS_MGMT_MISSING_LAST       8u
#define MNS_MGMT_START_IN_RECORD    9u
#define MNS_MGMT_MISSING_START      10u
#define MNS_MGMT_EGRESS_STAGE       11u
#define MNS_MGMT_BANK_BUSY          12u

/* Cycles a held record may wait before it is refused */
#define MNS_BANK_HOLD_LIMIT         0x006Cu
#define MNS_BANK_HOLD_LIMIT_MASK    0x000FFFFFu

/* Sync */
#define MNS_SYNC_COUNT              0x0044u

/* Scrubber */
#define MNS_SCRUB_CONTROL           0x0080u
#define MNS_SCRUB_CONTROL_ENABLE    0x00000001u
#define MNS_SCRUB_INTERVAL          0x0084u
#define MNS_SCRUB_INTERVAL_MASK     0x0000FFFFu
#define MNS_SCRUB_INTERVAL_MIN      16u
#define MNS_SCRUB_SELECT            0x0088u
#define MNS_SCRUB_SELECT_CLASS_MASK 0x000003FFu
#define MNS_SCRUB_SELECT_CLASS_SHIFT 0u
#define MNS_SCRUB_SELECT_STAGE_MASK 0x00FF0000u
#define MNS_SCRUB_SELECT_STAGE_SHIFT 16u
#define MNS_SCRUB_ROW_LIMIT         0x008Cu
#define MNS_SCRUB_ROW_LIMIT_MASK    0x0000FFFFu
#define MNS_SCRUB_STATUS            0x0090u
#define MNS_SCRUB_STATUS_ACTIVE     0x00000001u
#define MNS_SCRUB_STATUS_OWNER      0x00000002u
#define MNS_SCRUB_STATUS_CLASS_MASK 0x000F0000u
#define MNS_SCRUB_STATUS_CLASS_SHIFT 16u
#define MNS_SCRUB_STATUS_STAGE_MASK 0x00700000u
#define MNS_SCRUB_STATUS_STAGE_SHIFT 20u
#define MNS_SCRUB_STATUS_EGRESS     0x00800000u
#define MNS_SCRUB_PASS_COUNT        0x0094u
#define MNS_SCRUB_PASS_CYCLES       0x0098u
#define MNS_SCRUB_LAST              0x009Cu
#define MNS_SCRUB_LAST_ROW_MASK     0x0000FFFFu
#define MNS_SCRUB_LAST_ROW_SHIFT    0u
#define MNS_SCRUB_LAST_CLASS_MASK   0x000F0000u
#define MNS_SCRUB_LAST_CLASS_SHIFT  16u
#define MNS_SCRUB_LAST_STAGE_MASK   0x00700000u
#define MNS_SCRUB_LAST_STAGE_SHIFT  20u
#define MNS_SCRUB_LAST_MODULE_MASK  0x1F800000u
#define MNS_SCRUB_LAST_MODULE_SHIFT 23u
#define MNS_SCRUB_LAST_DOUBLE       0x20000000u
#define MNS_SCRUB_LAST_EGRESS       0x40000000u
#define MNS_SCRUB_LAST_VALID        0x80000000u
#define MNS_SCRUB_CORRECTED_BASE    0x0100u
#define MNS_SCRUB_UNCORRECTABLE_BASE 0x0140u
#define MNS_SCRUB_CORRECTED(class)  (MNS_SCRUB_CORRECTED_BASE + (class) * 4u)
#define MNS_SCRUB_UNCORRECTABLE(class) (MNS_SCRUB_UNCORRECTABLE_BASE + (class) * 4u)

/* Egress scrubbing, classes 1 to 9 of egress stages 0 to 3 */
#define MNS_SCRUB_EGRESS_SELECT     0x00A0u
#define MNS_SCRUB_EGRESS_SELECT_CLASS_MASK 0x000003FEu
#define MNS_SCRUB_EGRESS_SELECT_STAGE_MASK 0x000F0000u
#define MNS_SCRUB_EGRESS_SELECT_STAGE_SHIFT 16u
#define MNS_SCRUB_EGRESS_CORRECTED_BASE 0x0180u
#define MNS_SCRUB_EGRESS_UNCORRECTABLE_BASE 0x01C0u
#define MNS_SCRUB_EGRESS_CORRECTED(class) (MNS_SCRUB_EGRESS_CORRECTED_BASE + (class) * 4u)
#define MNS_SCRUB_EGRESS_UNCORRECTABLE(class) (MNS_SCRUB_EGRESS_UNCORRECTABLE_BASE + (class) * 4u)

/* Scrubber RAM classes */
#define MNS_SCRUB_VLAN_MAP          0u
#define MNS_SCRUB_PARSER_PROGRAM    1u
#define MNS_SCRUB_DEPARSER_PROGRAM  2u
#define MNS_SCRUB_KEY_EXTRACT       3u
#define MNS_SCRUB_KEY_MASK          4u
#define MNS_SCRUB_SEGMENT           5u
#define MNS_SCRUB_VLIW              6u
#define MNS_SCRUB_EXACT_BUCKET      7u
#define MNS_SCRUB_ACTION            8u
#define MNS_SCRUB_STATEFUL          9u
#define MNS_SCRUB_N_CLASSES         10u

/* Buffer occupancy */
#define MNS_BUFFER_FREE             0x0048u
#define MNS_BUFFER_RESERVED         0x004Cu
#define MNS_BUFFER_HELD             0x0050u
#define MNS_BUFFER_CELLS_MASK       0x00003FFFu

/* Counters, read the low word first, it latches the high word */
#define MNS_COUNTER_BASE            0x1000u
#define MNS_COUNTER_MODULE_STRIDE   0x0100u
#define MNS_COUNTER_INDEX_STRIDE    0x0008u
#define MNS_COUNTER_HIGH            0x0004u
#define MNS_COUNTER(module, index)  \
    (MNS_COUNTER_BASE + (module) * MNS_COUNTER_MODULE_STRIDE + (index) * MNS_COUNTER_INDEX_STRIDE)

#define MNS_CTR_RX_PACKETS          0u
#define MNS_CTR_RX_BYTES            1u
#define MNS_CTR_TX_PACKETS          2u
#define MNS_CTR_TX_BYTES            3u
#define MNS_CTR_DROP(reason)        (3u + (reason))
#define MNS_CTR_EGRESS_RELOADING    21u
#define MNS_CTR_EGRESS_DROP(reason) (10u + (reason))
#define MNS_N_COUNTERS              27u
#define MNS_N_MODULES               33u

#endif /* MNS_REGS_H */
