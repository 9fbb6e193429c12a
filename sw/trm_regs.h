/* Tahiti-RMA registers and host formats */

#ifndef TRM_REGS_H
#define TRM_REGS_H

#include <stdint.h>

/* Register windows */
#define TRM_WIN_GLOBAL          0x000000u
#define TRM_WIN_DOORBELL        0x100000u
#define TRM_WIN_QUEUE           0x200000u
#define TRM_WIN_REGION          0x300000u
#define TRM_WIN_COUNTER         0x400000u
#define TRM_WIN_EVENT           0x500000u
#define TRM_WIN_TRACKER         0x600000u
#define TRM_WIN_ATOMIC          0x700000u
#define TRM_WIN_HOST            0x800000u
#define TRM_WIN_TARGET          0x900000u
#define TRM_WIN_ORDERING        0xA00000u

/* Global registers */
#define TRM_REG_ID              (TRM_WIN_GLOBAL + 0x00u)
#define TRM_REG_VERSION         (TRM_WIN_GLOBAL + 0x04u)
#define TRM_REG_NODE_ID         (TRM_WIN_GLOBAL + 0x08u)
#define TRM_REG_CONFIG          (TRM_WIN_GLOBAL + 0x0Cu)
#define TRM_REG_IDLE_LIMIT      (TRM_WIN_GLOBAL + 0x10u)
#define TRM_REG_CLOCK_ENABLE    (TRM_WIN_GLOBAL + 0x14u)
#define TRM_REG_GATE_CONTROL    (TRM_WIN_GLOBAL + 0x18u)
#define TRM_REG_UNIT_IDLE       (TRM_WIN_GLOBAL + 0x1Cu)
#define TRM_REG_ERR_STATUS      (TRM_WIN_GLOBAL + 0x20u)
#define TRM_REG_ERR_INFO        (TRM_WIN_GLOBAL + 0x24u)
#define TRM_REG_ERR_COUNT       (TRM_WIN_GLOBAL + 0x28u)

#define TRM_ID_VALUE            0x54524D41u
#define TRM_ERR_STATUS_VALID    (1u << 0)
#define TRM_ERR_STATUS_UNIT(v)  (((v) >> 8) & 0xFu)
#define TRM_ERR_STATUS_CODE(v)  (((v) >> 16) & 0xFFu)

/* Unit numbers in CLOCK_ENABLE, UNIT_IDLE and ERR_STATUS */
enum trm_unit {
  TRM_UNIT_FRONTEND = 0,
  TRM_UNIT_ORDERING = 1,
  TRM_UNIT_TRACKER = 2,
  TRM_UNIT_INITIATOR = 3,
  TRM_UNIT_TARGET_FRONTEND = 4,
  TRM_UNIT_TARGET_MEMORY = 5,
  TRM_UNIT_ATOMIC = 6,
  TRM_UNIT_COUNTER = 7,
  TRM_UNIT_EVENT = 8,
  TRM_UNIT_HOST_PORT = 9
};

/* Doorbell of queue q */
#define TRM_DOORBELL(q)         (TRM_WIN_DOORBELL + 0x1000u * (uint32_t)(q))

/* Queue configuration */
#define TRM_QUEUE(q)            (TRM_WIN_QUEUE + 0x40u * (uint32_t)(q))
#define TRM_Q_RING_BASE_LO      0x00u
#define TRM_Q_RING_BASE_HI      0x04u
#define TRM_Q_RING_SIZE         0x08u
#define TRM_Q_CONTROL           0x0Cu
#define TRM_Q_PRODUCER          0x10u
#define TRM_Q_CONSUMER          0x14u
#define TRM_Q_STATUS            0x18u

#define TRM_Q_CONTROL_ENABLE    (1u << 0)
#define TRM_Q_CONTROL_ERR_EQ(e) (((uint32_t)(e) & 0xFFu) << 8)
#define TRM_Q_STATUS_STATE(v)   ((v) & 0x3u)
#define TRM_Q_STATUS_BUSY       (1u << 8)

enum trm_queue_state {
  TRM_QSTATE_DISABLED = 0,
  TRM_QSTATE_ACTIVE = 1,
  TRM_QSTATE_DRAINING = 2,
  TRM_QSTATE_ERROR = 3
};

/* Memory-region table */
#define TRM_REGION(e)           (TRM_WIN_REGION + 0x20u * (uint32_t)(e))
#define TRM_MR_CHECK            0x00u
#define TRM_MR_RIGHTS           0x04u
#define TRM_MR_BASE_LO          0x08u
#define TRM_MR_BASE_HI          0x0Cu
#define TRM_MR_LENGTH_LO        0x10u
#define TRM_MR_LENGTH_HI        0x14u

#define TRM_RIGHT_READ          (1u << 0)
#define TRM_RIGHT_WRITE         (1u << 1)
#define TRM_RIGHT_ATOMIC        (1u << 2)
#define TRM_RIGHT_VALID         (1u << 3)

#define TRM_RKEY(index, check)  ((((uint32_t)(check) & 0xFFFFFu) << 12) | ((uint32_t)(index) & 0xFFFu))

/* Counters */
#define TRM_COUNTER(c)          (TRM_WIN_COUNTER + 0x10u * (uint32_t)(c))
#define TRM_CTR_SUCCESS_LO      0x0u
#define TRM_CTR_SUCCESS_HI      0x4u
#define TRM_CTR_FAILURE_LO      0x8u
#define TRM_CTR_FAILURE_HI      0xCu

/* Event queues */
#define TRM_EVENT_QUEUE(v)      (TRM_WIN_EVENT + 0x40u * (uint32_t)(v))
#define TRM_EQ_BASE_LO          0x00u
#define TRM_EQ_BASE_HI          0x04u
#define TRM_EQ_SIZE             0x08u
#define TRM_EQ_CONSUMER         0x0Cu
#define TRM_EQ_PRODUCER         0x10u
#define TRM_EQ_THRESHOLD        0x14u
#define TRM_EQ_HOLDOFF          0x18u
#define TRM_EQ_CONTROL          0x1Cu
#define TRM_EQ_OVERFLOW_COUNT   0x20u
#define TRM_EQ_STATUS           0x24u

#define TRM_EQ_CONTROL_ENABLE   (1u << 0)
#define TRM_EQ_CONTROL_IRQ      (1u << 1)
#define TRM_EQ_STATUS_OVERFLOW  (1u << 0)

/* Request tracker */
#define TRM_TRK_FAIL_SET        (TRM_WIN_TRACKER + 0x0000u)
#define TRM_TRK_FAIL_CLEAR      (TRM_WIN_TRACKER + 0x0004u)
#define TRM_TRK_ACTIVE          (TRM_WIN_TRACKER + 0x0008u)
#define TRM_TRK_FAIL_MAP(w)     (TRM_WIN_TRACKER + 0x2000u + 4u * (uint32_t)(w))

/* Atomic unit */
#define TRM_ATO_INVALIDATE      (TRM_WIN_ATOMIC + 0x0u)
#define TRM_ATO_STATUS          (TRM_WIN_ATOMIC + 0x4u)

/* Command opcodes */
enum trm_opcode {
  TRM_OP_NOP = 0x00,
  TRM_OP_PUT = 0x01,
  TRM_OP_PUT_INLINE = 0x02,
  TRM_OP_PUT_SIGNAL = 0x03,
  TRM_OP_GET = 0x04,
  TRM_OP_ATOMIC = 0x05,
  TRM_OP_FENCE = 0x06,
  TRM_OP_QUIET = 0x07,
  TRM_OP_CTR_ADD = 0x08,
  TRM_OP_CTR_SET = 0x09
};

#define TRM_FLAG_EVENT          (1u << 0)
#define TRM_FLAG_TRIGGERED      (1u << 1)
#define TRM_FLAG_SIGNAL_ADD     (1u << 2)

/* Atomic operation byte */
enum trm_atomic_code {
  TRM_AOP_ADD = 0,
  TRM_AOP_AND = 1,
  TRM_AOP_OR = 2,
  TRM_AOP_XOR = 3,
  TRM_AOP_SWAP = 4,
  TRM_AOP_CSWAP = 5,
  TRM_AOP_MIN_S = 6,
  TRM_AOP_MAX_S = 7,
  TRM_AOP_MIN_U = 8,
  TRM_AOP_MAX_U = 9,
  TRM_AOP_FADD = 10
};

#define TRM_AOP_WIDE            (1u << 4)
#define TRM_AOP_FETCH           (1u << 5)

#define TRM_COUNTER_ENABLE      0x8000u

/* Status codes */
enum trm_status {
  TRM_ST_OK = 0,
  TRM_ST_KEY = 1,
  TRM_ST_BOUNDS = 2,
  TRM_ST_RIGHTS = 3,
  TRM_ST_POISON = 4,
  TRM_ST_TARGET_WRITE = 5,
  TRM_ST_TARGET_READ = 6,
  TRM_ST_LOCAL_WRITE = 7,
  TRM_ST_DEST_FAILED = 8,
  TRM_ST_MALFORMED = 9,
  TRM_ST_CANCELLED = 10,
  TRM_ST_FETCH = 11,
  TRM_ST_ATOMIC_HOST = 12,
  TRM_ST_SOURCE_READ = 13,
  TRM_ST_BAD_REQUEST = 14,
  TRM_ST_NO_TRIGGER_SLOT = 15
};

/* Command, 64 bytes in a queue ring */
struct trm_command {
  uint8_t opcode;
  uint8_t flags;
  uint16_t dest;
  uint32_t length;
  uint64_t local_addr;
  uint64_t remote_addr;
  uint32_t rkey;
  uint16_t counter;
  uint8_t event_queue;
  uint8_t atomic_op;
  union {
    uint8_t inline_data[32];
    struct {
      uint64_t operand;
      uint64_t compare;
    } atomic;
    struct {
      uint64_t addr;
      uint64_t value;
    } signal;
    struct {
      uint64_t value;
    } counter_update;
    struct {
      uint64_t body[2];
      uint64_t threshold;
      uint16_t counter;
      uint8_t reserved[6];
    } trigger;
  } payload;
};

/* Event, 64 bytes in an event ring */
enum trm_event_type {
  TRM_EV_COMPLETION = 1,
  TRM_EV_QUEUE_ERROR = 2,
  TRM_EV_QUEUE_DISABLED = 3
};

struct trm_event {
  uint8_t event_type;
  uint8_t reserved0;
  uint8_t status;
  uint8_t opcode;
  uint16_t queue;
  uint16_t ring_index;
  uint16_t dest;
  uint16_t counter;
  uint32_t length;
  uint64_t local_addr;
  uint64_t remote_addr;
  uint8_t reserved1[31];
  uint8_t phase;
};

#define TRM_EVENT_PHASE(ev)     (((ev)->phase >> 7) & 1u)

_Static_assert(sizeof(struct trm_command) == 64, "command is 64 bytes");
_Static_assert(sizeof(struct trm_event) == 64, "event is 64 bytes");

#endif
