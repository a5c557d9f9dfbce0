/*
 * od_dsp_regs.h: register map of the Omaha-DSP core complex as software sees it.
 * CSR numbers, memory map of both shipped configurations, exception codes and the event
 * counter assignment. The normative description is the project's registers page
 * (doc/registers.rst); the hardware constants are in rtl/pkg/od_isa_pkg.sv.
 */
#ifndef OD_DSP_REGS_H
#define OD_DSP_REGS_H

/* Memory map (both shipped configurations) */
#define OD_ITCM_BASE        0x00000000u
#define OD_XDTCM_BASE       0x00020000u
#define OD_YDTCM_BASE       0x00030000u
#define OD_PERIPH_BASE      0x00040000u
#define OD_PERIPH_BYTES     0x00010000u

/* Sizes per configuration */
#define OD_NPU_ITCM_BYTES   0x10000u
#define OD_NPU_XDTCM_BYTES  0x10000u
#define OD_NPU_YDTCM_BYTES  0x10000u
#define OD_SH_ITCM_BYTES    0x2000u
#define OD_SH_XDTCM_BYTES   0x1000u
#define OD_SH_YDTCM_BYTES   0x1000u

/* Custom user CSRs: DSP programmer's state */
#define OD_CSR_ODFLAGS      0x800 /* [7:0] static flags, [11:8] accumulator V flags */
#define OD_CSR_ODGPRSAT     0x801 /* bit i: V flag of x[i] */
#define OD_CSR_LP0START     0x802
#define OD_CSR_LP0END       0x803
#define OD_CSR_LP0COUNT     0x804
#define OD_CSR_LP1START     0x805
#define OD_CSR_LP1END       0x806
#define OD_CSR_LP1COUNT     0x807
#define OD_CSR_ODARMODE     0x808 /* [7:0] bit-reversed update per address register */
#define OD_CSR_ODLBCTL      0x809 /* [0] lock mode; write [1] unlock all, [2] invalidate all */
#define OD_CSR_AR_A(i)      (0x810 + (i))
#define OD_CSR_AR_M(i)      (0x818 + (i))
#define OD_CSR_AR_B(i)      (0x820 + (i))
#define OD_CSR_AR_L(i)      (0x828 + (i))
#define OD_CSR_ACC_L(i)     (0x830 + 2 * (i))
#define OD_CSR_ACC_H(i)     (0x831 + 2 * (i))

/* odlbctl bits */
#define OD_LBCTL_LOCK       (1u << 0)
#define OD_LBCTL_UNLOCK_ALL (1u << 1)
#define OD_LBCTL_INVAL_ALL  (1u << 2)

/* Custom machine CSRs */
#define OD_CSR_ODCFG        0x7C0 /* [0] static branch prediction */
#define OD_ODCFG_STATIC_PRED (1u << 0)

/* Event counters: mhpmcounter3 + index */
#define OD_HPM_ITCM_READ    3
#define OD_HPM_LB_HIT       4
#define OD_HPM_DUAL_ISSUE   5
#define OD_HPM_MISPREDICT   6
#define OD_HPM_BANK_CONFL   7
#define OD_HPM_STOLEN_SLOT  8
#define OD_HPM_INTERLOCK    9

/* Exception codes (mcause with the interrupt bit clear) */
#define OD_EXC_INSTR_MISALIGNED 0
#define OD_EXC_INSTR_ACCESS     1
#define OD_EXC_ILLEGAL          2
#define OD_EXC_BREAKPOINT       3
#define OD_EXC_LOAD_MISALIGNED  4
#define OD_EXC_LOAD_ACCESS      5
#define OD_EXC_STORE_MISALIGNED 6
#define OD_EXC_STORE_ACCESS     7
#define OD_EXC_ECALL_U          8
#define OD_EXC_ECALL_M          11

#endif /* OD_DSP_REGS_H */
