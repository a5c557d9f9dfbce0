/*
 * od_dsp.h: C view of the Omaha-DSP extension for test programs written in C. The constants
 * (CSR numbers, predicates, addressing modes) come from od_dsp_asm.h; the instructions are
 * written with .insn in inline assembly. Register operands are C values; address registers,
 * flags and accumulators are constants.
 */
#ifndef OD_DSP_H
#define OD_DSP_H

#include <stdint.h>
#include "od_dsp_asm.h"

#define OD_STR2(x) #x
#define OD_STR(x) OD_STR2(x)

extern volatile uint32_t tohost;
extern volatile uint32_t result;

/* CSR access with a constant CSR number */
#define od_csr_read(csr) ({ uint32_t v_; \
  __asm__ volatile("csrr %0, " OD_STR(csr) : "=r"(v_)); v_; })
#define od_csr_write(csr, val) \
  __asm__ volatile("csrw " OD_STR(csr) ", %0" : : "r"((uint32_t)(val)))

/* R-format extension instruction: rd = op(rs1, rs2), func7 = {pred, f2} */
#define OD_INSN_R(opc, f3, f2, pred, a, b) ({ uint32_t d_; \
  __asm__ volatile(".insn r " OD_STR(opc) ", " OD_STR(f3) ", " OD_STR((((pred) << 2) | (f2))) \
                   ", %0, %1, %2" : "=r"(d_) : "r"((uint32_t)(a)), "r"((uint32_t)(b))); d_; })

/* SIMD ALU (custom-0), unpredicated */
static inline uint32_t od_add16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 0, 0, 0, a, b); }
static inline uint32_t od_sub16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 0, 1, 0, a, b); }
static inline uint32_t od_adds16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 0, 2, 0, a, b); }
static inline uint32_t od_subs16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 0, 3, 0, a, b); }
static inline uint32_t od_add8(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 1, 0, 0, a, b); }
static inline uint32_t od_sub8(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 1, 1, 0, a, b); }
static inline uint32_t od_adds8(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 1, 2, 0, a, b); }
static inline uint32_t od_subs8(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 1, 3, 0, a, b); }
static inline uint32_t od_min16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 2, 0, 0, a, b); }
static inline uint32_t od_max16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 2, 1, 0, a, b); }
static inline uint32_t od_min8(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 2, 2, 0, a, b); }
static inline uint32_t od_max8(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 2, 3, 0, a, b); }
static inline uint32_t od_pkll16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 3, 0, 0, a, b); }
static inline uint32_t od_pkhh16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 3, 1, 0, a, b); }
static inline uint32_t od_srar16(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 3, 2, 0, a, b); }
static inline uint32_t od_srar(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 3, 3, 0, a, b); }
static inline uint32_t od_bfext(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 4, 0, 0, a, b); }
static inline uint32_t od_bfextu(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 4, 1, 0, a, b); }
static inline uint32_t od_bfins(uint32_t a, uint32_t b) { return OD_INSN_R(0x0b, 4, 2, 0, a, b); }

/* End of test from C: main's return value is the failure code (0 passes) */
#define OD_C_RESULT(v) (result = (uint32_t)(v))

#endif /* OD_DSP_H */
