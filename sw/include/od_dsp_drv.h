/*
 * od_dsp_drv.h: small driver for the Omaha-DSP core complex: CSR access, address-register
 * setup for circular and bit-reversed buffers, static branch prediction, event counters, the
 * interrupt controller (sources, morphing, vector table, level and threshold), the machine
 * timer, the software interrupt, the bus-error capture, the TCM starvation limit, the TCM ECC
 * and the instruction trace encoder (start, stop, drain of the trace RAM). The
 * shadow-stack spill and fill handlers are in sw/od_ss_handlers.S (sw/include/od_ss.h).
 * Functions are static inline so that a program pays only for what it uses.
 */
#ifndef OD_DSP_DRV_H
#define OD_DSP_DRV_H

#include <stdint.h>
#include "od_dsp_regs.h"

#define OD_CSR_READ(csr)                                                   \
  ({ uint32_t od_v_; __asm__ volatile("csrr %0, %1" : "=r"(od_v_) : "i"(csr)); od_v_; })
#define OD_CSR_WRITE(csr, val) \
  __asm__ volatile("csrw %0, %1" : : "i"(csr), "r"((uint32_t)(val)))
#define OD_CSR_SET(csr, val) \
  __asm__ volatile("csrs %0, %1" : : "i"(csr), "r"((uint32_t)(val)))
#define OD_CSR_CLEAR(csr, val) \
  __asm__ volatile("csrc %0, %1" : : "i"(csr), "r"((uint32_t)(val)))

/* Address register i: pointer, modifier, circular buffer [base, base + len); len 0 is linear. */
#define OD_AR_SETUP(i, ptr, mod, base, len)                 \
  do {                                                      \
    OD_CSR_WRITE(OD_CSR_AR_B(i), (uint32_t)(base));         \
    OD_CSR_WRITE(OD_CSR_AR_L(i), (uint32_t)(len));          \
    OD_CSR_WRITE(OD_CSR_AR_M(i), (uint32_t)(mod));          \
    OD_CSR_WRITE(OD_CSR_AR_A(i), (uint32_t)(ptr));          \
    OD_CSR_CLEAR(OD_CSR_ODARMODE, 1u << (i));               \
  } while (0)

/* Address register i walks a buffer of n elements of size bytes in bit-reversed order. */
#define OD_AR_SETUP_BITREV(i, base, n, size)                  \
  do {                                                        \
    OD_CSR_WRITE(OD_CSR_AR_A(i), (uint32_t)(base));           \
    OD_CSR_WRITE(OD_CSR_AR_M(i), (uint32_t)((n) / 2 * (size))); \
    OD_CSR_SET(OD_CSR_ODARMODE, 1u << (i));                   \
  } while (0)

/* Static branch prediction for worst-case timing analysis (machine mode). */
static inline void od_static_prediction(int on) {
  if (on) {
    OD_CSR_SET(OD_CSR_ODCFG, OD_ODCFG_STATIC_PRED);
  } else {
    OD_CSR_CLEAR(OD_CSR_ODCFG, OD_ODCFG_STATIC_PRED);
  }
}

/* Loop-buffer lock mode: lines allocated while it is on stay locked (for while-loops). */
static inline void od_lb_lock_mode(int on) {
  if (on) {
    OD_CSR_SET(OD_CSR_ODLBCTL, OD_LBCTL_LOCK);
  } else {
    OD_CSR_CLEAR(OD_CSR_ODLBCTL, OD_LBCTL_LOCK);
  }
}

static inline void od_lb_unlock_all(void) { OD_CSR_SET(OD_CSR_ODLBCTL, OD_LBCTL_UNLOCK_ALL); }
static inline void od_lb_invalidate_all(void) { OD_CSR_SET(OD_CSR_ODLBCTL, OD_LBCTL_INVAL_ALL); }

/* Cycle counter, low word (user mode needs mcounteren.CY). */
static inline uint32_t od_cycles(void) { return OD_CSR_READ(0xC00); }

/* Static flags of the branch file. */
static inline uint32_t od_static_flags(void) { return OD_CSR_READ(OD_CSR_ODFLAGS) & 0xFFu; }

/* ---- Interrupt controller and core-local registers (32-bit accesses) ---------------------- */
#define OD_PERIPH_REG(off) (*(volatile uint32_t *)(OD_PERIPH_BASE + (off)))

/* Source id: enable, level (edge = 0) or edge (edge = 1) triggered, base priority 0..15. */
static inline void od_irq_config(unsigned id, unsigned prio, int edge) {
  OD_PERIPH_REG(OD_IRQ_CTRL(id)) =
      OD_IRQ_CTRL_EN | OD_IRQ_CTRL_PRIO(prio) | (edge ? OD_IRQ_CTRL_EDGE : 0u);
}

/* Priority morphing of source id: one level every interval cycles (0: 65536) toward limit;
   down = 1 lowers the priority. Writing the control word restarts the count. */
static inline void od_irq_morph(unsigned id, unsigned interval, unsigned limit, int down) {
  uint32_t c = OD_PERIPH_REG(OD_IRQ_CTRL(id)) & 0xFFu;
  OD_PERIPH_REG(OD_IRQ_MINT(id)) = interval & 0xFFFFu;
  OD_PERIPH_REG(OD_IRQ_CTRL(id)) =
      c | OD_IRQ_CTRL_MEN | (down ? OD_IRQ_CTRL_MDOWN : 0u) | OD_IRQ_CTRL_MLIM(limit);
}

static inline void od_irq_disable(unsigned id) { OD_PERIPH_REG(OD_IRQ_CTRL(id)) = 0; }

/* Edge latch of an edge source: set (software trigger) or clear. */
static inline void od_irq_pend_set(unsigned id) {
  OD_PERIPH_REG(OD_IRQ_PEND(id >> 5)) = 1u << (id & 31u);
}
static inline void od_irq_pend_clear(unsigned id) {
  OD_PERIPH_REG(OD_IRQ_PCLR(id >> 5)) = 1u << (id & 31u);
}
static inline int od_irq_in_service(unsigned id) {
  return (OD_PERIPH_REG(OD_IRQ_INSERV(id >> 5)) >> (id & 31u)) & 1u;
}

/* Vector table (ITCM, 512-byte aligned: a word per source, the handler's address). A store to
   the table reaches the vector read only after a FENCE. */
static inline void od_irq_vtab(const void *table) {
  __asm__ volatile("fence" ::: "memory");
  OD_CSR_WRITE(OD_CSR_ODVTAB, (uint32_t)(uintptr_t)table);
}

static inline void od_irq_level(unsigned level) { OD_CSR_WRITE(OD_CSR_ODLEVEL, level); }
static inline void od_irq_threshold(unsigned t) { OD_CSR_WRITE(OD_CSR_ODTHRESH, t); }

/* Class enables (OD_MIE_*) and the global enable. */
static inline void od_irq_enable_classes(uint32_t mie) { OD_CSR_SET(0x304, mie); }
static inline void od_irq_global_enable(void) { OD_CSR_SET(0x300, OD_MSTATUS_MIE); }
static inline void od_irq_global_disable(void) { OD_CSR_CLEAR(0x300, OD_MSTATUS_MIE); }

/* Interrupt ID of the running handler (mcause code 16 + ID). */
static inline unsigned od_irq_current(void) {
  return (OD_CSR_READ(0x342) & 0x7Fu) - OD_IRQ_CAUSE_BASE;
}

/* Machine timer: 64-bit time (read high, low, high again) and compare value. */
static inline uint64_t od_mtime(void) {
  uint32_t hi;
  uint32_t lo;
  do {
    hi = OD_PERIPH_REG(OD_IRQ_MTIME_HI);
    lo = OD_PERIPH_REG(OD_IRQ_MTIME_LO);
  } while (hi != OD_PERIPH_REG(OD_IRQ_MTIME_HI));
  return ((uint64_t)hi << 32) | lo;
}
static inline void od_mtimecmp(uint64_t t) {
  OD_PERIPH_REG(OD_IRQ_MTIMECMP_HI) = 0xFFFFFFFFu; /* no spurious compare between the halves */
  OD_PERIPH_REG(OD_IRQ_MTIMECMP_LO) = (uint32_t)t;
  OD_PERIPH_REG(OD_IRQ_MTIMECMP_HI) = (uint32_t)(t >> 32);
}

/* Software interrupt. */
static inline void od_msip(int on) { OD_PERIPH_REG(OD_IRQ_MSIP) = on ? 1u : 0u; }

/* Imprecise bus error: status ([0] pending, [1] overflow), address, clear. */
static inline uint32_t od_berr_status(void) { return OD_PERIPH_REG(OD_IRQ_BERRST); }
static inline uint32_t od_berr_addr(void) { return OD_PERIPH_REG(OD_IRQ_BERRADDR); }
static inline void od_berr_clear(void) { OD_PERIPH_REG(OD_IRQ_BERRST) = 3u; }

/* Starvation limit of the TCM arbiters (AXI-slave slot every limit + 1 cycles; 0 disables). */
static inline void od_tcm_starve_limit(unsigned limit) {
  OD_PERIPH_REG(OD_TCMSTARVE) = limit & 0xFFu;
}

/* TCM ECC (TCM page, ECC). Arm a one-shot error for the next RAM write of bank `bank` of TCM `tcm`
   (ITCM: `half` selects the code word of line bits [63:32]); mask_lo flips data bits, mask_hi
   check bits. One bit set: a corrected error at the next read; two: an uncorrectable one. */
static inline void od_ecc_inject(unsigned tcm, unsigned bank, unsigned half, uint32_t mask_lo,
                                 uint32_t mask_hi) {
  OD_PERIPH_REG(OD_ECCINJLO) = mask_lo;
  OD_PERIPH_REG(OD_ECCINJHI) = mask_hi & 0x7Fu;
  OD_PERIPH_REG(OD_ECCINJ) = OD_ECCINJ_ARM | OD_ECCINJ_TCM(tcm) | OD_ECCINJ_BANK(bank) |
                             OD_ECCINJ_HALF(half);
}

/* Initialize TCM `tcm` (zero with valid check bits) and wait until done; not for the TCM the
   caller runs from or uses as stack. */
static inline void od_ecc_init(unsigned tcm) {
  OD_PERIPH_REG(OD_ECCINIT) = OD_ECCINIT_RUN(tcm);
  while ((OD_PERIPH_REG(OD_ECCINIT) & OD_ECCINIT_DONE(tcm)) == 0u) {
  }
}

/* Error counters of TCM `tcm`: corrected in the low half, uncorrectable in the high half. */
static inline uint32_t od_ecc_counts(unsigned tcm) { return OD_PERIPH_REG(OD_ECCCNT(tcm)); }

/* Instruction trace (trace page). Start tracing into the trace RAM from its first word; mode is
   OD_TRCTRL_* bits other than EN (RAM_STOP, STALL, TSEN, FILT_*, PRIVM, PRIVU; 0 gives
   circular, both privileges, no filter, no timestamps). */
static inline void od_trace_start(uint32_t mode, uint32_t sync_period) {
  OD_PERIPH_REG(OD_TRCTRL) = mode & ~OD_TRCTRL_EN;
  OD_PERIPH_REG(OD_TRWPTR) = 0u;
  OD_PERIPH_REG(OD_TRLOST) = 0u;
  OD_PERIPH_REG(OD_TRSTAT) = OD_TRSTAT_OVF;
  OD_PERIPH_REG(OD_TRSYNC) = sync_period;
  if ((mode & (OD_TRCTRL_PRIVM | OD_TRCTRL_PRIVU)) == 0u) {
    mode |= OD_TRCTRL_PRIVM | OD_TRCTRL_PRIVU;
  }
  OD_PERIPH_REG(OD_TRCTRL) = mode | OD_TRCTRL_EN;
}

/* Stop tracing and wait until every packet has reached the sink (the last word padded). */
static inline void od_trace_stop(void) {
  OD_PERIPH_REG(OD_TRCTRL) = OD_PERIPH_REG(OD_TRCTRL) & ~OD_TRCTRL_EN;
  while ((OD_PERIPH_REG(OD_TRSTAT) & OD_TRSTAT_BUSY) != 0u) {
  }
}

/* Copy the stopped trace RAM to dst (at most max_words 32-bit words), oldest byte first: from
   0 to TRWPTR, or the whole RAM from TRWPTR when it wrapped or filled. Returns the words copied. */
static inline uint32_t od_trace_drain(uint32_t *dst, uint32_t max_words) {
  uint32_t stat = OD_PERIPH_REG(OD_TRSTAT);
  uint32_t size = OD_PERIPH_REG(OD_TRRAMSZ);
  uint32_t wptr = OD_PERIPH_REG(OD_TRWPTR);
  uint32_t full = (stat & (OD_TRSTAT_WRAP | OD_TRSTAT_FULL)) != 0u;
  uint32_t bytes = full ? size : wptr;
  uint32_t start = full ? wptr : 0u;
  uint32_t n = 0u;
  for (uint32_t i = 0u; (i < bytes) && (n < max_words); i += 4u) {
    uint32_t off = (start + i) & (size - 1u);
    dst[n++] = OD_PERIPH_REG(OD_TRRAM + off);
  }
  return n;
}

#endif /* OD_DSP_DRV_H */
