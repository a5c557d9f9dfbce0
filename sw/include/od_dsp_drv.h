/*
 * od_dsp_drv.h: small driver for the Omaha-DSP core complex: CSR access, address-register
 * setup for circular and bit-reversed buffers, static branch prediction, event counters.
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

#endif /* OD_DSP_DRV_H */
