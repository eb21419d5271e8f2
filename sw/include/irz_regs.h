#ifndef IRZ_REGS_H
#define IRZ_REGS_H

#include <stdint.h>

/* global registers */
#define IRZ_ID                0x0000u
#define IRZ_CONFIG            0x0004u
#define IRZ_STATUS            0x0008u
#define IRZ_IRQ_STATUS        0x0010u
#define IRZ_IRQ_ENABLE        0x0014u
#define IRZ_ERR_STATUS        0x0020u
#define IRZ_ERR_ADDR_LO       0x0024u
#define IRZ_ERR_ADDR_HI       0x0028u
#define IRZ_ERR_CLEAR         0x002Cu
#define IRZ_PERF_CYCLES_LO    0x0040u
#define IRZ_PERF_CYCLES_HI    0x0044u
#define IRZ_PERF_BUSY_LO      0x0048u
#define IRZ_PERF_BUSY_HI      0x004Cu

#define IRZ_ID_VALUE          0x495A0100u
#define IRZ_CONFIG_VALUE      0x04240810u

#define IRZ_CONFIG_QUEUES(v)       ((v) & 0xFFu)
#define IRZ_CONFIG_RING_SLOTS(v)   (((v) >> 8) & 0xFFu)
#define IRZ_CONFIG_READ_PORTS(v)   (((v) >> 16) & 0xFu)
#define IRZ_CONFIG_WRITE_PORTS(v)  (((v) >> 20) & 0xFu)
#define IRZ_CONFIG_BLOCK_UNITS(v)  (((v) >> 24) & 0xFFu)

#define IRZ_STATUS_BUSY       (1u << 0)
#define IRZ_STATUS_QUEUE(v)   (((v) >> 4) & 0xFu)
#define IRZ_STATUS_OPCODE(v)  (((v) >> 8) & 0xFFu)

#define IRZ_IRQ_QUEUE(q)      (1u << (q))
#define IRZ_IRQ_ERROR         (1u << 16)

#define IRZ_ERR_VALID         (1u << 0)
#define IRZ_ERR_CODE(v)       (((v) >> 4) & 0xFu)
#define IRZ_ERR_QUEUE(v)      (((v) >> 8) & 0xFu)

/* queue registers */
#define IRZ_NUM_QUEUES        16u
#define IRZ_RING_SLOTS        8u
#define IRZ_QUEUE_BASE(q)     (0x1000u + ((uint32_t)(q) << 8))

#define IRZ_Q_ENABLE          0x00u
#define IRZ_Q_WEIGHT          0x04u
#define IRZ_Q_STATUS          0x08u
#define IRZ_Q_CONTROL         0x0Cu
#define IRZ_Q_DOORBELL        0x10u
#define IRZ_Q_HEAD            0x14u
#define IRZ_Q_TAIL            0x18u
#define IRZ_Q_SEQ             0x1Cu
#define IRZ_Q_CPL_BASE_LO     0x20u
#define IRZ_Q_CPL_BASE_HI     0x24u
#define IRZ_Q_CPL_SIZE        0x28u
#define IRZ_Q_CPL_WRITE       0x2Cu
#define IRZ_Q_CPL_READ        0x30u
#define IRZ_Q_WORD_MASK       0x34u
#define IRZ_Q_WINDOW(w)       (0x80u + ((uint32_t)(w) << 2))

#define IRZ_Q_ENABLE_BIT      (1u << 0)

#define IRZ_Q_WEIGHT_MASK     0xFu
#define IRZ_Q_WEIGHT_RESET    1u

#define IRZ_Q_STATE(v)        ((v) & 0x3u)
#define IRZ_Q_STATE_DISABLED  0u
#define IRZ_Q_STATE_ENABLED   1u
#define IRZ_Q_STATE_HALTED    2u
#define IRZ_Q_STATE_ABORTING  3u
#define IRZ_Q_DROP            (1u << 8)
#define IRZ_Q_PENDING(v)      (((v) >> 16) & 0xFu)
#define IRZ_Q_RUNNING         (1u << 20)

#define IRZ_Q_CONTROL_ABORT   (1u << 0)
#define IRZ_Q_CONTROL_RESUME  (1u << 1)

#define IRZ_Q_SLOT_INDEX(v)   ((v) & 0x7u)
#define IRZ_Q_SLOT_WRAP       (1u << 3)

#define IRZ_CPL_BASE_LO_MASK  0xFFFFFFE0u
#define IRZ_CPL_SIZE_MASK     0x1FFFFu
#define IRZ_CPL_INDEX_MASK    0xFFFFu
#define IRZ_CPL_MAX_RECORDS   65536u
#define IRZ_RECORD_BYTES      32u

/* descriptor */
enum irz_opcode {
  IRZ_OP_SPMV = 1,
  IRZ_OP_SPMM = 2,
  IRZ_OP_SPGEMM = 3,
  IRZ_OP_SYMBOLIC = 4,
  IRZ_OP_CONVERT = 5,
  IRZ_OP_DOT = 6,
  IRZ_OP_AXPY = 7
};

/* SYMBOLIC has no type and accepts any value in the field */
enum irz_type {
  IRZ_TYPE_FP64 = 0,
  IRZ_TYPE_FP32 = 1,
  IRZ_TYPE_BF16 = 2,
  IRZ_TYPE_INT8 = 3
};

#define IRZ_DESC_WORDS        32u
#define IRZ_DESC_BYTES        128u

#define IRZ_FLAG_IRQ          (1u << 0)
#define IRZ_FLAG_TO_CSR       (1u << 1)

/* words 8 to 31 hold 64-bit operands; their meaning depends on the opcode */
struct irz_desc {
  uint32_t op;        /* [7:0] opcode, [11:8] type, [31:16] tag */
  uint32_t flags;
  uint32_t m;
  uint32_t k;
  uint32_t n;
  uint32_t ldb;
  uint32_t ldc;
  uint32_t reserved;
  uint64_t a_rowptr;  /* CONVERT source rowptr */
  uint64_t a_colidx;
  uint64_t a_values;
  uint64_t a_nnz;
  uint64_t b_rowptr;  /* x, dense B */
  uint64_t b_colidx;  /* DOT y */
  uint64_t b_values;  /* alpha */
  uint64_t b_nnz;     /* beta */
  uint64_t c_rowptr;  /* y, dense C, P, DOT result, CONVERT destination rowptr */
  uint64_t c_colidx;
  uint64_t c_values;
  uint64_t cap;
};

#define IRZ_DESC_OP(opcode, type, tag) \
  ((uint32_t)(opcode) | ((uint32_t)(type) << 8) | ((uint32_t)(tag) << 16))

/* completion record */
enum irz_status {
  IRZ_STATUS_OK = 0,
  IRZ_STATUS_BAD_DESCRIPTOR = 1,
  IRZ_STATUS_READ_ERROR = 2,
  IRZ_STATUS_WRITE_ERROR = 3,
  IRZ_STATUS_BOUNDS = 4,
  IRZ_STATUS_BAD_ROWPTR = 5,
  IRZ_STATUS_BAD_COLIDX = 6,
  IRZ_STATUS_OVERFLOW = 7,
  IRZ_STATUS_ABORTED = 8,
  IRZ_STATUS_RECORD_ERROR = 9 /* ERR_STATUS code only, never in a record */
};

struct irz_record {
  uint32_t seq;
  uint32_t info;      /* [15:0] tag, [19:16] status, [23:20] opcode, [24] invalid, [25] overflow, [31] phase */
  uint64_t count;
  uint64_t result;
  uint64_t err_addr;
};

#define IRZ_REC_TAG(info)      ((info) & 0xFFFFu)
#define IRZ_REC_STATUS(info)   (((info) >> 16) & 0xFu)
#define IRZ_REC_OPCODE(info)   (((info) >> 20) & 0xFu)
#define IRZ_REC_INVALID        (1u << 24)
#define IRZ_REC_OVERFLOW       (1u << 25)
#define IRZ_REC_PHASE          (1u << 31)

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct irz_desc) == IRZ_DESC_BYTES, "descriptor is 32 words");
_Static_assert(sizeof(struct irz_record) == IRZ_RECORD_BYTES, "record is 32 bytes");
#endif

#endif
