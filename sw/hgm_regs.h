/* Hingham-SpMM register map */

#ifndef HGM_REGS_H
#define HGM_REGS_H

#include <stdint.h>

/* Global registers */
#define HGM_ID                 0x0000u /* RO  magic, version, instance */
#define HGM_BUILD              0x0004u /* RO  build sizes */
#define HGM_CTRL               0x0008u /* RW  global control */
#define HGM_STATUS             0x000Cu /* RO  global status */
#define HGM_ERR_STATUS         0x0010u /* W1C unexpected-ID errors */
#define HGM_IRQ_SUMMARY        0x0014u /* RO  per-queue pending and enabled causes */

#define HGM_ID_MAGIC           0x4847u
#define HGM_ID_MAGIC_SHIFT     16
#define HGM_ID_VERSION_SHIFT   8
#define HGM_ID_VERSION_MASK    0xFFu
#define HGM_ID_VERSION         0x01u
#define HGM_ID_INSTANCE_MASK   0x7u

#define HGM_BUILD_QUEUES_MASK      0x1Fu /* bits 4:0, number of queues */
#define HGM_BUILD_SLOTS_LOG_SHIFT  8     /* bits 11:8, log2 return-buffer slots */
#define HGM_BUILD_TAGS_LOG_SHIFT   12    /* bits 15:12, log2 tags */
#define HGM_BUILD_ACC_LOG_SHIFT    16    /* bits 19:16, log2 accumulator vectors */
#define HGM_BUILD_CHUNKS_LOG_SHIFT 20    /* bits 23:20, log2 CSR chunks */
#define HGM_BUILD_LOG_MASK         0xFu

#define HGM_CTRL_QUIESCE       (1u << 0)
#define HGM_STATUS_QUIESCED    (1u << 0)
#define HGM_STATUS_IDLE        (1u << 1)
#define HGM_ERR_GATHER_ID      (1u << 0)
#define HGM_ERR_MEM_ID         (1u << 1)

/* Per-queue registers */
#define HGM_QUEUE_BASE         0x1000u
#define HGM_QUEUE_STRIDE       0x0100u
#define HGM_Q(q, reg)          (HGM_QUEUE_BASE + (uint32_t)(q) * HGM_QUEUE_STRIDE + (reg))

#define HGM_Q_RING_BASE_LO     0x00u /* RW* descriptor ring base, 64-byte aligned */
#define HGM_Q_RING_BASE_HI     0x04u /* RW* */
#define HGM_Q_RING_SIZE        0x08u /* RW* log2 of ring entries, 0 to 15 */
#define HGM_Q_CPL_BASE_LO      0x0Cu /* RW* completion ring base, 16-byte aligned */
#define HGM_Q_CPL_BASE_HI      0x10u /* RW* */
#define HGM_Q_DOORBELL         0x14u /* RW  free-running tail index, bits 15:0 */
#define HGM_Q_HEAD             0x18u /* RO  completed index, bits 15:0 */
#define HGM_Q_FETCH            0x1Cu /* RO  fetch index, bits 15:0 */
#define HGM_Q_CTRL             0x20u /* RW  enable, W1S resume and reset */
#define HGM_Q_STATE            0x24u /* RO  state and flags */
#define HGM_Q_WEIGHT           0x28u /* RW  arbitration weight, bits 7:0 */
#define HGM_Q_QUANTUM          0x2Cu /* RW  beats per weight unit, bits 7:0 */
#define HGM_Q_CAP_BEATS        0x30u /* RW  outstanding gather beats, bits 15:0 */
#define HGM_Q_CAP_SLOTS        0x34u /* RW  return-buffer slots, bits 15:0 */
#define HGM_Q_CAP_ACC          0x38u /* RW  accumulator vectors, bits 15:0 */
#define HGM_Q_CAP_CHUNKS       0x3Cu /* RW  CSR chunks, bits 15:0 */
#define HGM_Q_INT_STATUS       0x40u /* W1C interrupt causes */
#define HGM_Q_INT_ENABLE       0x44u /* RW  interrupt enables */
#define HGM_Q_FAULT_CODE       0x48u /* RO  code 7:0, descriptor index 31:16 */
#define HGM_Q_FAULT_ROW        0x4Cu /* RO  row of the fault */
#define HGM_Q_FAULT_NNZ        0x50u /* RO  nonzero index of the fault */
#define HGM_Q_CNT_JOBS         0x54u /* RO  completion records written */
#define HGM_Q_CNT_BEATS        0x58u /* RO  gather beats returned */
#define HGM_Q_CNT_FAULTS       0x5Cu /* RO  fault records written */

#define HGM_Q_WINDOW(w, reg)   (0x80u + (uint32_t)(w) * 0x20u + (reg))
#define HGM_W_BASE_LO          0x00u /* RW* table base, 4-byte aligned */
#define HGM_W_BASE_HI          0x04u /* RW* */
#define HGM_W_ROWS             0x08u /* RW* table row count */
#define HGM_W_STRIDE           0x0Cu /* RW* row stride in bytes, bits 23:0 */
#define HGM_W_FORMAT           0x10u /* RW* dimension, format, valid */

#define HGM_W_FORMAT_DIM_MASK  0x7FFu /* bits 10:0 */
#define HGM_W_FORMAT_FMT_SHIFT 16     /* bits 17:16 */
#define HGM_W_FORMAT_VALID     (1u << 31)

#define HGM_Q_CTRL_ENABLE      (1u << 0)
#define HGM_Q_CTRL_RESUME      (1u << 1)
#define HGM_Q_CTRL_RESET       (1u << 2)

#define HGM_Q_STATE_MASK       0x7u
#define HGM_Q_STATE_IDLE       (1u << 8)
#define HGM_Q_STATE_DB_DROPPED (1u << 9) /* W1C through the INT_STATUS bit */

#define HGM_INT_COMPLETE       (1u << 0)
#define HGM_INT_FAULT          (1u << 1)
#define HGM_INT_DOORBELL       (1u << 2)
#define HGM_INT_RESET_DONE     (1u << 3)

/* Queue states */
#define HGM_QSTATE_DISABLED    0u
#define HGM_QSTATE_ACTIVE      1u
#define HGM_QSTATE_ABORTING    2u
#define HGM_QSTATE_FAULTED     3u
#define HGM_QSTATE_RESETTING   4u

/* Element and output formats, modes */
#define HGM_FMT_FP32           0u
#define HGM_FMT_BF16           1u
#define HGM_FMT_FP16           2u
#define HGM_FMT_INT8           3u
#define HGM_OUT_FP32           0u
#define HGM_OUT_BF16           1u
#define HGM_MODE_SUM           0u
#define HGM_MODE_MEAN          1u
#define HGM_MODE_MAX           2u

/* Fault codes */
#define HGM_FAULT_NONE           0x00u
#define HGM_FAULT_DESC_MODE      0x01u
#define HGM_FAULT_DESC_WINDOW    0x02u
#define HGM_FAULT_DESC_ALIGN     0x03u
#define HGM_FAULT_DESC_RANGE     0x04u
#define HGM_FAULT_DESC_CAP       0x05u
#define HGM_FAULT_ROWPTR_ORDER   0x10u
#define HGM_FAULT_INDEX_RANGE    0x11u
#define HGM_FAULT_DESC_READ      0x20u
#define HGM_FAULT_CSR_READ       0x21u
#define HGM_FAULT_GATHER_SLVERR  0x22u
#define HGM_FAULT_GATHER_DECERR  0x23u
#define HGM_FAULT_WRITE_RESP     0x24u
#define HGM_FAULT_ADDR_CHECK     0x30u

/* Reset values */
#define HGM_DEFAULT_WEIGHT     1u
#define HGM_DEFAULT_QUANTUM    8u

/* Descriptor, 64 bytes, little endian */
typedef struct {
  uint32_t control;     /* mode 1:0, weighted 2, out format 3, window 5:4, job tag 31:16 */
  uint32_t rows;        /* CSR row count */
  uint64_t rowptr_addr; /* rows + 1 unsigned 32-bit offsets, 4-byte aligned */
  uint64_t col_addr;    /* unsigned 32-bit column indices, 4-byte aligned */
  uint64_t val_addr;    /* binary32 values, 4-byte aligned */
  uint64_t out_addr;    /* output rows, 4-byte aligned */
  uint32_t out_stride;  /* bytes between output rows, multiple of 4 */
  uint32_t reserved[5]; /* must be zero */
} hgm_desc_t;

#define HGM_DESC_MODE_MASK     0x3u
#define HGM_DESC_WEIGHTED      (1u << 2)
#define HGM_DESC_OUT_BF16      (1u << 3)
#define HGM_DESC_WINDOW_SHIFT  4
#define HGM_DESC_WINDOW_MASK   0x3u
#define HGM_DESC_TAG_SHIFT     16

/* Completion record, 16 bytes */
typedef struct {
  uint32_t status;      /* job tag 15:0, fault code 23:16, instance 26:24, valid 31 */
  uint32_t desc_index;  /* descriptor index 15:0, queue 19:16 */
  uint32_t fault_row;   /* row of the fault, zero on success */
  uint32_t fault_nnz;   /* nonzero index of the fault, zero on success */
} hgm_cpl_t;

#define HGM_CPL_CODE_SHIFT     16
#define HGM_CPL_INSTANCE_SHIFT 24
#define HGM_CPL_VALID          (1u << 31)
#define HGM_CPL_QUEUE_SHIFT    16

#endif
