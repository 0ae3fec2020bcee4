#ifndef SMN_REGS_H
#define SMN_REGS_H

#include <stdint.h>

/* ID, block code and version */
#define SMN_ID_VALUE       0x534d4e01u
#define SMN_ID_BLOCK_CODE  0x534d4eu
#define SMN_VERSION_MAJOR  0u
#define SMN_VERSION_MINOR  1u

#define SMN_ID_BLOCK_SHIFT 8u
#define SMN_ID_BLOCK_MASK  0xffffff00u
#define SMN_ID_MAJOR_SHIFT 4u
#define SMN_ID_MAJOR_MASK  0x000000f0u
#define SMN_ID_MINOR_SHIFT 0u
#define SMN_ID_MINOR_MASK  0x0000000fu
#define SMN_ID_BLOCK(v)    (((v) & SMN_ID_BLOCK_MASK) >> SMN_ID_BLOCK_SHIFT)
#define SMN_ID_MAJOR(v)    (((v) & SMN_ID_MAJOR_MASK) >> SMN_ID_MAJOR_SHIFT)
#define SMN_ID_MINOR(v)    (((v) & SMN_ID_MINOR_MASK) >> SMN_ID_MINOR_SHIFT)

/* register offsets */
#define SMN_REG_ID             0x000u
#define SMN_REG_BUILD          0x004u
#define SMN_REG_CTRL           0x008u
#define SMN_REG_STATUS         0x00cu
#define SMN_REG_RING_BASE_LO   0x010u
#define SMN_REG_RING_BASE_HI   0x014u
#define SMN_REG_RING_SIZE      0x018u
#define SMN_REG_RING_HEAD      0x01cu
#define SMN_REG_RING_TAIL      0x020u
#define SMN_REG_RETRY_LIMIT    0x024u
#define SMN_REG_WATCHDOG       0x028u
#define SMN_REG_AXI_TIMEOUT    0x02cu
#define SMN_REG_IRQ_STATUS     0x030u
#define SMN_REG_IRQ_ENABLE     0x034u
#define SMN_REG_COAL_COUNT     0x038u
#define SMN_REG_COAL_TIMEOUT   0x03cu
#define SMN_REG_LAST_STATUS    0x040u
#define SMN_REG_LAST_TAG       0x044u
#define SMN_REG_JOBS_DONE      0x048u
#define SMN_REG_SAT_TOTAL      0x04cu
#define SMN_REG_ECC_CORR       0x050u
#define SMN_REG_ECC_ADDR       0x054u
#define SMN_REG_ARRAY_BUSY     0x058u
#define SMN_REG_GEMM_CYCLES    0x05cu
#define SMN_REG_JOB_CYCLES     0x060u
#define SMN_REG_FAULT_COUNT    0x080u
#define SMN_REG_FAULT_SEL      0x084u
#define SMN_REG_FAULT_INFO     0x088u
#define SMN_REG_FAULT_ADDR_LO  0x08cu
#define SMN_REG_FAULT_ADDR_HI  0x090u
#define SMN_REG_FAULT_JOB      0x094u
#define SMN_REG_FAULT_ACK      0x098u
#define SMN_REG_FAULT_LOST     0x09cu
#define SMN_REG_FAULT_DROPPED  0x0a0u

/* reset values */
#define SMN_RETRY_LIMIT_RESET 2u
#define SMN_WATCHDOG_RESET    0u
#define SMN_AXI_TIMEOUT_RESET 4096u
#define SMN_COAL_COUNT_RESET  1u

/* BUILD */
#define SMN_BUILD_NUM_PE(v)     ((v) & 0xffu)
#define SMN_BUILD_PE_MULTS(v)   (((v) >> 8) & 0xffu)
#define SMN_BUILD_SPAD_DEPTH(v) (((v) >> 16) & 0xffffu)

/* CTRL */
#define SMN_CTRL_ENABLE       (1u << 0)
#define SMN_CTRL_ENGINE_RESET (1u << 1)
#define SMN_CTRL_ABORT        (1u << 2)

/* STATUS */
#define SMN_STAT_SWEEP_DONE (1u << 0)
#define SMN_STAT_BUSY       (1u << 1)
#define SMN_STAT_HALTED     (1u << 2)
#define SMN_STAT_RESETTING  (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define SMN_IRQ_DONE  (1u << 0)
#define SMN_IRQ_FAULT (1u << 1)

/* ring registers */
#define SMN_RING_BASE_LO_MASK 0xffffffc0u
#define SMN_RING_BASE_HI_MASK 0xffu
#define SMN_RING_INDEX_MASK   0xffffu
#define SMN_COAL_COUNT_MASK   0xffffu
#define SMN_RETRY_LIMIT_MASK  0xffu

/* LAST_STATUS */
#define SMN_LAST_STATUS(v)     ((v) & 0xffu)
#define SMN_LAST_RETRIES(v)    (((v) >> 8) & 0xffu)
#define SMN_LAST_FAULT_CODE(v) (((v) >> 16) & 0xffu)
#define SMN_LAST_FAULT_UNIT(v) (((v) >> 24) & 0xfu)

/* fault log */
#define SMN_FAULT_LOG_DEPTH       16u
#define SMN_FAULT_SEL_MASK        0xfu
#define SMN_FAULT_INFO_UNIT(v)    ((v) & 0xfu)
#define SMN_FAULT_INFO_CLASS(v)   (((v) >> 4) & 0x7u)
#define SMN_FAULT_INFO_SECONDARY  (1u << 7)
#define SMN_FAULT_INFO_CODE(v)    (((v) >> 8) & 0xffu)
#define SMN_FAULT_INFO_ATTEMPT(v) (((v) >> 16) & 0xffu)
#define SMN_FAULT_INFO_VALID      (1u << 31)
#define SMN_FAULT_ADDR_HI_MASK    0xffu

/* the log is full when FAULT_COUNT - FAULT_ACK reaches the depth */
#define SMN_FAULT_LOG_FULL(count, ack) ((uint32_t)((count) - (ack)) >= SMN_FAULT_LOG_DEPTH)

/* error rewrite, distinct words per attempt */
#define SMN_ERW_DEPTH 8u

/* ring slot, byte offsets */
#define SMN_RING_SLOT_BYTES 64u
#define SMN_SLOT_DESC       0u
#define SMN_SLOT_RECORD     32u

/* descriptor, byte offsets within the slot */
#define SMN_DESC_TAG     0x00u
#define SMN_DESC_PROG_LO 0x04u
#define SMN_DESC_PROG_HI 0x08u
#define SMN_DESC_MASK_LO 0x0cu
#define SMN_DESC_MASK_HI 0x10u
#define SMN_DESC_SHAPE   0x14u
#define SMN_DESC_WIDTH   0x18u
#define SMN_DESC_FLAGS   0x1cu
#define SMN_DESC_BYTES   32u

#define SMN_DESC_PROG_HI_ADDR(addr_hi, length) (((uint32_t)(addr_hi) & 0xffu) | ((uint32_t)(length) << 16))
#define SMN_DESC_MASK_HI_ADDR(addr_hi)         ((uint32_t)(addr_hi) & 0xffu)
#define SMN_DESC_SHAPE_VALUE(seq, heads)       (((uint32_t)(seq) & 0x3ffu) | (((uint32_t)(heads) & 0x1fu) << 16))
#define SMN_DESC_WIDTH_VALUE(hidden, ffn)      (((uint32_t)(hidden) & 0x7ffu) | (((uint32_t)(ffn) & 0x1fffu) << 16))
#define SMN_MASK_BYTES                         64u

/* job size limits */
#define SMN_SEQ_MIN     8u
#define SMN_SEQ_MAX     512u
#define SMN_HIDDEN_MIN  64u
#define SMN_HIDDEN_MAX  1024u
#define SMN_HIDDEN_STEP 64u
#define SMN_HEADS_MAX   16u
#define SMN_FFN_MAX     4096u

/* completion record, byte offsets within the slot */
#define SMN_REC_INFO      0x20u
#define SMN_REC_TAG       0x24u
#define SMN_REC_SAT_COUNT 0x28u
#define SMN_REC_CYCLES    0x2cu
#define SMN_REC_ADDR_LO   0x30u
#define SMN_REC_ADDR_HI   0x34u
#define SMN_REC_BYTES     32u

#define SMN_REC_STATUS(v)      ((v) & 0xffu)
#define SMN_REC_RETRIES(v)     (((v) >> 8) & 0xffu)
#define SMN_REC_FAULT_CODE(v)  (((v) >> 16) & 0xffu)
#define SMN_REC_FAULT_UNIT(v)  (((v) >> 24) & 0xfu)
#define SMN_REC_FAULT_CLASS(v) (((v) >> 28) & 0x7u)
#define SMN_REC_WRITTEN        (1u << 31)

/* job status */
#define SMN_STATUS_NONE         0x00u
#define SMN_STATUS_OK           0x01u
#define SMN_STATUS_FAILED       0x02u
#define SMN_STATUS_REJECTED     0x03u
#define SMN_STATUS_ABORTED      0x04u
#define SMN_STATUS_ENGINE_FAULT 0x05u
#define SMN_STATUS_ENGINE_RESET 0x06u

/* instructions */
#define SMN_INSTR_BYTES   64u
#define SMN_OP_LOAD       0x01u
#define SMN_OP_STORE      0x02u
#define SMN_OP_LOAD_PARAM 0x03u
#define SMN_OP_GEMM       0x10u
#define SMN_OP_QK         0x11u
#define SMN_OP_AV         0x12u
#define SMN_OP_SOFTMAX    0x20u
#define SMN_OP_LAYERNORM  0x21u
#define SMN_OP_BOUNDARY   0x30u
#define SMN_OP_END        0x3fu

#define SMN_INSTR_WORD0(opcode, flags) (((uint32_t)(opcode) & 0xffu) | (((uint32_t)(flags) & 0xffu) << 8))
#define SMN_FLAG_GELU                  (1u << 0)
#define SMN_FLAG_RESIDUAL              (1u << 1)

/* weight block header, byte offsets */
#define SMN_BLOCK_LENGTH       0x00u
#define SMN_BLOCK_TAG          0x04u
#define SMN_BLOCK_CRC          0x08u
#define SMN_BLOCK_HEADER_BYTES 32u
#define SMN_BLOCK_TAG_VALUE(index, weight_tag) (((uint32_t)(index) & 0xffffu) | ((uint32_t)(weight_tag) << 16))

/* scratchpad addresses */
#define SMN_SPAD_ADDR_BITS   21u
#define SMN_SPAD_PARAM       (1u << 20)
#define SMN_SPAD_GROUP(addr) (((addr) >> 17) & 0x7u)
#define SMN_SPAD_ROW(addr)   (((addr) >> 6) & 0x7ffu)
#define SMN_SPAD_LANE(addr)  (((addr) >> 3) & 0x7u)
#define SMN_SPAD_GROUP_BYTES 0x20000u
#define SMN_ACT_GROUP_FIRST  2u
#define SMN_PARAM_BYTES      0x4000u
#define SMN_PARAM_GELU       0x0000u
#define SMN_PARAM_EXP        0x0100u
#define SMN_PARAM_FREE       0x0200u
#define SMN_TABLE_BYTES      256u

/* event classes, bits [6:4] of the code */
#define SMN_CLASS_OF(code)  (((code) >> 4) & 0x7u)
#define SMN_CLASS_CORRECTED 0u
#define SMN_CLASS_LOGGED    1u
#define SMN_CLASS_JOB       2u
#define SMN_CLASS_JOB_FINAL 3u
#define SMN_CLASS_ENGINE    4u

/* event codes */
#define SMN_EV_NONE         0x00u
#define SMN_EV_ECC_SINGLE   0x01u
#define SMN_EV_SATURATION   0x02u
#define SMN_EV_SCRUB_DOUBLE 0x10u
#define SMN_EV_ECC_DOUBLE   0x20u
#define SMN_EV_PSUM_PARITY  0x21u
#define SMN_EV_CRC_MISMATCH 0x22u
#define SMN_EV_TAG_MISMATCH 0x23u
#define SMN_EV_RD_SLVERR    0x24u
#define SMN_EV_RD_DECERR    0x25u
#define SMN_EV_WR_SLVERR    0x26u
#define SMN_EV_WR_DECERR    0x27u
#define SMN_EV_WATCHDOG     0x28u
#define SMN_EV_BAD_DESC     0x30u
#define SMN_EV_BAD_INSTR    0x31u
#define SMN_EV_NO_FIT       0x32u
#define SMN_EV_MASK_EMPTY   0x33u
#define SMN_EV_NOT_BUILT    0x34u
#define SMN_EV_AXI_TIMEOUT  0x40u
#define SMN_EV_RECORD_ERR   0x41u
#define SMN_EV_RESET_FAULT  0x42u

/* unit identifiers */
#define SMN_UNIT_REGS      0u
#define SMN_UNIT_CMDQ      1u
#define SMN_UNIT_CMDPROC   2u
#define SMN_UNIT_DMA       3u
#define SMN_UNIT_SPAD      4u
#define SMN_UNIT_ARRAY     5u
#define SMN_UNIT_ACCUM     6u
#define SMN_UNIT_REQUANT   7u
#define SMN_UNIT_SOFTMAX   8u
#define SMN_UNIT_LAYERNORM 9u
#define SMN_UNIT_ERRMGR    10u
#define SMN_UNIT_SCRUBBER  11u

#endif
