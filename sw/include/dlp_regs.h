#ifndef DLP_REGS_H
#define DLP_REGS_H

#include <stdint.h>

/* global registers */
#define DLP_ID              0x000u
#define DLP_VERSION         0x004u
#define DLP_CONFIG          0x008u
#define DLP_OMS_OFFSET_BG1  0x020u
#define DLP_OMS_OFFSET_BG2  0x024u
#define DLP_MEM_LATENCY     0x028u
#define DLP_CPI_BG1         0x02Cu
#define DLP_CPI_BG2         0x030u
#define DLP_PACK_CTRL       0x034u
#define DLP_IRQ_STATUS      0x040u
#define DLP_IRQ_ENABLE      0x044u
#define DLP_ERR_STATUS      0x048u
#define DLP_ERR_HEAD0       0x04Cu
#define DLP_ERR_HEAD1       0x050u
#define DLP_ERR_POP         0x054u

#define DLP_ID_VALUE        0x444C5043u
#define DLP_VERSION_VALUE   0x00010001u

/* ring registers */
#define DLP_Q_HI            0x100u
#define DLP_Q_LO            0x140u

#define DLP_Q_BASE          0x00u
#define DLP_Q_SIZE          0x04u
#define DLP_Q_DB            0x08u
#define DLP_Q_PROD          0x0Cu
#define DLP_Q_FETCH         0x10u
#define DLP_Q_DONE          0x14u
#define DLP_Q_ABORT         0x18u
#define DLP_Q_STATUS        0x1Cu

#define DLP_Q_HI_BASE       (DLP_Q_HI + DLP_Q_BASE)
#define DLP_Q_HI_SIZE       (DLP_Q_HI + DLP_Q_SIZE)
#define DLP_Q_HI_DB         (DLP_Q_HI + DLP_Q_DB)
#define DLP_Q_HI_PROD       (DLP_Q_HI + DLP_Q_PROD)
#define DLP_Q_HI_FETCH      (DLP_Q_HI + DLP_Q_FETCH)
#define DLP_Q_HI_DONE       (DLP_Q_HI + DLP_Q_DONE)
#define DLP_Q_HI_ABORT      (DLP_Q_HI + DLP_Q_ABORT)
#define DLP_Q_HI_STATUS     (DLP_Q_HI + DLP_Q_STATUS)

#define DLP_Q_LO_BASE       (DLP_Q_LO + DLP_Q_BASE)
#define DLP_Q_LO_SIZE       (DLP_Q_LO + DLP_Q_SIZE)
#define DLP_Q_LO_DB         (DLP_Q_LO + DLP_Q_DB)
#define DLP_Q_LO_PROD       (DLP_Q_LO + DLP_Q_PROD)
#define DLP_Q_LO_FETCH      (DLP_Q_LO + DLP_Q_FETCH)
#define DLP_Q_LO_DONE       (DLP_Q_LO + DLP_Q_DONE)
#define DLP_Q_LO_ABORT      (DLP_Q_LO + DLP_Q_ABORT)
#define DLP_Q_LO_STATUS     (DLP_Q_LO + DLP_Q_STATUS)

#define DLP_RING_SIZE_MAX   1024u
#define DLP_RING_SLOT_BYTES 64u

/* register fields */
#define DLP_CONFIG_LANES(v)         ((v) & 0xFFFFu)
#define DLP_CONFIG_READ_BURSTS(v)   (((v) >> 16) & 0xFFu)
#define DLP_CONFIG_ENCODER          (1u << 24)

#define DLP_OMS_OFFSET_MASK         0xFu
#define DLP_MEM_LATENCY_MASK        0xFFFFu
#define DLP_CPI_MASK                0xFFFFu

#define DLP_PACK_CTRL_EN            (1u << 0)

#define DLP_IRQ_HI                  (1u << 0)
#define DLP_IRQ_LO                  (1u << 1)
#define DLP_IRQ_ERR                 (1u << 2)

#define DLP_ERR_STATUS_COUNT(v)     ((v) & 0x1Fu)
#define DLP_ERR_STATUS_OVERFLOW     (1u << 8)

#define DLP_ERR_HEAD0_CODE(v)       ((v) & 0xFu)
#define DLP_ERR_HEAD0_RING_HI       (1u << 4)
#define DLP_ERR_HEAD0_CHANNEL(v)    (((v) >> 5) & 0x7u)
#define DLP_ERR_HEAD0_TAG(v)        (((v) >> 8) & 0xFFu)
#define DLP_ERR_HEAD0_AXI_ID(v)     (((v) >> 16) & 0xFu)
#define DLP_ERR_HEAD0_VALID         (1u << 31)

#define DLP_ERR_CHANNEL_NONE        0u
#define DLP_ERR_CHANNEL_READ        1u
#define DLP_ERR_CHANNEL_WRITE       2u

#define DLP_ERR_AXI_READ            1u
#define DLP_ERR_AXI_WRITE           2u
#define DLP_ERR_RECORD_WRITE        3u
#define DLP_ERR_RING_OVERFLOW       4u
#define DLP_ERR_RING_BUSY           5u
#define DLP_ERR_APB_UNMAPPED        6u
#define DLP_ERR_ABORT_DROPPED       7u
#define DLP_ERR_DESCRIPTOR          8u
#define DLP_ERR_LATE_COMPLETION     9u

#define DLP_Q_BASE_MASK             0xFFFFFFC0u
#define DLP_Q_SIZE_MASK             0x7FFu
#define DLP_Q_DB_MASK               0x7FFu
#define DLP_Q_INDEX_MASK            0x3FFu
#define DLP_Q_ABORT_TAG_MASK        0xFFu
#define DLP_Q_STATUS_PENDING(v)     ((v) & 0x7FFu)
#define DLP_Q_STATUS_RUNNING        (1u << 16)

/* AXI IDs */
#define DLP_ARID_DESC               0u
#define DLP_ARID_LLR_LO             1u
#define DLP_ARID_LLR_HI             2u
#define DLP_ARID_HARQ_LO            3u
#define DLP_ARID_HARQ_HI            4u
#define DLP_ARID_ENC_LO             5u
#define DLP_ARID_ENC_HI             6u

#define DLP_AWID_RECORD             0u
#define DLP_AWID_HARQ_LO            1u
#define DLP_AWID_HARQ_HI            2u
#define DLP_AWID_OUT_LO             3u
#define DLP_AWID_OUT_HI             4u
#define DLP_AWID_ENC_LO             5u
#define DLP_AWID_ENC_HI             6u

/* descriptor */
#define DLP_OP_DECODE               0x01u
#define DLP_OP_ENCODE               0x02u

#define DLP_DESC_W0_OPCODE(v)       ((uint32_t)(v) & 0xFFu)
#define DLP_DESC_W0_TAG(v)          (((uint32_t)(v) & 0xFFu) << 8)
#define DLP_DESC_W0_BG2             (1u << 16)
#define DLP_DESC_W0_RV(v)           (((uint32_t)(v) & 0x3u) << 17)
#define DLP_DESC_W0_QM(v)           (((uint32_t)(v) & 0xFu) << 19)
#define DLP_DESC_W0_HARQ_COMBINE    (1u << 23)
#define DLP_DESC_W0_HARQ_WRITE      (1u << 24)
#define DLP_DESC_W0_FENCE           (1u << 25)
#define DLP_DESC_W0_DONE            (1u << 31)

#define DLP_DESC_W1_Z(v)            ((uint32_t)(v) & 0x1FFu)
#define DLP_DESC_W1_MAX_IT(v)       (((uint32_t)(v) & 0x1Fu) << 16)
#define DLP_DESC_W1_C(v)            (((uint32_t)(v) & 0xFFu) << 24)

#define DLP_DESC_W2_TBS(v)          ((uint32_t)(v) & 0x1FFFFFu)

#define DLP_DESC_W3_KP(v)           ((uint32_t)(v) & 0x3FFFu)
#define DLP_DESC_W3_NCB(v)          (((uint32_t)(v) & 0x7FFFu) << 16)

#define DLP_DESC_W4_E0(v)           ((uint32_t)(v) & 0xFFFFFFu)
#define DLP_DESC_W4_E0_COUNT(v)     (((uint32_t)(v) & 0xFFu) << 24)

#define DLP_DESC_W5_E1(v)           ((uint32_t)(v) & 0xFFFFFFu)

/* words are little endian, word 0 at the slot address; an encode reads its
   transport block at src_addr and writes its bit stream at out_addr */
struct dlp_desc {
  uint32_t word0;
  uint32_t word1;
  uint32_t tbs;
  uint32_t word3;
  uint32_t word4;
  uint32_t e1;
  uint32_t budget;
  uint32_t reserved7;
  uint32_t src_addr;
  uint32_t harq_in_addr;
  uint32_t harq_out_addr;
  uint32_t out_addr;
  uint32_t status_addr;
  uint32_t reserved13;
  uint32_t reserved14;
  uint32_t reserved15;
};

/* job record, written over the descriptor slot */
#define DLP_REC_OPCODE(v)           ((v) & 0xFFu)
#define DLP_REC_TAG(v)              (((v) >> 8) & 0xFFu)
#define DLP_REC_TB_CRC_PASS         (1u << 16)
#define DLP_REC_AXI_ERROR           (1u << 17)
#define DLP_REC_ABORTED             (1u << 18)
#define DLP_REC_DESC_ERROR          (1u << 19)
#define DLP_REC_BUDGET_HIT          (1u << 20)
#define DLP_REC_BUDGET_OVERRUN      (1u << 21)
#define DLP_REC_TB_CRC_NA           (1u << 22)
#define DLP_REC_DONE                (1u << 31)
#define DLP_REC_CAP(v)              ((v) & 0x1Fu)

struct dlp_job_rec {
  uint32_t word0;
  uint32_t cycles;
  uint32_t cap;
  uint32_t zero[13];
};

/* code-block record, one word per code block at status_addr */
#define DLP_CB_CRC_PASS             (1u << 0)
#define DLP_CB_CRC_NA               (1u << 1)
#define DLP_CB_EARLY_TERM           (1u << 2)
#define DLP_CB_BUDGET_HIT           (1u << 3)
#define DLP_CB_READ_ERROR           (1u << 4)
#define DLP_CB_HARQ_SUPPRESSED      (1u << 5)
#define DLP_CB_DONE                 (1u << 6)
#define DLP_CB_ITERATIONS(v)        (((v) >> 8) & 0x1Fu)
#define DLP_CB_CAP(v)               (((v) >> 16) & 0x1Fu)

/* static cap constants, in cycles */
#define DLP_CAP_DESC_OVH            24u
#define DLP_CAP_FE_OVH              32u
#define DLP_CAP_SWAP_OVH            32u
#define DLP_CAP_TAIL_OVH            48u
#define DLP_CAP_INT_OVH             256u
#define DLP_CAP_STAGE_BEATS         128u

/* encode static cost constants, in cycles */
#define DLP_ENC_PAR_OVH             64u
#define DLP_ENC_CB_OVH              64u
#define DLP_ENC_PRE_OVH             16u
#define DLP_ENC_NNZ_BG1             316u
#define DLP_ENC_NNZ_BG2             197u

#endif
