#ifndef SCT_REGS_H
#define SCT_REGS_H

#include <stdint.h>

/* APB register offsets */
#define SCT_REG_ID             0x000u
#define SCT_REG_CTRL           0x004u
#define SCT_REG_STATUS         0x008u
#define SCT_REG_TRAP_CTA       0x010u
#define SCT_REG_TRAP_INFO      0x014u
#define SCT_REG_TRAP_MASK      0x018u
#define SCT_REG_TRAP_PC        0x01Cu

/* Counters, 32 bits, wrapping */
#define SCT_REG_CYCLES         0x100u
#define SCT_REG_ISSUED(p)      (0x104u + 4u * (p))
#define SCT_REG_FMA_BUSY(p)    (0x10Cu + 4u * (p))
#define SCT_REG_ALU_BUSY(p)    (0x114u + 4u * (p))
#define SCT_REG_SFU_BUSY(p)    (0x11Cu + 4u * (p))
#define SCT_REG_REPLAY_MSHR    0x124u
#define SCT_REG_REPLAY_WTRACK  0x128u
#define SCT_REG_REPLAY_ORDER   0x12Cu
#define SCT_REG_REPLAY_BANK    0x130u
#define SCT_REG_REPLAY_PORT    0x134u
#define SCT_REG_BANK_CONFLICT(p) (0x138u + 4u * (p))
#define SCT_REG_ICACHE_HIT     0x140u
#define SCT_REG_ICACHE_MISS    0x144u
#define SCT_REG_DCACHE_HIT     0x148u
#define SCT_REG_DCACHE_MISS    0x14Cu
#define SCT_REG_AXI_RD_BEATS   0x150u
#define SCT_REG_AXI_WR_BEATS   0x154u
#define SCT_REG_ATOMICS        0x158u
#define SCT_REG_REPLAY_BEHIND  0x15Cu
#define SCT_REG_SMEM_ROUNDS    0x160u
#define SCT_REG_SMEM_BUSY      0x164u
#define SCT_REG_MSHR_FULL      0x168u
#define SCT_REG_MISS_QUEUED    0x16Cu
#define SCT_REG_STALL_SB(p)    (0x170u + 4u * (p))
#define SCT_REG_STALL_EMPTY(p) (0x178u + 4u * (p))
#define SCT_REG_MMA_BUSY(p)    (0x180u + 4u * (p))

/* Error correction, specified but not yet in the RTL */
#define SCT_REG_RF_CORRECTED     0x200u
#define SCT_REG_RF_UNCORRECTABLE 0x204u
#define SCT_REG_RF_LOG_PLACE     0x208u
#define SCT_REG_RF_LOG_CODE      0x20Cu
#define SCT_REG_SM_CORRECTED     0x210u
#define SCT_REG_SM_UNCORRECTABLE 0x214u
#define SCT_REG_SM_LOG_PLACE     0x218u
#define SCT_REG_SM_LOG_CODE      0x21Cu
#define SCT_REG_ECC_INJECT       0x220u

/* ID fields */
#define SCT_ID_MAGIC(v)        (((v) >> 16) & 0xFFFFu)
#define SCT_ID_MAGIC_VALUE     0x5C7Au
#define SCT_ID_MAJOR(v)        (((v) >> 12) & 0xFu)
#define SCT_ID_MINOR(v)        (((v) >> 8) & 0xFu)
#define SCT_ID_BUILD(v)        (((v) >> 4) & 0xFu)
#define SCT_ID_PARTITIONS(v)   ((v) & 0xFu)

/* CTRL fields */
#define SCT_CTRL_ENABLE        (1u << 0)
#define SCT_CTRL_MODE_LRR      (1u << 1)
#define SCT_CTRL_ICACHE_INVAL  (1u << 2)
#define SCT_CTRL_CLEAR         (1u << 3)
#define SCT_CTRL_YIELD_SHIFT   16
#define SCT_CTRL_YIELD_MASK    (0xFFFFu << SCT_CTRL_YIELD_SHIFT)
#define SCT_CTRL_RESET_VALUE   ((64u << SCT_CTRL_YIELD_SHIFT) | SCT_CTRL_ENABLE)

/* STATUS fields */
#define SCT_STATUS_IDLE        (1u << 0)
#define SCT_STATUS_ICACHE_BUSY (1u << 1)
#define SCT_STATUS_SWEEP       (1u << 2)
#define SCT_STATUS_CTAS(v)     (((v) >> 8) & 0x1Fu)
#define SCT_STATUS_WARPS(v)    (((v) >> 16) & 0x3Fu)

/* TRAP_INFO fields */
#define SCT_TRAP_VALID         (1u << 31)
#define SCT_TRAP_CAUSE(v)      (((v) >> 8) & 0xFu)
#define SCT_TRAP_WARP(v)       ((v) & 0x1Fu)

/* Error-correction log fields */
#define SCT_ECC_LOG_VALID          (1u << 31)
#define SCT_ECC_LOG_STRUCTURE(v)   (((v) >> 28) & 0x1u)
#define SCT_ECC_LOG_PARTITION(v)   (((v) >> 24) & 0x1u)
#define SCT_ECC_LOG_BANK(v)        (((v) >> 16) & 0x1Fu)
#define SCT_ECC_LOG_ROW(v)         ((v) & 0x1FFu)
#define SCT_ECC_LOG_UNCORRECTABLE  (1u << 31)
#define SCT_ECC_LOG_LANE(v)        (((v) >> 16) & 0x1Fu)
#define SCT_ECC_LOG_SYNDROME(v)    (((v) >> 8) & 0x7Fu)
#define SCT_ECC_LOG_BIT(v)         ((v) & 0x3Fu)

/* ECC_INJECT fields */
#define SCT_ECC_INJECT_ARMED       (1u << 31)
#define SCT_ECC_INJECT_DOUBLE      (1u << 29)
#define SCT_ECC_INJECT_SHARED      (1u << 28)
#define SCT_ECC_INJECT_PARTITION(p) (((p) & 0x1u) << 24)
#define SCT_ECC_INJECT_PLACE(n)    (((n) & 0x1Fu) << 16)
#define SCT_ECC_INJECT_SECOND(b)   (((b) & 0x3Fu) << 8)
#define SCT_ECC_INJECT_FIRST(b)    ((b) & 0x3Fu)

/* Completion status */
enum sct_done_status {
  SCT_DONE_OK = 0,
  SCT_DONE_TRAP = 1,
  SCT_DONE_REJECT = 2
};

/* Trap causes */
enum sct_cause {
  SCT_CAUSE_ILLEGAL_INSN = 1,
  SCT_CAUSE_ILLEGAL_REG = 2,
  SCT_CAUSE_FETCH_MISALIGNED = 3,
  SCT_CAUSE_FETCH_FAULT = 4,
  SCT_CAUSE_LOAD_MISALIGNED = 5,
  SCT_CAUSE_STORE_MISALIGNED = 6,
  SCT_CAUSE_LOAD_FAULT = 7,
  SCT_CAUSE_STORE_FAULT = 8,
  SCT_CAUSE_ATOMIC_FAULT = 9,
  SCT_CAUSE_SHARED_RANGE = 10,
  SCT_CAUSE_ECALL = 11,
  SCT_CAUSE_EBREAK = 12,
  SCT_CAUSE_LAUNCH_INVALID = 13,
  SCT_CAUSE_LAUNCH_NO_FIT = 14,
  SCT_CAUSE_ECC_UNCORRECTABLE = 15
};

#endif
