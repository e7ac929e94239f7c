#ifndef ALY_VPU_REGS_H
#define ALY_VPU_REGS_H

#include <stdint.h>

/* APB register offsets of Alytus-VPU, relative to the block's base address */
#define ALY_REG_ID            0x000u
#define ALY_REG_CTRL          0x004u
#define ALY_REG_STATUS        0x008u
#define ALY_REG_IRQ_STATUS    0x00Cu
#define ALY_REG_IRQ_ENABLE    0x010u
#define ALY_REG_WDOG_BUDGET   0x014u
#define ALY_REG_AXI_TIMEOUT   0x018u
#define ALY_REG_FLOG_INFO     0x020u
#define ALY_REG_FLOG_ELEM     0x024u
#define ALY_REG_FLOG_ADDR_LO  0x028u
#define ALY_REG_FLOG_ADDR_HI  0x02Cu
#define ALY_REG_FLOG_WRITTEN  0x030u
#define ALY_REG_ERRCNT(k)     (0x040u + 4u * (k))
#define ALY_REG_WCL_GATHER    0x080u
#define ALY_REG_WCL_SCATTER   0x084u
#define ALY_REG_WCL_SUB       0x088u
#define ALY_REG_WCL_FAULT     0x08Cu
#define ALY_REG_CYCLE_LO      0x0C0u
#define ALY_REG_CYCLE_HI      0x0C4u
#define ALY_REG_FMA_BUSY_LO   0x0C8u
#define ALY_REG_FMA_BUSY_HI   0x0CCu
#define ALY_REG_RETIRED_LO    0x0D0u
#define ALY_REG_RETIRED_HI    0x0D4u

#define ALY_ID_VALUE          0x414C5901u

/* CTRL */
#define ALY_CTRL_POSTED_WRITES   (1u << 0)
#define ALY_CTRL_PERF_EN         (1u << 1)

/* STATUS */
#define ALY_STATUS_QUARANTINE    (1u << 0)
#define ALY_STATUS_IDLE          (1u << 1)
#define ALY_STATUS_STORE_DRAINED (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define ALY_IRQ_WATCHDOG         (1u << 0)
#define ALY_IRQ_AXI_TIMEOUT      (1u << 1)
#define ALY_IRQ_ECC_UNCORRECTED  (1u << 2)
#define ALY_IRQ_ECC_CORRECTED    (1u << 3)
#define ALY_IRQ_AXI_ERROR        (1u << 4)
#define ALY_IRQ_SUB_ERROR        (1u << 5)

/* FLOG_INFO */
#define ALY_FLOG_VALID           (1u << 0)
#define ALY_FLOG_CAUSE(info)     (((info) >> 4) & 0xFu)
#define ALY_FLOG_SOURCE(info)    (((info) >> 8) & 0xFu)

enum aly_fault_source {
  ALY_FSRC_NONE = 0,
  ALY_FSRC_ILLEGAL = 1,
  ALY_FSRC_MISALIGN = 2,
  ALY_FSRC_PMP = 3,
  ALY_FSRC_RANGE = 4,
  ALY_FSRC_ECC = 5,
  ALY_FSRC_SLVERR = 6,
  ALY_FSRC_DECERR = 7,
  ALY_FSRC_TIMEOUT = 8,
  ALY_FSRC_WATCHDOG = 9,
  ALY_FSRC_QUARANTINE = 10
};

/* ERRCNT index k */
enum aly_errcnt {
  ALY_ERRCNT_ILLEGAL = 0,
  ALY_ERRCNT_MISALIGN = 1,
  ALY_ERRCNT_PMP = 2,
  ALY_ERRCNT_RANGE = 3,
  ALY_ERRCNT_ECC_CORRECTED = 4,
  ALY_ERRCNT_ECC_UNCORRECTED = 5,
  ALY_ERRCNT_SLVERR = 6,
  ALY_ERRCNT_DECERR = 7,
  ALY_ERRCNT_TIMEOUT = 8,
  ALY_ERRCNT_WATCHDOG = 9,
  ALY_ERRCNT_SUB_ERROR = 10,
  ALY_ERRCNT_COUNT = 11
};

static inline uint32_t aly_read(uintptr_t base, uint32_t offset) {
  return *(volatile const uint32_t *)(base + offset);
}

static inline void aly_write(uintptr_t base, uint32_t offset, uint32_t value) {
  *(volatile uint32_t *)(base + offset) = value;
}

/* reading a low half captures the high halves of all three counters */
static inline uint64_t aly_read_cycles(uintptr_t base) {
  uint32_t low = aly_read(base, ALY_REG_CYCLE_LO);
  return ((uint64_t)aly_read(base, ALY_REG_CYCLE_HI) << 32) | low;
}

#endif
