/*
 * od_dsp_asm.h: assembler macros for the Omaha-DSP extension (doc/isa.rst) and the CSR numbers
 * of doc/registers.rst, for test programs assembled with riscv64-unknown-elf-gcc (.S files, run
 * through the C preprocessor).
 *
 * Every extension instruction is written with .insn (R format where the fields are registers,
 * the raw ".insn 4, value" form elsewhere). BRF, LPSETUP and LPSETUPI take a label and are
 * emitted with .word, because .insn needs a value known when the line is parsed; they need
 * linker relaxation off, which this header selects for the whole file (.option norelax), so
 * that code layout is also exactly what the source says.
 *
 * Operands: GPRs by name (x0..x31 or ABI names); address registers a0..a7 of the extension,
 * static flags f0..f7 and accumulators acc0..acc3 by number. The predicate is the last,
 * optional operand: the constants PRED_* below, default PRED_ALWAYS.
 */
#ifndef OD_DSP_ASM_H
#define OD_DSP_ASM_H

/* ------------------------------------------------------------------------------------------ */
/* Predicates, field [31:27]                                                                   */
/* ------------------------------------------------------------------------------------------ */
#define PRED_ALWAYS 0x00
#define PRED_F(n)   (0x10|((n)&7))   /* static flag f[n] set */
#define PRED_NF(n)  (0x18|((n)&7))   /* static flag f[n] clear */
#define PRED_Z      0x01                 /* predicate register is zero */
#define PRED_NZ     0x09
#define PRED_S      0x02                 /* predicate register is negative */
#define PRED_NS     0x0a
#define PRED_V      0x03                 /* last write of the predicate register saturated */
#define PRED_NV     0x0b
#define PRED_P      0x04                 /* predicate register is positive */
#define PRED_NP     0x0c

/* Address-register addressing modes (custom-2), {[25], [19:18]} */
#define AM_POSTM 0
#define AM_POSTI 1
#define AM_PREM  2
#define AM_PREI  3
#define AM_IDXR  4
#define AM_IDXI  5

/* ARWR / ARRD register select */
#define ARSEL_A 0
#define ARSEL_M 1
#define ARSEL_B 2
#define ARSEL_L 3

/* LBCTL operations */
#define LB_LOCK_OFF 0
#define LB_LOCK_ON  1
#define LB_UNLOCK   2
#define LB_INVAL    3

/* Extraction rounding */
#define RND_TRUNC 0
#define RND_TWOS  1
#define RND_CONV  2

/* ------------------------------------------------------------------------------------------ */
/* CSR numbers                                                                                 */
/* ------------------------------------------------------------------------------------------ */
#define CSR_FFLAGS        0x001
#define CSR_FRM           0x002
#define CSR_FCSR          0x003
#define CSR_CYCLE         0xC00
#define CSR_INSTRET       0xC02
#define CSR_HPMCOUNTER3   0xC03
#define CSR_CYCLEH        0xC80
#define CSR_INSTRETH      0xC82
#define CSR_MSTATUS       0x300
#define CSR_MISA          0x301
#define CSR_MIE           0x304
#define CSR_MTVEC         0x305
#define CSR_MCOUNTEREN    0x306
#define CSR_MSTATUSH      0x310
#define CSR_MCOUNTINHIBIT 0x320
#define CSR_MHPMEVENT3    0x323
#define CSR_MSCRATCH      0x340
#define CSR_MEPC          0x341
#define CSR_MCAUSE        0x342
#define CSR_MTVAL         0x343
#define CSR_MIP           0x344
#define CSR_MCYCLE        0xB00
#define CSR_MINSTRET      0xB02
#define CSR_MHPMCOUNTER3  0xB03
#define CSR_MCYCLEH       0xB80
#define CSR_MINSTRETH     0xB82
#define CSR_MHPMCOUNTER3H 0xB83
#define CSR_MVENDORID     0xF11
#define CSR_MARCHID       0xF12
#define CSR_MIMPID        0xF13
#define CSR_MHARTID       0xF14
#define CSR_MCONFIGPTR    0xF15
#define CSR_ODFLAGS       0x800
#define CSR_ODGPRSAT      0x801
#define CSR_LP0START      0x802
#define CSR_LP0END        0x803
#define CSR_LP0COUNT      0x804
#define CSR_LP1START      0x805
#define CSR_LP1END        0x806
#define CSR_LP1COUNT      0x807
#define CSR_ODARMODE      0x808
#define CSR_ODLBCTL       0x809
#define CSR_AR_A(n)       (0x810+(n))
#define CSR_AR_M(n)       (0x818+(n))
#define CSR_AR_B(n)       (0x820+(n))
#define CSR_AR_L(n)       (0x828+(n))
#define CSR_ACCL(n)       (0x830+2*(n))
#define CSR_ACCH(n)       (0x831+2*(n))
#define CSR_ODCFG         0x7C0
#define CSR_ODLEVEL       0x7C1
#define CSR_ODTHRESH      0x7C2
#define CSR_ODSSCTL       0x7C3
#define CSR_ODVTAB        0x7C4
#define CSR_ODSSIDX       0x7C5
#define CSR_ODSSDATA      0x7C6

/* Event counters: mhpmcounter3 + index */
#define HPM_ITCM_READ   3
#define HPM_LB_HIT      4
#define HPM_DUAL_ISSUE  5
#define HPM_MISPREDICT  6
#define HPM_BANK_CONFL  7
#define HPM_STOLEN_SLOT 8
#define HPM_INTERLOCK   9

/* mcause exception codes */
#define EXC_INSTR_MISALIGNED 0
#define EXC_INSTR_ACCESS     1
#define EXC_ILLEGAL          2
#define EXC_BREAKPOINT       3
#define EXC_LOAD_MISALIGNED  4
#define EXC_LOAD_ACCESS      5
#define EXC_STORE_MISALIGNED 6
#define EXC_STORE_ACCESS     7
#define EXC_ECALL_U          8
#define EXC_ECALL_M          11

/* Major opcodes of the extension */
#define OPC_CUSTOM0 0x0b
#define OPC_CUSTOM1 0x2b
#define OPC_CUSTOM2 0x5b
#define OPC_CUSTOM3 0x7b

/* Raw field helpers (values already reduced to field width) */
#define OD_F_PRED(p)  ((((p)&0x1f))<<27)

/* ------------------------------------------------------------------------------------------ */
/* Assembler part                                                                              */
/* ------------------------------------------------------------------------------------------ */
#ifdef __ASSEMBLER__

.option norelax

/* GPR name to number: .Lodreg_<name> */
.irp n, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  .equ .Lodreg_x\n, \n
.endr
.equ .Lodreg_zero, 0
.equ .Lodreg_ra, 1
.equ .Lodreg_sp, 2
.equ .Lodreg_gp, 3
.equ .Lodreg_tp, 4
.equ .Lodreg_t0, 5
.equ .Lodreg_t1, 6
.equ .Lodreg_t2, 7
.equ .Lodreg_s0, 8
.equ .Lodreg_fp, 8
.equ .Lodreg_s1, 9
.equ .Lodreg_a0, 10
.equ .Lodreg_a1, 11
.equ .Lodreg_a2, 12
.equ .Lodreg_a3, 13
.equ .Lodreg_a4, 14
.equ .Lodreg_a5, 15
.equ .Lodreg_a6, 16
.equ .Lodreg_a7, 17
.equ .Lodreg_s2, 18
.equ .Lodreg_s3, 19
.equ .Lodreg_s4, 20
.equ .Lodreg_s5, 21
.equ .Lodreg_s6, 22
.equ .Lodreg_s7, 23
.equ .Lodreg_s8, 24
.equ .Lodreg_s9, 25
.equ .Lodreg_s10, 26
.equ .Lodreg_s11, 27
.equ .Lodreg_t3, 28
.equ .Lodreg_t4, 29
.equ .Lodreg_t5, 30
.equ .Lodreg_t6, 31

/* ---- custom-0: SIMD ALU, R format, func7 = {pred, f2} ------------------------------------- */
.macro od_c0r f3, f2, rd, rs1, rs2, pred
  .insn r OPC_CUSTOM0, \f3, ((((\pred) & 0x1f) << 2) | (\f2)), \rd, \rs1, \rs2
.endm

/* rs2 field is a constant: unary operations, immediate shifts, clip and quantize */
.macro od_c0k f3, f2, rd, rs1, k, pred
  .insn 4, OD_F_PRED(\pred) | ((\f2) << 25) | (((\k) & 0x1f) << 20) | (.Lodreg_\rs1 << 15) | \
        ((\f3) << 12) | (.Lodreg_\rd << 7) | OPC_CUSTOM0
.endm

.macro add16 rd, rs1, rs2, pred=0
  od_c0r 0, 0, \rd, \rs1, \rs2, \pred
.endm
.macro sub16 rd, rs1, rs2, pred=0
  od_c0r 0, 1, \rd, \rs1, \rs2, \pred
.endm
.macro adds16 rd, rs1, rs2, pred=0
  od_c0r 0, 2, \rd, \rs1, \rs2, \pred
.endm
.macro subs16 rd, rs1, rs2, pred=0
  od_c0r 0, 3, \rd, \rs1, \rs2, \pred
.endm
.macro add8 rd, rs1, rs2, pred=0
  od_c0r 1, 0, \rd, \rs1, \rs2, \pred
.endm
.macro sub8 rd, rs1, rs2, pred=0
  od_c0r 1, 1, \rd, \rs1, \rs2, \pred
.endm
.macro adds8 rd, rs1, rs2, pred=0
  od_c0r 1, 2, \rd, \rs1, \rs2, \pred
.endm
.macro subs8 rd, rs1, rs2, pred=0
  od_c0r 1, 3, \rd, \rs1, \rs2, \pred
.endm
.macro min16 rd, rs1, rs2, pred=0
  od_c0r 2, 0, \rd, \rs1, \rs2, \pred
.endm
.macro max16 rd, rs1, rs2, pred=0
  od_c0r 2, 1, \rd, \rs1, \rs2, \pred
.endm
.macro min8 rd, rs1, rs2, pred=0
  od_c0r 2, 2, \rd, \rs1, \rs2, \pred
.endm
.macro max8 rd, rs1, rs2, pred=0
  od_c0r 2, 3, \rd, \rs1, \rs2, \pred
.endm
.macro pkll16 rd, rs1, rs2, pred=0
  od_c0r 3, 0, \rd, \rs1, \rs2, \pred
.endm
.macro pkhh16 rd, rs1, rs2, pred=0
  od_c0r 3, 1, \rd, \rs1, \rs2, \pred
.endm
.macro srar16 rd, rs1, rs2, pred=0
  od_c0r 3, 2, \rd, \rs1, \rs2, \pred
.endm
.macro srar rd, rs1, rs2, pred=0
  od_c0r 3, 3, \rd, \rs1, \rs2, \pred
.endm
.macro bfext rd, rs1, rs2, pred=0
  od_c0r 4, 0, \rd, \rs1, \rs2, \pred
.endm
.macro bfextu rd, rs1, rs2, pred=0
  od_c0r 4, 1, \rd, \rs1, \rs2, \pred
.endm
.macro bfins rd, rs1, rs2, pred=0
  od_c0r 4, 2, \rd, \rs1, \rs2, \pred
.endm

.macro abs16 rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 0, \pred
.endm
.macro abs8 rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 1, \pred
.endm
.macro abs rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 2, \pred
.endm
.macro cls rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 3, \pred
.endm
.macro cls16 rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 4, \pred
.endm
.macro unpkl8 rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 5, \pred
.endm
.macro unpkh8 rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 6, \pred
.endm
.macro unpkl8u rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 7, \pred
.endm
.macro unpkh8u rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 8, \pred
.endm
.macro swap16 rd, rs1, pred=0
  od_c0k 5, 0, \rd, \rs1, 9, \pred
.endm

.macro slli16 rd, rs1, imm, pred=0
  od_c0k 6, 0, \rd, \rs1, \imm, \pred
.endm
.macro srai16 rd, rs1, imm, pred=0
  od_c0k 6, 1, \rd, \rs1, \imm, \pred
.endm
.macro srari16 rd, rs1, imm, pred=0
  od_c0k 6, 2, \rd, \rs1, \imm, \pred
.endm
.macro srari rd, rs1, imm, pred=0
  od_c0k 6, 3, \rd, \rs1, \imm, \pred
.endm
.macro clipi rd, rs1, n, pred=0
  od_c0k 7, 0, \rd, \rs1, \n, \pred
.endm
.macro clipui rd, rs1, n, pred=0
  od_c0k 7, 1, \rd, \rs1, \n, \pred
.endm
.macro qnt8 rd, rs1, n, pred=0
  od_c0k 7, 2, \rd, \rs1, \n, \pred
.endm
.macro qnt16 rd, rs1, n, pred=0
  od_c0k 7, 3, \rd, \rs1, \n, \pred
.endm

/* ---- custom-1: dual X/Y load ------------------------------------------------------------- */
/* dld rd_x, rd_y, ar_x, ar_y: rd_x = mem32[a_x], rd_y = mem32[a_y], both post-modified by m */
.macro dld rdx, rdy, arx, ary, pred=0
  .insn 4, OD_F_PRED(\pred) | (.Lodreg_\rdy << 20) | (((\ary) & 7) << 15) | \
        (((\arx) & 7) << 12) | (.Lodreg_\rdx << 7) | OPC_CUSTOM1
.endm

/* ---- custom-2: address-register loads and stores ----------------------------------------- */
/* off is in units of the access size (-32..31); for AM_IDXR it is the index GPR number */
.macro od_arld f3, rd, ar, mode, off, pred
  .insn 4, OD_F_PRED(\pred) | (((((\off) & 0x3f) >> 5) & 1) << 26) | \
        (((((\mode) >> 2)) & 1) << 25) | (((\off) & 0x1f) << 20) | (((\mode) & 3) << 18) | \
        (((\ar) & 7) << 15) | ((\f3) << 12) | (.Lodreg_\rd << 7) | OPC_CUSTOM2
.endm
.macro od_arst f3, rs2, ar, mode, off, pred
  .insn 4, OD_F_PRED(\pred) | (((((\off) & 0x3f) >> 5) & 1) << 26) | \
        (((((\mode) >> 2)) & 1) << 25) | (.Lodreg_\rs2 << 20) | (((\mode) & 3) << 18) | \
        (((\ar) & 7) << 15) | ((\f3) << 12) | (((\off) & 0x1f) << 7) | OPC_CUSTOM2
.endm

.macro arlb rd, ar, mode, off=0, pred=0
  od_arld 0, \rd, \ar, \mode, \off, \pred
.endm
.macro arlh rd, ar, mode, off=0, pred=0
  od_arld 1, \rd, \ar, \mode, \off, \pred
.endm
.macro arlw rd, ar, mode, off=0, pred=0
  od_arld 2, \rd, \ar, \mode, \off, \pred
.endm
.macro arlbu rd, ar, mode, off=0, pred=0
  od_arld 4, \rd, \ar, \mode, \off, \pred
.endm
.macro arlhu rd, ar, mode, off=0, pred=0
  od_arld 5, \rd, \ar, \mode, \off, \pred
.endm
.macro arsb rs2, ar, mode, off=0, pred=0
  od_arst 3, \rs2, \ar, \mode, \off, \pred
.endm
.macro arsh rs2, ar, mode, off=0, pred=0
  od_arst 6, \rs2, \ar, \mode, \off, \pred
.endm
.macro arsw rs2, ar, mode, off=0, pred=0
  od_arst 7, \rs2, \ar, \mode, \off, \pred
.endm
/* GPR-indexed mode (AM_IDXR): access at a + x[xi], no update */
.macro arlb.x rd, ar, xi, pred=0
  od_arld 0, \rd, \ar, AM_IDXR, .Lodreg_\xi, \pred
.endm
.macro arlh.x rd, ar, xi, pred=0
  od_arld 1, \rd, \ar, AM_IDXR, .Lodreg_\xi, \pred
.endm
.macro arlw.x rd, ar, xi, pred=0
  od_arld 2, \rd, \ar, AM_IDXR, .Lodreg_\xi, \pred
.endm
.macro arlbu.x rd, ar, xi, pred=0
  od_arld 4, \rd, \ar, AM_IDXR, .Lodreg_\xi, \pred
.endm
.macro arlhu.x rd, ar, xi, pred=0
  od_arld 5, \rd, \ar, AM_IDXR, .Lodreg_\xi, \pred
.endm
.macro arsb.x rs2, ar, xi, pred=0
  od_arst 3, \rs2, \ar, AM_IDXR, .Lodreg_\xi, \pred
.endm
.macro arsh.x rs2, ar, xi, pred=0
  od_arst 6, \rs2, \ar, AM_IDXR, .Lodreg_\xi, \pred
.endm
.macro arsw.x rs2, ar, xi, pred=0
  od_arst 7, \rs2, \ar, AM_IDXR, .Lodreg_\xi, \pred
.endm

/* ---- custom-3: compares ------------------------------------------------------------------ */
/* f[fd] = rs1 OP rs2; op4 = {[26:25], [11:10]}, fd = [9:7] */
.macro od_cmp op4, fd, rs1, rs2num, pred
  .insn 4, OD_F_PRED(\pred) | ((((\op4) >> 2) & 3) << 25) | (((\rs2num) & 0x1f) << 20) | \
        (.Lodreg_\rs1 << 15) | (((\op4) & 3) << 10) | (((\fd) & 7) << 7) | OPC_CUSTOM3
.endm
.macro cmpeq fd, rs1, rs2, pred=0
  od_cmp 0, \fd, \rs1, .Lodreg_\rs2, \pred
.endm
.macro cmpne fd, rs1, rs2, pred=0
  od_cmp 1, \fd, \rs1, .Lodreg_\rs2, \pred
.endm
.macro cmplt fd, rs1, rs2, pred=0
  od_cmp 2, \fd, \rs1, .Lodreg_\rs2, \pred
.endm
.macro cmpge fd, rs1, rs2, pred=0
  od_cmp 3, \fd, \rs1, .Lodreg_\rs2, \pred
.endm
.macro cmpltu fd, rs1, rs2, pred=0
  od_cmp 4, \fd, \rs1, .Lodreg_\rs2, \pred
.endm
.macro cmpgeu fd, rs1, rs2, pred=0
  od_cmp 5, \fd, \rs1, .Lodreg_\rs2, \pred
.endm
.macro cmpeqi fd, rs1, imm, pred=0
  od_cmp 8, \fd, \rs1, \imm, \pred
.endm
.macro cmpnei fd, rs1, imm, pred=0
  od_cmp 9, \fd, \rs1, \imm, \pred
.endm
.macro cmplti fd, rs1, imm, pred=0
  od_cmp 10, \fd, \rs1, \imm, \pred
.endm
.macro cmpgei fd, rs1, imm, pred=0
  od_cmp 11, \fd, \rs1, \imm, \pred
.endm
.macro cmpltui fd, rs1, imm, pred=0
  od_cmp 12, \fd, \rs1, \imm, \pred
.endm
.macro cmpgeui fd, rs1, imm, pred=0
  od_cmp 13, \fd, \rs1, \imm, \pred
.endm

/* ---- custom-3: flag logic: fd = [9:7], fs1 = [17:15], fs2 = [22:20], op3 = {[25],[11:10]} - */
.macro od_flog op3, fd, fs1, fs2, pred
  .insn 4, OD_F_PRED(\pred) | ((((\op3) >> 2) & 1) << 25) | (((\fs2) & 7) << 20) | \
        (((\fs1) & 7) << 15) | (1 << 12) | (((\op3) & 3) << 10) | (((\fd) & 7) << 7) | \
        OPC_CUSTOM3
.endm
.macro fland fd, fs1, fs2, pred=0
  od_flog 0, \fd, \fs1, \fs2, \pred
.endm
.macro flor fd, fs1, fs2, pred=0
  od_flog 1, \fd, \fs1, \fs2, \pred
.endm
.macro flxor fd, fs1, fs2, pred=0
  od_flog 2, \fd, \fs1, \fs2, \pred
.endm
.macro flandn fd, fs1, fs2, pred=0
  od_flog 3, \fd, \fs1, \fs2, \pred
.endm
.macro florn fd, fs1, fs2, pred=0
  od_flog 4, \fd, \fs1, \fs2, \pred
.endm
.macro flset fd, pred=0
  od_flog 5, \fd, 0, 0, \pred
.endm
.macro flclr fd, pred=0
  od_flog 6, \fd, 0, 0, \pred
.endm
.macro flmov fd, fs1, pred=0
  od_flog 7, \fd, \fs1, 0, \pred
.endm

/* ---- custom-3: branch on predicate, loop setup (label operands, emitted with .word) ------ */
/* brf rt, label, pred: taken to label when pred holds; offset = sext({[26:15], 0}) */
.macro brf rt, lab, pred=0
  .word OD_F_PRED(\pred) | (((((\lab) - .) >> 1) & 0xfff) << 15) | (2 << 12) | \
        (.Lodreg_\rt << 7) | OPC_CUSTOM3
.endm
/* brf with a numeric byte offset */
.macro brf.o rt, off, pred=0
  .insn 4, OD_F_PRED(\pred) | ((((\off) >> 1) & 0xfff) << 15) | (2 << 12) | \
        (.Lodreg_\rt << 7) | OPC_CUSTOM3
.endm
/* lpsetup lid, rs1, end_label: count = x[rs1], body = next instruction up to end_label */
.macro lpsetup lid, rs1, endlab, pred=0
  .word OD_F_PRED(\pred) | (((((\endlab) - .) >> 5) & 0x7f) << 20) | (.Lodreg_\rs1 << 15) | \
        (3 << 12) | (((((\endlab) - .) >> 1) & 0xf) << 8) | (((\lid) & 1) << 7) | OPC_CUSTOM3
.endm
/* lpsetupi lid, count, end_label: count 0..1023, end at most 126 bytes past the setup */
.macro lpsetupi lid, count, endlab, pred=0
  .word OD_F_PRED(\pred) | (((((\endlab) - .) >> 5) & 0x3) << 25) | \
        (((\count) & 0x3ff) << 15) | (4 << 12) | (((((\endlab) - .) >> 1) & 0xf) << 8) | \
        (((\lid) & 1) << 7) | OPC_CUSTOM3
.endm

/* ---- custom-3: address-register control -------------------------------------------------- */
/* arwr ar, sel, rs1: a/m/b/l of ar = x[rs1] */
.macro arwr ar, sel, rs1, pred=0
  .insn 4, OD_F_PRED(\pred) | (0 << 25) | (.Lodreg_\rs1 << 15) | (5 << 12) | \
        (((\sel) & 3) << 10) | (((\ar) & 7) << 7) | OPC_CUSTOM3
.endm
/* arrd rd, ar, sel: rd = a/m/b/l of ar */
.macro arrd rd, ar, sel, pred=0
  .insn 4, OD_F_PRED(\pred) | (1 << 25) | (((\sel) & 3) << 18) | (((\ar) & 7) << 15) | \
        (5 << 12) | (.Lodreg_\rd << 7) | OPC_CUSTOM3
.endm
/* araddi ar, imm: a <- upd(a, sext(imm10)) */
.macro araddi ar, imm, pred=0
  .insn 4, OD_F_PRED(\pred) | (2 << 25) | (((\imm) & 0x3ff) << 15) | (5 << 12) | \
        (((\ar) & 7) << 7) | OPC_CUSTOM3
.endm
/* lbctl op: LB_LOCK_OFF, LB_LOCK_ON, LB_UNLOCK, LB_INVAL */
.macro lbctl op, pred=0
  .insn 4, OD_F_PRED(\pred) | (3 << 25) | (((\op) & 3) << 20) | (5 << 12) | OPC_CUSTOM3
.endm

/* ---- custom-3: MAC, acc = [8:7], op4 = {[25], [11:9]}, frac = [26] ----------------------- */
.macro od_mac op4, frac, acc, rs1, rs2, pred
  .insn 4, OD_F_PRED(\pred) | (((\frac) & 1) << 26) | ((((\op4) >> 3) & 1) << 25) | \
        (.Lodreg_\rs2 << 20) | (.Lodreg_\rs1 << 15) | (6 << 12) | (((\op4) & 7) << 9) | \
        (((\acc) & 3) << 7) | OPC_CUSTOM3
.endm
/* integer forms */
.macro macd acc, rs1, rs2, pred=0
  od_mac 0, 0, \acc, \rs1, \rs2, \pred
.endm
.macro msud acc, rs1, rs2, pred=0
  od_mac 1, 0, \acc, \rs1, \rs2, \pred
.endm
.macro muld acc, rs1, rs2, pred=0
  od_mac 2, 0, \acc, \rs1, \rs2, \pred
.endm
.macro macs acc, rs1, rs2, pred=0
  od_mac 3, 0, \acc, \rs1, \rs2, \pred
.endm
.macro msus acc, rs1, rs2, pred=0
  od_mac 4, 0, \acc, \rs1, \rs2, \pred
.endm
.macro muls acc, rs1, rs2, pred=0
  od_mac 5, 0, \acc, \rs1, \rs2, \pred
.endm
.macro macxs acc, rs1, rs2, pred=0
  od_mac 6, 0, \acc, \rs1, \rs2, \pred
.endm
.macro macl acc, rs1, rs2, pred=0
  od_mac 7, 0, \acc, \rs1, \rs2, \pred
.endm
.macro dotss acc, rs1, rs2, pred=0
  od_mac 8, 0, \acc, \rs1, \rs2, \pred
.endm
.macro dotuu acc, rs1, rs2, pred=0
  od_mac 9, 0, \acc, \rs1, \rs2, \pred
.endm
.macro dotsu acc, rs1, rs2, pred=0
  od_mac 10, 0, \acc, \rs1, \rs2, \pred
.endm
/* fractional (Q15 x Q15 -> Q31) forms */
.macro macd.f acc, rs1, rs2, pred=0
  od_mac 0, 1, \acc, \rs1, \rs2, \pred
.endm
.macro msud.f acc, rs1, rs2, pred=0
  od_mac 1, 1, \acc, \rs1, \rs2, \pred
.endm
.macro muld.f acc, rs1, rs2, pred=0
  od_mac 2, 1, \acc, \rs1, \rs2, \pred
.endm
.macro macs.f acc, rs1, rs2, pred=0
  od_mac 3, 1, \acc, \rs1, \rs2, \pred
.endm
.macro msus.f acc, rs1, rs2, pred=0
  od_mac 4, 1, \acc, \rs1, \rs2, \pred
.endm
.macro muls.f acc, rs1, rs2, pred=0
  od_mac 5, 1, \acc, \rs1, \rs2, \pred
.endm
.macro macxs.f acc, rs1, rs2, pred=0
  od_mac 6, 1, \acc, \rs1, \rs2, \pred
.endm
.macro macl.f acc, rs1, rs2, pred=0
  od_mac 7, 1, \acc, \rs1, \rs2, \pred
.endm

/* ---- custom-3: complex MAC, op4 1011 CMAC, 1100 CMSU, 1101 CMUL; p = [8], c = [7] -------- */
/* p selects the pair a0/a1 (0) or a2/a3 (1); the J forms multiply by conj(rs2) */
.macro od_cmac op4, frac, p, c, rs1, rs2, pred
  od_mac \op4, \frac, ((((\p) & 1) << 1) | ((\c) & 1)), \rs1, \rs2, \pred
.endm
.macro cmac p, rs1, rs2, pred=0
  od_cmac 11, 0, \p, 0, \rs1, \rs2, \pred
.endm
.macro cmacj p, rs1, rs2, pred=0
  od_cmac 11, 0, \p, 1, \rs1, \rs2, \pred
.endm
.macro cmsu p, rs1, rs2, pred=0
  od_cmac 12, 0, \p, 0, \rs1, \rs2, \pred
.endm
.macro cmsuj p, rs1, rs2, pred=0
  od_cmac 12, 0, \p, 1, \rs1, \rs2, \pred
.endm
.macro cmul p, rs1, rs2, pred=0
  od_cmac 13, 0, \p, 0, \rs1, \rs2, \pred
.endm
.macro cmulj p, rs1, rs2, pred=0
  od_cmac 13, 0, \p, 1, \rs1, \rs2, \pred
.endm
.macro cmac.f p, rs1, rs2, pred=0
  od_cmac 11, 1, \p, 0, \rs1, \rs2, \pred
.endm
.macro cmacj.f p, rs1, rs2, pred=0
  od_cmac 11, 1, \p, 1, \rs1, \rs2, \pred
.endm
.macro cmsu.f p, rs1, rs2, pred=0
  od_cmac 12, 1, \p, 0, \rs1, \rs2, \pred
.endm
.macro cmsuj.f p, rs1, rs2, pred=0
  od_cmac 12, 1, \p, 1, \rs1, \rs2, \pred
.endm
.macro cmul.f p, rs1, rs2, pred=0
  od_cmac 13, 1, \p, 0, \rs1, \rs2, \pred
.endm
.macro cmulj.f p, rs1, rs2, pred=0
  od_cmac 13, 1, \p, 1, \rs1, \rs2, \pred
.endm

/* ---- custom-0: BF16 operations, f3 = 101, f2 = 01, 10, 11 (FPU, slot 1) ------------------- */
/* bfdot fd, rs1, rs2: fd = fd + rs1.hi * rs2.hi + rs1.lo * rs2.lo (fd an FPR, rs1/rs2 GPRs) */
.macro bfdot fd, rs1, rs2, pred=0
  .insn r OPC_CUSTOM0, 5, ((((\pred) & 0x1f) << 2) | 1), \fd, \rs1, \rs2
.endm
/* bfcvt.bf16.s rd, fs1, fs2: rd = {bf16(fs2), bf16(fs1)} (rd a GPR) */
.macro bfcvt.bf16.s rd, fs1, fs2, pred=0
  .insn r OPC_CUSTOM0, 5, ((((\pred) & 0x1f) << 2) | 2), \rd, \fs1, \fs2
.endm
/* bfcvt.s.bf16 fd, rs1, sel: fd = f32(rs1.lo) (sel 0) or f32(rs1.hi) (sel 1); the selector is
   the [24:20] field (2..31 reserved) */
.macro bfcvt.s.bf16 fd, rs1, sel, pred=0
  .insn r OPC_CUSTOM0, 5, ((((\pred) & 0x1f) << 2) | 3), \fd, \rs1, x\sel
.endm

/* ---- custom-3: accumulator operations ---------------------------------------------------- */
/* s = [16:15], d = [8:7], sh = [24:20], rnd = [18:17], sat = [19] */
.macro od_accx f2, rd, s, sh, rnd, sat, pred
  .insn 4, OD_F_PRED(\pred) | (((\f2) & 3) << 25) | (((\sh) & 0x1f) << 20) | \
        (((\sat) & 1) << 19) | (((\rnd) & 3) << 17) | (((\s) & 3) << 15) | (7 << 12) | \
        (.Lodreg_\rd << 7) | OPC_CUSTOM3
.endm
/* extr rd, s, sh, rnd, sat: rd = ext32(acc[s]) */
.macro extr rd, s, sh=0, rnd=0, sat=0, pred=0
  od_accx 0, \rd, \s, \sh, \rnd, \sat, \pred
.endm
.macro extrh rd, s, sh=0, rnd=0, sat=0, pred=0
  od_accx 1, \rd, \s, \sh, \rnd, \sat, \pred
.endm
.macro extrp rd, s, sh=0, rnd=0, sat=0, pred=0
  od_accx 2, \rd, \s, \sh, \rnd, \sat, \pred
.endm
/* ACCMOV group: operation in [24:20] */
.macro od_accm op, rdnum, rs1num, s, d, pred
  .insn 4, OD_F_PRED(\pred) | (3 << 25) | (((\op) & 0x1f) << 20) | (((\rs1num) & 0x1f) << 15) | \
        (((\s) & 3) << 15) | (7 << 12) | (((\rdnum) & 0x1f) << 7) | (((\d) & 3) << 7) | \
        OPC_CUSTOM3
.endm
.macro accrl rd, s, pred=0
  od_accm 0, .Lodreg_\rd, 0, \s, 0, \pred
.endm
.macro accrh rd, s, pred=0
  od_accm 1, .Lodreg_\rd, 0, \s, 0, \pred
.endm
.macro accwl d, rs1, pred=0
  od_accm 2, 0, .Lodreg_\rs1, 0, \d, \pred
.endm
.macro accwh d, rs1, pred=0
  od_accm 3, 0, .Lodreg_\rs1, 0, \d, \pred
.endm
.macro accclr d, pred=0
  od_accm 4, 0, 0, 0, \d, \pred
.endm
.macro accmv d, s, pred=0
  od_accm 5, 0, 0, \s, \d, \pred
.endm

#endif /* __ASSEMBLER__ */
#endif /* OD_DSP_ASM_H */
