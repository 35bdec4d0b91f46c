#ifndef MK_EMB_REGS_H
#define MK_EMB_REGS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
#define MK_EMB_STATIC_ASSERT(condition, message) static_assert(condition, message)
extern "C" {
#else
#define MK_EMB_STATIC_ASSERT(condition, message) _Static_assert(condition, message)
#endif

/* register offsets */
#define MK_EMB_REG_ID 0x0000u
#define MK_EMB_REG_CONTROL 0x0004u
#define MK_EMB_REG_STATUS 0x0008u
#define MK_EMB_REG_SQ_BASE_LO 0x0010u
#define MK_EMB_REG_SQ_BASE_HI 0x0014u
#define MK_EMB_REG_SQ_SIZE 0x0018u
#define MK_EMB_REG_SQ_TAIL 0x001Cu
#define MK_EMB_REG_SQ_HEAD 0x0020u
#define MK_EMB_REG_CQ_BASE_LO 0x0030u
#define MK_EMB_REG_CQ_BASE_HI 0x0034u
#define MK_EMB_REG_CQ_SIZE 0x0038u
#define MK_EMB_REG_CQ_HEAD 0x003Cu
#define MK_EMB_REG_CQ_TAIL 0x0040u
#define MK_EMB_REG_ABORT_JOB 0x0050u
#define MK_EMB_REG_ABORT_QUEUE 0x0054u
#define MK_EMB_REG_ABORT_STATUS 0x0058u
#define MK_EMB_REG_IRQ_STATUS 0x0060u
#define MK_EMB_REG_IRQ_ENABLE 0x0064u
#define MK_EMB_REG_LOG_STATUS 0x0070u
#define MK_EMB_REG_LOG_ENTRY0 0x0074u
#define MK_EMB_REG_LOG_ENTRY1 0x0078u
#define MK_EMB_REG_LOG_ENTRY2 0x007Cu
#define MK_EMB_REG_LOG_ENTRY3 0x0080u
#define MK_EMB_REG_LOG_POP 0x0084u
#define MK_EMB_REG_COUNT_BYTES_LO 0x0090u
#define MK_EMB_REG_COUNT_BYTES_HI 0x0094u
#define MK_EMB_REG_COUNT_HITS_LO 0x0098u
#define MK_EMB_REG_COUNT_HITS_HI 0x009Cu
#define MK_EMB_REG_COUNT_COALESCED_LO 0x00A0u
#define MK_EMB_REG_COUNT_COALESCED_HI 0x00A4u
#define MK_EMB_REG_COUNT_STALLS_LO 0x00A8u
#define MK_EMB_REG_COUNT_STALLS_HI 0x00ACu
#define MK_EMB_REG_COUNT_CLEAR 0x00B0u
#define MK_EMB_REG_COUNT_ROWS_WRITTEN_LO 0x00B8u
#define MK_EMB_REG_COUNT_ROWS_WRITTEN_HI 0x00BCu
#define MK_EMB_REG_CACHE_CONTROL 0x00C0u
#define MK_EMB_REG_CACHE_STATUS 0x00C4u
#define MK_EMB_REG_CACHE_INVALIDATE 0x00C8u
#define MK_EMB_REG_POWER_CONTROL 0x00D0u
#define MK_EMB_REG_POWER_STATUS 0x00D4u
#define MK_EMB_REG_TABLE_BASE 0x8000u
#define MK_EMB_TABLE_STRIDE 32u
#define MK_EMB_REG_TABLE(table, word) \
  (MK_EMB_REG_TABLE_BASE + MK_EMB_TABLE_STRIDE * (uint32_t)(table) + 4u * (uint32_t)(word))

#define MK_EMB_BLOCK_ID 0x4D4B0101u
#define MK_EMB_TABLES 1024u
#define MK_EMB_JOB_SLOTS 4u
#define MK_EMB_HELD_ABORTS 4u
#define MK_EMB_LOG_DEPTH 32u
#define MK_EMB_MIN_DIM 8u
#define MK_EMB_MAX_DIM 1024u
#define MK_EMB_MIN_RING_LOG2 1u
#define MK_EMB_MAX_RING_LOG2 16u

/* ID */
#define MK_EMB_ID_CODE_SHIFT 16u
#define MK_EMB_ID_CODE_MASK 0xFFFF0000u
#define MK_EMB_ID_MAJOR_SHIFT 8u
#define MK_EMB_ID_MAJOR_MASK 0x0000FF00u
#define MK_EMB_ID_MINOR_MASK 0x000000FFu
#define MK_EMB_BLOCK_CODE 0x4D4Bu
#define MK_EMB_VERSION_MAJOR 1u
#define MK_EMB_VERSION_MINOR 1u
MK_EMB_STATIC_ASSERT(MK_EMB_BLOCK_ID == ((MK_EMB_BLOCK_CODE << MK_EMB_ID_CODE_SHIFT) |
                                         (MK_EMB_VERSION_MAJOR << MK_EMB_ID_MAJOR_SHIFT) | MK_EMB_VERSION_MINOR),
                     "ID fields");

/* CONTROL */
#define MK_EMB_CONTROL_RING_ENABLE (1u << 0)

/* STATUS */
#define MK_EMB_STATUS_BUSY (1u << 0)
#define MK_EMB_STATUS_HALTED (1u << 1)
#define MK_EMB_STATUS_STOPPED (1u << 2)
#define MK_EMB_STATUS_HELD_FULL (1u << 3)
#define MK_EMB_STATUS_WAY_CHANGE_BUSY (1u << 4)

/* ring bases and sizes */
#define MK_EMB_SQ_BASE_LO_MASK 0xFFFFFFC0u
#define MK_EMB_CQ_BASE_LO_MASK 0xFFFFFFE0u
#define MK_EMB_BASE_HI_MASK 0x0000FFFFu
#define MK_EMB_RING_SIZE_MASK 0x0000001Fu

/* ABORT_QUEUE and ABORT_STATUS */
#define MK_EMB_ABORT_QUEUE_GO (1u << 0)
#define MK_EMB_ABORT_STATUS_RESULT_MASK 0x00000003u
#define MK_EMB_ABORT_STATUS_HELD_SHIFT 4u
#define MK_EMB_ABORT_STATUS_HELD_MASK 0x00000070u

enum mk_emb_abort_result {
  MK_EMB_ABORT_TAKEN = 0,
  MK_EMB_ABORT_HELD = 1,
  MK_EMB_ABORT_IGNORED = 2,
  MK_EMB_ABORT_REJECTED = 3
};

/* IRQ_STATUS and IRQ_ENABLE */
#define MK_EMB_IRQ_COMPLETION (1u << 0)
#define MK_EMB_IRQ_JOB_ERROR (1u << 1)
#define MK_EMB_IRQ_QUEUE_HALT (1u << 2)
#define MK_EMB_IRQ_LOG (1u << 3)
#define MK_EMB_IRQ_ABORT_IGNORED (1u << 4)
#define MK_EMB_IRQ_WAY_CHANGE (1u << 5)
#define MK_EMB_IRQ_ALL 0x0000003Fu

/* LOG_STATUS, LOG_ENTRY0 and LOG_POP */
#define MK_EMB_LOG_STATUS_COUNT_MASK 0x0000003Fu
#define MK_EMB_LOG_STATUS_OVERFLOW (1u << 8)
#define MK_EMB_LOG_STATUS_DROPPED_SHIFT 16u
#define MK_EMB_LOG_STATUS_DROPPED_MASK 0xFFFF0000u
#define MK_EMB_LOG_ENTRY0_CODE_MASK 0x0000000Fu
#define MK_EMB_LOG_ENTRY0_SOURCE_SHIFT 4u
#define MK_EMB_LOG_ENTRY0_SOURCE_MASK 0x000000F0u
#define MK_EMB_LOG_POP_GO (1u << 0)

enum mk_emb_log_code {
  MK_EMB_LOG_INDEX_RANGE = 1,
  MK_EMB_LOG_ROW_READ = 2,
  MK_EMB_LOG_OFFSET = 3,
  MK_EMB_LOG_ARRAY_READ = 4,
  MK_EMB_LOG_INVALID = 5,
  MK_EMB_LOG_WRITE = 6,
  MK_EMB_LOG_ABORT = 7,
  MK_EMB_LOG_RING = 8,
  MK_EMB_LOG_BAG_RANGE = 9
};

enum mk_emb_log_source {
  MK_EMB_SOURCE_JOB_ENGINE = 0,
  MK_EMB_SOURCE_STREAMER = 1,
  MK_EMB_SOURCE_PORT0 = 2,
  MK_EMB_SOURCE_PORT1 = 3,
  MK_EMB_SOURCE_WRITER = 4
};

/* COUNT_CLEAR, cache and power */
#define MK_EMB_COUNT_CLEAR_GO (1u << 0)
#define MK_EMB_CACHE_ENABLE (1u << 0)
#define MK_EMB_CACHE_WAY_SHIFT 8u
#define MK_EMB_CACHE_WAY_MASK 0x0000FF00u
#define MK_EMB_CACHE_STATUS_WAY_CHANGE_BUSY (1u << 0)
#define MK_EMB_CACHE_INVALIDATE_GO (1u << 0)
#define MK_EMB_POWER_CLOCK_GATING (1u << 0)
#define MK_EMB_POWER_STATUS_STOPPED (1u << 0)
#define MK_EMB_POWER_STATUS_DENIED (1u << 1)
#define MK_EMB_POWER_STATUS_UNITS_SHIFT 8u
#define MK_EMB_POWER_STATUS_UNITS_MASK 0x00003F00u

enum mk_emb_power_unit {
  MK_EMB_UNIT_JOB_ENGINE = 0,
  MK_EMB_UNIT_STREAMER = 1,
  MK_EMB_UNIT_PORT0 = 2,
  MK_EMB_UNIT_PORT1 = 3,
  MK_EMB_UNIT_WRITER = 4,
  MK_EMB_UNIT_CACHE = 5
};

/* table descriptor words */
#define MK_EMB_TABLE_WORD_BASE_LO 0u
#define MK_EMB_TABLE_WORD_BASE_HI 1u
#define MK_EMB_TABLE_WORD_ROWS_LO 2u
#define MK_EMB_TABLE_WORD_ROWS_HI 3u
#define MK_EMB_TABLE_WORD_SHAPE 4u
#define MK_EMB_TABLE_WORD_FORMAT 5u
#define MK_EMB_TABLE_WORD_MOMENTUM_LO 6u
#define MK_EMB_TABLE_WORD_MOMENTUM_HI 7u
#define MK_EMB_TABLE_HI_MASK 0x0000FFFFu
#define MK_EMB_TABLE_PITCH_MASK 0x0000FFFFu
#define MK_EMB_TABLE_DIM_SHIFT 16u
#define MK_EMB_TABLE_DIM_MASK 0x07FF0000u
#define MK_EMB_TABLE_FORMAT_MASK 0x00000007u
#define MK_EMB_TABLE_CACHEABLE (1u << 8)

enum mk_emb_row_format {
  MK_EMB_FORMAT_FP32 = 0,
  MK_EMB_FORMAT_FP16 = 1,
  MK_EMB_FORMAT_BF16 = 2,
  MK_EMB_FORMAT_INT8 = 3,
  MK_EMB_FORMAT_INT4 = 4
};

/* table descriptor as written through the register window */
struct mk_emb_table_desc {
  uint32_t base_lo;
  uint32_t base_hi;
  uint32_t rows_lo;
  uint32_t rows_hi;
  uint32_t shape;
  uint32_t format;
  uint32_t momentum_lo;
  uint32_t momentum_hi;
};

MK_EMB_STATIC_ASSERT(sizeof(struct mk_emb_table_desc) == MK_EMB_TABLE_STRIDE,
                     "table descriptor size");

/* job descriptor CONTROL word */
#define MK_EMB_JOB_TABLE_MASK 0x000003FFu
#define MK_EMB_JOB_POOL_SHIFT 16u
#define MK_EMB_JOB_POOL_MASK 0x00030000u
#define MK_EMB_JOB_OUTPUT_SHIFT 18u
#define MK_EMB_JOB_OUTPUT_MASK 0x000C0000u
#define MK_EMB_JOB_INDEX64 (1u << 20)
#define MK_EMB_JOB_RANGE_ABORT (1u << 21)
#define MK_EMB_JOB_IRQ (1u << 22)
#define MK_EMB_JOB_OPERATION_SHIFT 23u
#define MK_EMB_JOB_OPERATION_MASK 0x01800000u
#define MK_EMB_JOB_SCATTER (1u << 23)
#define MK_EMB_JOB_ADAGRAD (2u << 23)
#define MK_EMB_JOB_RESERVED_MASK 0xFE00FC00u

enum mk_emb_operation {
  MK_EMB_OPERATION_GATHER = 0,
  MK_EMB_OPERATION_SCATTER_ADD = 1,
  MK_EMB_OPERATION_ADAGRAD = 2
};

enum mk_emb_pool_mode {
  MK_EMB_POOL_SUM = 0,
  MK_EMB_POOL_WEIGHTED_SUM = 1,
  MK_EMB_POOL_MEAN = 2,
  MK_EMB_POOL_MAX = 3
};

enum mk_emb_output_format {
  MK_EMB_OUTPUT_FP32 = 0,
  MK_EMB_OUTPUT_FP16 = 1,
  MK_EMB_OUTPUT_BF16 = 2
};

/* job descriptor in the submission ring, little-endian */
struct mk_emb_job_desc {
  uint32_t control;
  uint32_t bags;
  uint64_t index_base;
  uint64_t offset_base;
  uint64_t weight_base;
  uint64_t output_base;
  uint32_t output_stride;
  uint32_t tag;
  uint32_t positions;
  uint32_t learning_rate;
  uint32_t epsilon;
  uint32_t reserved;
};

MK_EMB_STATIC_ASSERT(sizeof(struct mk_emb_job_desc) == 64, "job descriptor size");
MK_EMB_STATIC_ASSERT(offsetof(struct mk_emb_job_desc, index_base) == 0x08, "index base offset");
MK_EMB_STATIC_ASSERT(offsetof(struct mk_emb_job_desc, output_stride) == 0x28,
                     "output stride offset");
MK_EMB_STATIC_ASSERT(offsetof(struct mk_emb_job_desc, tag) == 0x2C, "tag offset");
MK_EMB_STATIC_ASSERT(offsetof(struct mk_emb_job_desc, positions) == 0x30, "positions offset");
MK_EMB_STATIC_ASSERT(offsetof(struct mk_emb_job_desc, epsilon) == 0x38, "epsilon offset");

/* completion record STATUS word */
#define MK_EMB_COMPLETION_STATUS_MASK 0x0000000Fu
#define MK_EMB_COMPLETION_CAUSE_SHIFT 16u
#define MK_EMB_COMPLETION_CAUSE_MASK 0x00FF0000u

enum mk_emb_status {
  MK_EMB_JOB_STATUS_OK = 0,
  MK_EMB_JOB_STATUS_OK_FLAGGED = 1,
  MK_EMB_JOB_STATUS_ABORTED = 2,
  MK_EMB_JOB_STATUS_INDEX_ERROR = 3,
  MK_EMB_JOB_STATUS_READ_ERROR = 4,
  MK_EMB_JOB_STATUS_OFFSET_ERROR = 5,
  MK_EMB_JOB_STATUS_ARRAY_ERROR = 6,
  MK_EMB_JOB_STATUS_INVALID = 7,
  MK_EMB_JOB_STATUS_WRITE_ERROR = 8
};

/* invalid descriptor causes */
#define MK_EMB_INVALID_TABLE (1u << 0)
#define MK_EMB_INVALID_DIM (1u << 1)
#define MK_EMB_INVALID_FORMAT (1u << 2)
#define MK_EMB_INVALID_ALIGN (1u << 3)
#define MK_EMB_INVALID_ADDRESS (1u << 4)
#define MK_EMB_INVALID_MODE (1u << 5)

/* completion record in the completion ring, little-endian */
struct mk_emb_completion {
  uint32_t seq;
  uint32_t status;
  uint32_t tag;
  uint32_t flagged_rows;
  uint32_t bags_written;
  uint32_t reserved[3];
};

MK_EMB_STATIC_ASSERT(sizeof(struct mk_emb_completion) == 32, "completion record size");
MK_EMB_STATIC_ASSERT(offsetof(struct mk_emb_completion, bags_written) == 0x10,
                     "bags written offset");

#ifdef __cplusplus
}
#endif

#endif
