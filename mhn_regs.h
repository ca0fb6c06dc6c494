#ifndef MHN_REGS_H
#define MHN_REGS_H

#include <stdint.h>

/* SIZES */
#define MHN_SLOT_N                      32u   /* node table slots, 0-15 caching, 16-31 I/O */
#define MHN_CSLOT_N                     16u
#define MHN_LOG_N                       32u

/* REGISTER OFFSETS (APB byte addresses) */
#define MHN_APB_ADDR_W                  12u
#define MHN_REG_ID                      0x000u
#define MHN_REG_STATUS                  0x004u
#define MHN_REG_IRQ_STATUS              0x010u
#define MHN_REG_IRQ_ENABLE              0x014u
#define MHN_REG_SNP_TIMEOUT             0x020u
#define MHN_REG_WDATA_TIMEOUT           0x024u
#define MHN_REG_COMPACK_TIMEOUT         0x028u
#define MHN_REG_PULL_TIMEOUT            0x02Cu
#define MHN_REG_CREDIT_TIMEOUT          0x030u
#define MHN_REG_QUAR_THRESHOLD          0x034u
#define MHN_REG_QUAR_STATUS             0x038u
#define MHN_REG_QUAR_RELEASE            0x03Cu
#define MHN_REG_LOG_STATUS              0x040u
#define MHN_REG_LOG_POP                 0x044u
#define MHN_REG_LOG_W0                  0x050u
#define MHN_REG_LOG_W1                  0x054u
#define MHN_REG_LOG_W2                  0x058u
#define MHN_REG_LOG_W3                  0x05Cu
#define MHN_REG_CYCLE                   0x060u
#define MHN_REG_CLASS_COUNT             0x080u  /* 32 words, one per fault class */
#define MHN_REG_NODE                    0x100u  /* 32 words, one per node slot */
#define MHN_REG_NODE_FAULTS             0x180u  /* 32 words, one per node slot */
#define MHN_ID_VALUE                    0x4D484E01u

#define MHN_REG_CLASS_COUNT_N(c)        (MHN_REG_CLASS_COUNT + 4u * (uint32_t)(c))
#define MHN_REG_NODE_N(s)               (MHN_REG_NODE + 4u * (uint32_t)(s))
#define MHN_REG_NODE_FAULTS_N(s)        (MHN_REG_NODE_FAULTS + 4u * (uint32_t)(s))

/* IRQ STATUS BITS (bit numbers in IRQ_STATUS and IRQ_ENABLE) */
#define MHN_IRQ_FAULT                   0u
#define MHN_IRQ_LOG_OVERFLOW            1u
#define MHN_IRQ_AXI_WR_ERR              2u
#define MHN_IRQ_UNRECOVERABLE           3u
#define MHN_IRQ_QUARANTINE              4u
#define MHN_IRQ_RELEASE_DONE            5u
#define MHN_IRQ_W                       6u

/* NODE TABLE WORD */
#define MHN_NODE_NID_SHIFT              0u
#define MHN_NODE_NID_MASK               0x7FFu
#define MHN_NODE_VALID                  16u   /* bit number */
#define MHN_NODE_TRUSTED                17u   /* bit number */

/* STATUS */
#define MHN_STATUS_INIT_DONE            0u    /* bit number */
#define MHN_STATUS_RELEASE_BUSY         1u    /* bit number */

/* TIMEOUT DEFAULTS AND CLAMPS (cycles) */
#define MHN_TO_W                        12u
#define MHN_TO_MIN                      16u
#define MHN_TO_SNP_DEFAULT              96u
#define MHN_TO_SNP_MAX                  96u
#define MHN_TO_WDATA_DEFAULT            64u
#define MHN_TO_WDATA_MAX                64u
#define MHN_TO_COMPACK_DEFAULT          64u
#define MHN_TO_COMPACK_MAX              64u
#define MHN_TO_PULL_DEFAULT             64u
#define MHN_TO_PULL_MAX                 64u
#define MHN_TO_CREDIT_DEFAULT           512u
#define MHN_TO_CREDIT_MAX               1024u
#define MHN_TO_MASK                     0xFFFu
#define MHN_QUAR_THRESHOLD_DEFAULT      8u
#define MHN_QUAR_THRESHOLD_MASK         0xFFu

/* QUARANTINE RELEASE */
#define MHN_QUAR_RELEASE_SLOT_MASK      0x1Fu

/* LOG STATUS */
#define MHN_LOG_STATUS_COUNT_SHIFT      0u
#define MHN_LOG_STATUS_COUNT_MASK       0x3Fu
#define MHN_LOG_STATUS_OVERFLOW         8u    /* bit number, write 1 to clear */
#define MHN_LOG_STATUS_OVFCOUNT_SHIFT   16u
#define MHN_LOG_STATUS_OVFCOUNT_MASK    0xFFFFu

/* NODE FAULT COUNTERS */
#define MHN_NODE_FAULTS_MASK            0xFFFFu

/* LOG RECORD WORD 0 */
#define MHN_LOG_W0_CLASS_SHIFT          0u
#define MHN_LOG_W0_CLASS_MASK           0x1Fu
#define MHN_LOG_W0_TRK_VALID            7u    /* bit number */
#define MHN_LOG_W0_TRK_SHIFT            8u
#define MHN_LOG_W0_TRK_MASK             0x7Fu
#define MHN_LOG_W0_OPCODE_SHIFT         15u
#define MHN_LOG_W0_OPCODE_MASK          0x7Fu
#define MHN_LOG_W0_LINE_HI_SHIFT        22u   /* PA[47:38] */
#define MHN_LOG_W0_LINE_HI_MASK         0x3FFu

/* LOG RECORD WORD 1 */
#define MHN_LOG_W1_TXNID_SHIFT          0u
#define MHN_LOG_W1_TXNID_MASK           0xFFFu
#define MHN_LOG_W1_SRC_NID_SHIFT        12u
#define MHN_LOG_W1_SRC_NID_MASK         0x7FFu
#define MHN_LOG_W1_SRC_VALID            23u   /* bit number */
#define MHN_LOG_W1_REPEAT_SHIFT         24u   /* further faults merged, saturating */
#define MHN_LOG_W1_REPEAT_MASK          0xFFu

/* Word 2 holds PA[37:6] and word 3 the cycle the record was written. */
#define MHN_LOG_PA(w0, w2) \
  (((uint64_t)(((w0) >> MHN_LOG_W0_LINE_HI_SHIFT) & MHN_LOG_W0_LINE_HI_MASK) << 38) | \
   ((uint64_t)(uint32_t)(w2) << 6))

/* FAULT CLASSES (syndrome log and counters) */
#define MHN_FC_W                        5u
#define MHN_FC_NONE                     0u
#define MHN_FC_BAD_OPCODE               1u
#define MHN_FC_BAD_ATTR                 2u
#define MHN_FC_BAD_STASH                3u
#define MHN_FC_UNKNOWN_SRC              4u
#define MHN_FC_BAD_ADDR                 5u
#define MHN_FC_NO_CREDIT                6u
#define MHN_FC_CREDIT_UNUSED            7u
#define MHN_FC_QUARANTINED              8u
#define MHN_FC_UNEXP_RSP                9u
#define MHN_FC_UNEXP_DAT                10u
#define MHN_FC_DUP_COMPACK              11u
#define MHN_FC_DUP_SNPRESP              12u
#define MHN_FC_DIRTY_CLAIM              13u
#define MHN_FC_BAD_DATAPULL             14u
#define MHN_FC_SNP_TIMEOUT              15u
#define MHN_FC_WDATA_TIMEOUT            16u
#define MHN_FC_COMPACK_TIMEOUT          17u
#define MHN_FC_PULL_TIMEOUT             18u
#define MHN_FC_AXI_RD_ERR               19u
#define MHN_FC_AXI_WR_ERR               20u
#define MHN_FC_AXI_WR_LOST              21u
#define MHN_FC_OWNER_LOST               22u
#define MHN_FC_QUARANTINE               23u
#define MHN_FC_WRONG_LANE               24u
#define MHN_FC_BAD_TGT                  25u

#endif
