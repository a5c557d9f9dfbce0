/*
 * od_dsp_regs.h: register map of the Omaha-DSP core complex as software sees it.
 * CSR numbers, memory map of both shipped configurations, exception codes, the event counter
 * assignment, the interrupt and shadow-stack CSRs and the core-local registers (interrupt
 * controller, machine timer, software interrupt, bus-error capture, TCM starvation limit). The
 * CSR numbers, fields and offsets carry no type suffix, so assembly sources use them too. The
 * normative description is the project's registers page (doc/registers.rst) and the interrupt
 * controller page (doc/irq.rst); the hardware constants are in rtl/pkg/od_isa_pkg.sv.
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

/* Interrupt and shadow-stack CSRs (machine mode) */
#define OD_CSR_ODLEVEL      0x7C1 /* [3:0] current interrupt level */
#define OD_CSR_ODTHRESH     0x7C2 /* [3:0] interrupt threshold */
#define OD_CSR_ODSSCTL      0x7C3 /* shadow-stack status and commands (fields below) */
#define OD_CSR_ODVTAB       0x7C4 /* vector-table base in the ITCM, 512-byte aligned */
#define OD_CSR_ODSSIDX      0x7C5 /* [4:0] window word index */
#define OD_CSR_ODSSDATA     0x7C6 /* read: word of the oldest entry; write: staging entry */

/* odssctl fields. Issue SPILL and FILL with csrs, so that EXC [16] keeps its value. */
#define OD_SSCTL_COUNT_MASK   0xF         /* [3:0] hardware entries in use */
#define OD_SSCTL_DEPTH_SHIFT  4           /* [7:4] shadow-stack depth */
#define OD_SSCTL_SPILLED_SHIFT 8          /* [15:8] entries spilled to software */
#define OD_SSCTL_EXC          (1 << 16)   /* an exception handler runs (MRET is a standard one) */
#define OD_SSCTL_SPILL        (1 << 24)   /* write 1: remove the oldest hardware entry */
#define OD_SSCTL_FILL         (1 << 25)   /* write 1: insert the staging entry as the oldest */

/* Shadow-stack entry words (odssidx): 21 words */
#define OD_SSW_RET_PC       0
#define OD_SSW_MEPC         1
#define OD_SSW_MCAUSE       2
#define OD_SSW_STATUS       3  /* [6:0] ID, [11:8] level, [13:12] priv, [14] MPIE, [16:15] MPP,
                                  [17] EXC, [18] lock mode, [23:20] acc V, [31:24] static flags */
#define OD_SSW_LP0START     4  /* 4..9: lp0start, lp0end, lp0count, lp1start, lp1end, lp1count */
#define OD_SSW_GPR_V        10
#define OD_SSW_GPR_Z        11
#define OD_SSW_GPR_S        12
#define OD_SSW_ACC0L        13 /* accumulator i: 13 + 2i bits [31:0], 14 + 2i bits [39:32] */
#define OD_SSW_WORDS        21

/* mcause of an interrupt: bit 31 and code 16 + ID */
#define OD_MCAUSE_INTR      (1 << 31)
#define OD_IRQ_CAUSE_BASE   16

/* Shadow-stack exceptions */
#define OD_EXC_SS_OVERFLOW  24 /* mtval: the ID whose entry was refused */
#define OD_EXC_SS_UNDERFLOW 25

/* mie / mip bits */
#define OD_MIE_MSIE         (1 << 3)
#define OD_MIE_MTIE         (1 << 7)
#define OD_MIE_MEIE         (1 << 11)
#define OD_MSTATUS_MIE      (1 << 3)
#define OD_MSTATUS_MPIE     (1 << 7)
#define OD_MSTATUS_MPP_SHIFT 11

/* Interrupt sources per configuration: N external inputs 0..N-1, then the bus error (N), the
   machine timer (N + 1), the software interrupt (N + 2), ECC corrected (N + 3) and ECC
   uncorrectable (N + 4): N + 5 sources; shadow-stack depth */
#define OD_NPU_IRQ_SOURCES  64
#define OD_SH_IRQ_SOURCES   16
#define OD_NPU_SS_DEPTH     4
#define OD_SH_SS_DEPTH      2
#define OD_IRQ_ID_BERR(n)   (n)
#define OD_IRQ_ID_TIMER(n)  ((n) + 1)
#define OD_IRQ_ID_SOFT(n)   ((n) + 2)
#define OD_IRQ_ID_ECCCE(n)  ((n) + 3)
#define OD_IRQ_ID_ECCUE(n)  ((n) + 4)
#define OD_IRQ_NSRC(n)      ((n) + 5)

/* Core-local registers: offsets from OD_PERIPH_BASE (interrupt controller page, Register map) */
#define OD_IRQ_CTRL(id)     (0x0000 + 4 * (id)) /* control word of source id */
#define OD_IRQ_MINT(id)     (0x0400 + 4 * (id)) /* [15:0] morph interval (0: 65536) */
#define OD_IRQ_PEND(w)      (0x0800 + 4 * (w))  /* pending; write 1 sets an edge latch */
#define OD_IRQ_PCLR(w)      (0x0880 + 4 * (w))  /* pending; write 1 clears an edge latch */
#define OD_IRQ_INSERV(w)    (0x0900 + 4 * (w))  /* in service (read only) */
#define OD_IRQ_INFO         0x0C00
#define OD_IRQ_CAND         0x0C04
#define OD_IRQ_BERRST       0x1000 /* [0] bus error pending, [1] overflow; write 1 clears */
#define OD_IRQ_BERRADDR     0x1004
#define OD_IRQ_MSIP         0x2000
#define OD_IRQ_MTIMECMP_LO  0x2008
#define OD_IRQ_MTIMECMP_HI  0x200C
#define OD_IRQ_MTIME_LO     0x2010
#define OD_IRQ_MTIME_HI     0x2014
#define OD_TCMSTARVE        0x3000 /* [7:0] starvation limit of the TCM arbiters (reset 10) */

/* TCM ECC registers (TCM page, ECC). TCM numbers: 0 ITCM, 1 X DTCM, 2 Y DTCM */
#define OD_ECC_TCM_ITCM     0
#define OD_ECC_TCM_XDTCM    1
#define OD_ECC_TCM_YDTCM    2
#define OD_ECCCTRL          0x3100 /* [t] check enable of TCM t (reset 0x7) */
#define OD_ECCSTAT          0x3104 /* [0] CEP, [1] UEP; write 1 clears */
#define OD_ECCSTAT_CEP      (1 << 0)
#define OD_ECCSTAT_UEP      (1 << 1)
#define OD_ECCINIT          0x3108 /* write [t]=1: start TCM t; read [2:0] running, [10:8] done */
#define OD_ECCINIT_RUN(t)   (1u << (t))
#define OD_ECCINIT_DONE(t)  (1u << (8 + (t)))
#define OD_ECCCNT(t)        (0x3110 + 4 * (t)) /* [15:0] corrected, [31:16] uncorrectable */
#define OD_ECCREC           0x3120 /* first error record, fields below; write 1 to [0] clears */
#define OD_ECCREC_VALID     (1u << 0)
#define OD_ECCREC_UE        (1u << 1)
#define OD_ECCREC_TCM(r)    (((r) >> 2) & 0x3u)
#define OD_ECCREC_BANK(r)   (((r) >> 4) & 0x1u)
#define OD_ECCREC_HALF(r)   (((r) >> 5) & 0x1u)
#define OD_ECCREC_MERGE(r)  (((r) >> 6) & 0x1u)
#define OD_ECCREC_SRC(r)    (((r) >> 8) & 0x7u) /* 0 core load, 1 fetch, 2 drain, 3 AXI, 4 debug */
#define OD_ECCREC_SYN(r)    (((r) >> 16) & 0x7Fu)
#define OD_ECCRECOFF        0x3124 /* [16:0] byte offset of the recorded word in its TCM */
#define OD_ECCINJ           0x3130 /* [0] ARM, [2:1] TCM, [3] bank, [4] ITCM half */
#define OD_ECCINJ_ARM       (1u << 0)
#define OD_ECCINJ_TCM(t)    (((t) & 0x3u) << 1)
#define OD_ECCINJ_BANK(b)   (((b) & 0x1u) << 3)
#define OD_ECCINJ_HALF(h)   (((h) & 0x1u) << 4)
#define OD_ECCINJLO         0x3134 /* flip mask of data bits [31:0] */
#define OD_ECCINJHI         0x3138 /* [6:0] flip mask of the check bits */
#define OD_ECC_POISON_SYN   0x03   /* syndrome of a poisoned word */

/* Control word fields */
#define OD_IRQ_CTRL_EN        (1 << 0)
#define OD_IRQ_CTRL_EDGE      (1 << 1)
#define OD_IRQ_CTRL_PRIO(p)   (((p) & 0xF) << 4)
#define OD_IRQ_CTRL_MEN       (1 << 8)
#define OD_IRQ_CTRL_MDOWN     (1 << 9)
#define OD_IRQ_CTRL_MLIM(p)   (((p) & 0xF) << 12)
#define OD_IRQ_CTRL_EPRIO_SHIFT 16 /* [19:16] effective priority (read only) */
#define OD_IRQ_CTRL_PENDING   (1 << 20)
#define OD_IRQ_CTRL_INSERV    (1 << 21)
#define OD_IRQ_CTRL_REQ       (1 << 22)

/* Event counters: mhpmcounter3 + index */
#define OD_HPM_ITCM_READ    3
#define OD_HPM_LB_HIT       4
#define OD_HPM_DUAL_ISSUE   5
#define OD_HPM_MISPREDICT   6
#define OD_HPM_BANK_CONFL   7
#define OD_HPM_STOLEN_SLOT  8
#define OD_HPM_INTERLOCK    9
#define OD_HPM_IC_HIT       10 /* instruction cache: request answered from the arrays */
#define OD_HPM_IC_MISS      11 /* demand burst issued */
#define OD_HPM_IC_MISS_CYCLE 12 /* the request queue head waits for a fill beat */
#define OD_HPM_IC_PREFETCH  13 /* prefetch burst issued */

/* Instruction cache (instruction cache page): machine CSRs and core-local registers */
#define OD_CSR_ODICCTL      0x7C8 /* [0] EN, [1] PFEN, [2] PCHK, [5:4] ALLOC, [9:8] LOCK,
                                     [16] PFBUSY, [17] FILLBUSY (read only); reset 0x34 */
#define OD_CSR_ODICINVA     0x7C9 /* write: invalidate every unlocked line */
#define OD_CSR_ODICINVL     0x7CA /* write: invalidate the line of the byte address */
#define OD_CSR_ODICPF       0x7CB /* write: prefetch the line of the byte address */
#define OD_CSR_ODICNCB      0x7CC /* [31:5] non-cacheable base, [0] window enable */
#define OD_CSR_ODICNCM      0x7CD /* [31:5] non-cacheable mask (1: compared) */
#define OD_ICCTL_EN         (1u << 0)
#define OD_ICCTL_PFEN       (1u << 1)
#define OD_ICCTL_PCHK       (1u << 2)
#define OD_ICCTL_ALLOC(m)   (((m) & 0x3u) << 4)
#define OD_ICCTL_LOCK(m)    (((m) & 0x3u) << 8)
#define OD_ICCTL_PFBUSY     (1u << 16)
#define OD_ICCTL_FILLBUSY   (1u << 17)
#define OD_ICINFO           0x3200 /* [15:0] sets, [19:16] ways, [27:24] log2 line bytes */
#define OD_ICPERRCNT        0x3204 /* [15:0] parity events, saturating; a write clears */
#define OD_ICPREC           0x3208 /* [0] valid (write 1 clears), [1] tag, [2] way */
#define OD_ICPRECADDR       0x320C /* [31:5] line address of the recorded event */
#define OD_ICINJ            0x3210 /* [0] ARM, [1] TAG, [2] WORD, [4:3] LINE */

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

/* Instruction trace encoder (trace page, Registers): core-local offsets; the same layout is at
   debug APB offset 0x3800 + x (sw/include/od_dbg_regs.h) */
#define OD_TRCTRL           0x3300 /* control, reset 0x3000 (PRIVM, PRIVU) */
#define OD_TRCTRL_EN        (1u << 0)
#define OD_TRCTRL_SINK_PORT (1u << 1)  /* 1: trace_o port, 0: trace RAM */
#define OD_TRCTRL_RAM_STOP  (1u << 2)  /* 1: stop when full, 0: circular */
#define OD_TRCTRL_STALL     (1u << 3)  /* hold issue while the event queue is near full */
#define OD_TRCTRL_TSEN      (1u << 4)  /* timestamps */
#define OD_TRCTRL_FLUSH     (1u << 5)  /* write 1: pad and write the partial word */
#define OD_TRCTRL_FILT_NONE    (0u << 8)
#define OD_TRCTRL_FILT_RANGE   (1u << 8)  /* TRSTART <= pc < TRSTOP */
#define OD_TRCTRL_FILT_TRIGGER (2u << 8)  /* start at pc == TRSTART, stop after pc == TRSTOP */
#define OD_TRCTRL_PRIVM     (1u << 12) /* trace machine mode */
#define OD_TRCTRL_PRIVU     (1u << 13) /* trace user mode */
#define OD_TRSTAT           0x3304 /* status; write 1 to OVF clears it */
#define OD_TRSTAT_BUSY      (1u << 0)
#define OD_TRSTAT_OVF       (1u << 1)
#define OD_TRSTAT_FULL      (1u << 2)
#define OD_TRSTAT_WRAP      (1u << 3)
#define OD_TRSTAT_HOLD      (1u << 4)
#define OD_TRSTAT_LEVEL(s)  (((s) >> 8) & 0x1Fu)
#define OD_TRLOST           0x3308 /* lost packets (saturating); any write clears */
#define OD_TRSYNC           0x330C /* [15:0] sync period in packets, reset 256; 0: none */
#define OD_TRTSPRE          0x3310 /* [15:0] timestamp prescale */
#define OD_TRTS             0x3314 /* timestamp counter */
#define OD_TRSTART          0x3318 /* [31:1] start address */
#define OD_TRSTOP           0x331C /* [31:1] stop address */
#define OD_TRWPTR           0x3320 /* byte offset of the next RAM word; a write clears WRAP, FULL */
#define OD_TRRAMSZ          0x3324 /* trace RAM bytes */
#define OD_TRRADDR          0x3328 /* byte offset of the next TRRDATA read */
#define OD_TRRDATA          0x332C /* RAM word at TRRADDR; advances TRRADDR by 4 */
#define OD_TRRAM            0x8000 /* trace RAM read window, TRRAMSZ bytes */

#endif /* OD_DSP_REGS_H */
