/*
 * ecc_v_dtcm: SECDED ECC of the X and Y DTCM (doc/tcm.rst, ECC; doc/irq.rst, Register map),
 * errors injected through ECCINJ only. Expected values from the specification: syndromes from
 * the column table of doc/tcm.rst (Code), record fields from doc/irq.rst.
 * 0. Backdoor check bits: the program's initialized data (xinit, yinit, written by the test
 *    bench's backdoor) read with checking on: no counter, no record, no status bit.
 * Per DTCM (X then Y), with a word buffer whose word 0 is in bank 0:
 * 1. A single data-bit error (bit 5, syndrome 0x15) in bank 0: the load reads the true data,
 *    ECCCNT corrected 1, ECCREC = valid, TCM, bank 0, core load, syndrome; ECCRECOFF the word's
 *    offset; ECCSTAT.CEP; ECCINJ.ARM clear after use. Scrub: the word reads back right with the
 *    check disabled; checked again, no new count.
 * 2. A check-bit error (bit 35, syndrome 0x08) in bank 1: corrected; the record is kept.
 * 3. A double error (data bit 31 and check bit 38, syndrome 0x22) in bank 1: LW takes a load
 *    access fault (mtval, mepc); ECCCNT uncorrectable 1; the record replaced by it (once);
 *    ECCSTAT.UEP stays clear (a load is told). LBU of it faults; a halfword-aligned LW whose
 *    upper halfword is in it faults with mtval the access address.
 * 4. A byte store into the uncorrectable word (drain merge): no fault, ECCSTAT.UEP set; the
 *    word stays uncorrectable (poisoned); a full store makes it clean.
 * 5. A halfword store into a word with a single error (bit 9): the merge uses the corrected
 *    word: the record shows the drain's merge read (requester 2, merge bit, corrected).
 * 6. Dual load with the X half, then the Y half, in an uncorrectable word: load access fault,
 *    mtval the half's address, no register written.
 * 7. Interrupts: ECCCE (N+3) after a corrected load, ECCUE (N+4) after a partial store into an
 *    uncorrectable word, each handler clearing its status bit.
 * 8. Injection disarmed by writing ARM 0: the next store is clean.
 */
#include "od_irq.h"

#define IRQ_ECCCE  (IRQ_N + 3)
#define IRQ_ECCUE  (IRQ_N + 4)
#define XBASE      0x00020000
#define YBASE      0x00030000
#define INJ_ARM    1
#define INJ_TCM(t) ((t) << 1)
#define INJ_BANK(b) ((b) << 3)
#define REC(ue, t, b, merge, src, syn) \
  (1 | ((ue) << 1) | ((t) << 2) | ((b) << 4) | ((merge) << 6) | ((src) << 8) | ((syn) << 16))

/* arm a one-shot error for the next write of bank b of TCM t (no store in flight before) */
.macro inj t, b, lo, hi
  fence
  preg_wr OD_ECCINJLO, \lo
  preg_wr OD_ECCINJHI, \hi
  preg_wr OD_ECCINJ, (INJ_ARM | INJ_TCM(\t) | INJ_BANK(\b))
.endm

.macro expect_reg off, value, code
  preg_rd t0, \off
  check_eq t0, \value, \code
.endm

/* record, status and counters cleared */
.macro clr_all
  preg_wr OD_ECCSTAT, 3
  preg_wr OD_ECCREC, 1
  preg_wr OD_ECCCNT(0), 0
  preg_wr OD_ECCCNT(1), 0
  preg_wr OD_ECCCNT(2), 0
.endm

/* od_trap_rec: n traps so far, the last with cause, mtval = s1 + off, mepc = label */
.macro expect_trap n, off, label, code
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, \n, \code
  lw t1, 4(t0)
  check_eq t1, EXC_LOAD_ACCESS, \code + 1
  lw t1, 8(t0)
  addi t2, s1, \off
  beq t1, t2, 97f
  OD_FAIL(\code + 2)
97:
  lw t1, 12(t0)
  la t2, \label
  beq t1, t2, 96f
  OD_FAIL(\code + 3)
96:
.endm

/* ECCRECOFF = s1 - base + off */
.macro expect_off base, off, code
  preg_rd t0, OD_ECCRECOFF
  li t1, \base
  sub t1, s1, t1
  addi t1, t1, \off
  beq t0, t1, 95f
  OD_FAIL(\code)
95:
.endm

/* one DTCM: t its number, buf its buffer, base its region base, c the failure-code base;
   ntrap the trap count before it */
.macro dtcm_case t, buf, base, c, ntrap
  clr_all
  la s1, \buf
  li s2, 0x13579bdf
  /* 1: single data-bit error, bank 0 */
  inj \t, 0, (1 << 5), 0
  sw s2, 0(s1)
  fence
  lw s3, 0(s1)
  check_eq s3, 0x13579bdf, \c + 1
  expect_reg OD_ECCCNT(\t), 0x00000001, \c + 2
  expect_reg OD_ECCREC, REC(0, \t, 0, 0, 0, 0x15), \c + 3
  expect_off \base, 0, \c + 4
  expect_reg OD_ECCSTAT, OD_ECCSTAT_CEP, \c + 5
  preg_rd t0, OD_ECCINJ
  andi t0, t0, 1
  check_eq t0, 0, \c + 6
  /* scrub: the corrected word was written back */
  preg_wr OD_ECCCTRL, (7 & ~(1 << \t))
  lw s3, 0(s1)
  check_eq s3, 0x13579bdf, \c + 7
  preg_wr OD_ECCCTRL, 7
  lw s3, 0(s1)
  check_eq s3, 0x13579bdf, \c + 8
  expect_reg OD_ECCCNT(\t), 0x00000001, \c + 9
  /* 2: check-bit error, bank 1: corrected, record kept */
  inj \t, 1, 0, (1 << 3)
  sw s2, 4(s1)
  fence
  lw s3, 4(s1)
  check_eq s3, 0x13579bdf, \c + 10
  expect_reg OD_ECCCNT(\t), 0x00000002, \c + 11
  expect_reg OD_ECCREC, REC(0, \t, 0, 0, 0, 0x15), \c + 12
  /* 3: double error, bank 1 (word 12) */
  sw s2, 8(s1)
  inj \t, 1, 0x80000000, 0x40
  sw s2, 12(s1)
  fence
1:
  lw s3, 12(s1)
  expect_trap (\ntrap + 1), 12, 1b, \c + 13
  expect_reg OD_ECCCNT(\t), 0x00010002, \c + 17
  expect_reg OD_ECCREC, REC(1, \t, 1, 0, 0, 0x22), \c + 18
  expect_off \base, 12, \c + 19
  expect_reg OD_ECCSTAT, OD_ECCSTAT_CEP, \c + 20
2:
  lbu s3, 13(s1)
  expect_trap (\ntrap + 2), 13, 2b, \c + 21
3:
  lw s3, 10(s1)
  expect_trap (\ntrap + 3), 10, 3b, \c + 25
  expect_reg OD_ECCCNT(\t), 0x00030002, \c + 29
  expect_reg OD_ECCREC, REC(1, \t, 1, 0, 0, 0x22), \c + 30
  /* 4: byte store into it: poisoned, UEP */
  preg_wr OD_ECCSTAT, 3
  sb s2, 12(s1)
  fence
  li s4, 2000
4:
  preg_rd t0, OD_ECCSTAT
  andi t0, t0, OD_ECCSTAT_UEP
  bnez t0, 5f
  addi s4, s4, -1
  bnez s4, 4b
  OD_FAIL(\c + 31)
5:
  expect_reg OD_ECCCNT(\t), 0x00040002, \c + 32
6:
  lw s3, 12(s1)
  expect_trap (\ntrap + 4), 12, 6b, \c + 33
  sw s2, 12(s1)
  fence
  lw s3, 12(s1)
  check_eq s3, 0x13579bdf, \c + 37
  expect_reg OD_ECCCNT(\t), 0x00050002, \c + 38
  /* 5: halfword store into a corrected word: merge from the corrected data */
  preg_wr OD_ECCREC, 1
  inj \t, 0, (1 << 9), 0
  sw s2, 16(s1)
  li s5, 0x2468
  fence
  sh s5, 16(s1)
  fence
  lw s3, 16(s1)
  check_eq s3, 0x13572468, \c + 39
  expect_reg OD_ECCCNT(\t), 0x00050003, \c + 40
  expect_reg OD_ECCREC, REC(0, \t, 0, 1, 2, 0x1C), \c + 41
  expect_off \base, 16, \c + 42
  /* 8: disarmed injection */
  fence
  preg_wr OD_ECCINJLO, 3
  preg_wr OD_ECCINJ, (INJ_ARM | INJ_TCM(\t) | INJ_BANK(1))
  preg_wr OD_ECCINJ, (INJ_TCM(\t) | INJ_BANK(1))
  sw s2, 20(s1)
  fence
  lw s3, 20(s1)
  check_eq s3, 0x13579bdf, \c + 43
  expect_reg OD_ECCCNT(\t), 0x00050003, \c + 44
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_TRAP_INIT ecc_skip
  IRQ_VTAB vtab, h_unexpected
  /* 0: backdoor-written words read with checking on */
  expect_reg OD_ECCCTRL, 7, 1
  la s1, xinit
  la s2, yinit
  li s3, 64
  li s4, 0
0:
  lw t0, 0(s1)
  lw t1, 0(s2)
  add s4, s4, t0
  add s4, s4, t1
  addi s1, s1, 4
  addi s2, s2, 4
  addi s3, s3, -1
  bnez s3, 0b
  expect_reg OD_ECCCNT(0), 0, 2
  expect_reg OD_ECCCNT(1), 0, 3
  expect_reg OD_ECCCNT(2), 0, 4
  expect_reg OD_ECCREC, 0, 5
  expect_reg OD_ECCSTAT, 0, 6

  dtcm_case 1, xbuf, XBASE, 100, 0
  dtcm_case 2, ybuf, YBASE, 200, 4

  /* 6: dual load, X half then Y half uncorrectable */
  clr_all
  la s1, xbuf
  la s2, ybuf
  li s3, 0x11112222
  sw s3, 32(s1)
  sw s3, 32(s2)
  inj 1, 0, 0x00000003, 0
  sw s3, 24(s1)
  inj 2, 0, 0x00000300, 0
  sw s3, 40(s2)
  fence
  addi t0, s1, 24
  arwr 0, ARSEL_A, t0
  addi t0, s2, 32
  arwr 1, ARSEL_A, t0
  li a0, 0x55
  li a1, 0x66
1:
  dld a0, a1, 0, 1
  expect_trap 9, 24, 1b, 300
  check_eq a0, 0x55, 304
  check_eq a1, 0x66, 305
  arrd t0, 0, ARSEL_A
  addi t1, s1, 24
  bne t0, t1, fail306
  addi t0, s1, 32
  arwr 0, ARSEL_A, t0
  addi t0, s2, 40
  arwr 1, ARSEL_A, t0
  mv s1, s2
2:
  dld a0, a1, 0, 1
  expect_trap 10, 40, 2b, 310
  check_eq a0, 0x55, 314
  check_eq a1, 0x66, 315
  expect_reg OD_ECCCNT(1), 0x00010000, 316
  expect_reg OD_ECCCNT(2), 0x00010000, 317
  expect_reg OD_ECCREC, REC(1, 1, 0, 0, 0, 0x0C), 318

  /* 7: interrupts N+3 and N+4 */
  clr_all
  vtab_set vtab, IRQ_ECCCE, h_ce
  vtab_set vtab, IRQ_ECCUE, h_ue
  vtab_use vtab
  irq_src IRQ_ECCCE, 3, 0
  irq_src IRQ_ECCUE, 4, 0
  irq_on OD_MIE_MEIE
  la s1, xbuf
  la s6, counts
  inj 1, 1, (1 << 17), 0
  sw s2, 44(s1)
  fence
  lw s3, 44(s1)
  li s4, 2000
1:
  lw t0, 0(s6)
  bnez t0, 2f
  addi s4, s4, -1
  bnez s4, 1b
  OD_FAIL(400)
2:
  inj 2, 1, (1 << 1) | (1 << 30), 0
  la s1, ybuf
  sw s2, 52(s1)
  fence
3:
  lw s3, 52(s1)
  expect_trap 11, 52, 3b, 401
  sh s2, 52(s1)
  li s4, 2000
4:
  lw t0, 4(s6)
  bnez t0, 5f
  addi s4, s4, -1
  bnez s4, 4b
  OD_FAIL(405)
5:
  irq_off
  lw t0, 0(s6)
  check_eq t0, 1, 406
  lw t0, 4(s6)
  check_eq t0, 1, 407
  expect_reg OD_ECCSTAT, 0, 408
  OD_PASS
fail306:
  OD_FAIL(306)

  .balign 8
h_ce:
  csrr t0, mcause
  li t1, OD_MCAUSE_INTR | (OD_IRQ_CAUSE_BASE + IRQ_ECCCE)
  beq t0, t1, 1f
  OD_FAIL(500)
1:
  preg_rd t0, OD_ECCSTAT
  check_eq t0, OD_ECCSTAT_CEP, 501
  preg_wr OD_ECCSTAT, OD_ECCSTAT_CEP
  preg_rd t0, OD_ECCSTAT
  check_eq t0, 0, 502
  la t2, counts
  lw t0, 0(t2)
  addi t0, t0, 1
  sw t0, 0(t2)
  mret

  .balign 8
h_ue:
  csrr t0, mcause
  li t1, OD_MCAUSE_INTR | (OD_IRQ_CAUSE_BASE + IRQ_ECCUE)
  beq t0, t1, 1f
  OD_FAIL(510)
1:
  preg_rd t0, OD_ECCSTAT
  andi t0, t0, OD_ECCSTAT_UEP
  check_ne t0, 0, 511
  preg_wr OD_ECCSTAT, 3
  preg_rd t0, OD_ECCSTAT
  check_eq t0, 0, 512
  la t2, counts
  lw t0, 4(t2)
  addi t0, t0, 1
  sw t0, 4(t2)
  mret

  .balign 8
h_unexpected:
  OD_FAIL(60)

  /* exceptions: count and record like od_skip_handler, resume after the instruction; s10 and
     s11 are the handler's own (mscratch is a test-bench mailbox) */
  .balign 4
ecc_skip:
  la s11, od_trap_rec
  lw s10, 0(s11)
  addi s10, s10, 1
  sw s10, 0(s11)
  csrr s10, mcause
  sw s10, 4(s11)
  csrr s10, mtval
  sw s10, 8(s11)
  csrr s10, mepc
  sw s10, 12(s11)
  lhu s11, 0(s10)
  andi s11, s11, 3
  addi s11, s11, -3
  bnez s11, 1f
  addi s10, s10, 2
1:
  addi s10, s10, 2
  csrw mepc, s10
  mret

  .data
  .balign 8
xbuf:
  .space 64
counts:
  .word 0, 0
od_trap_rec:
  .word 0, 0, 0, 0
  .balign 4
xinit:
  .word 0x35B8CFAE, 0x42795307, 0x62A9701B, 0x06A3F5BE
  .word 0x31EF7910, 0x38755CEE, 0x654615C9, 0xBA9468FF
  .word 0x900BD913, 0x015D02DB, 0xA553DACF, 0xCC864476
  .word 0x41331AF7, 0xAD3CD5B7, 0x5B28E016, 0xB5DC45D5
  .word 0x2DA4F065, 0xF57A3D73, 0xD08F85F7, 0x06F0947B
  .word 0x4B43E403, 0xACBF5709, 0xE1FD69A1, 0xD8F0FEC1
  .word 0x12DEF708, 0x5DC14644, 0x0234B3D8, 0x1BA3500E
  .word 0x6C818668, 0x590B969B, 0x6C13CEAE, 0xCA408466
  .word 0xC0954361, 0x18DC13E4, 0xDE0836D2, 0x644154AC
  .word 0x836BF80C, 0x949A68AE, 0x4CBF8791, 0x445BA93D
  .word 0xB75A18D2, 0x110CAA8D, 0x75CDE39E, 0x6E4977F3
  .word 0x41EABB79, 0x93E621C2, 0x5215E4B7, 0x90B9C361
  .word 0x002284C1, 0xB97C5420, 0xB57B6802, 0xDD4CBD0E
  .word 0x0BA5454E, 0xA6D87EC5, 0x30226CFC, 0xEAEA525F
  .word 0x9EA3737B, 0xE61948FC, 0x9EB49728, 0x7B20EC76
  .word 0x9E68EC53, 0xC0827D67, 0xA23145DA, 0x6186341F
  .section .ydata, "aw", @progbits
  .balign 8
ybuf:
  .space 64
yinit:
  .word 0xCD062F4A, 0x50337E8A, 0xF1D98073, 0xCF17C239
  .word 0xF7C22A04, 0x485DFB82, 0x63308571, 0xA71FFF95
  .word 0x59DEA302, 0x7A900BC2, 0x22C7CD05, 0x87DFBE54
  .word 0x6E8302AA, 0x121AD456, 0x2C28413C, 0x4C37B264
  .word 0xEF0EFA6C, 0xADC9F7A5, 0xC0E7D596, 0x49DD9EE4
  .word 0x3C4ACB00, 0xCAEA325F, 0xB113BEC9, 0xBA1DF34F
  .word 0xB2C86D07, 0xD777C2B3, 0x19629C81, 0x65BE1375
  .word 0xCF20DD29, 0xF1A35D5F, 0xBBB66B2D, 0xDEAADF33
  .word 0x78F7E14C, 0xF83605F6, 0xF1A24063, 0x83510096
  .word 0x16916A2A, 0x6AD4EE04, 0x08ABAB5F, 0x0432A54A
  .word 0xB927EE8F, 0xBAA15DB8, 0xAA6A77A6, 0x6B117650
  .word 0x0114CA72, 0xE306AC2E, 0x9B080067, 0x93801E80
  .word 0x972D1580, 0xA63D3A45, 0x60E8E589, 0xB218C815
  .word 0x2069EF83, 0xFA020110, 0xD17F9855, 0xBE6CE9BE
  .word 0xE459B605, 0xE427C805, 0x8E378993, 0x9F906803
  .word 0x389E7175, 0x1E31E1DD, 0x8AACBC9F, 0x70E76949
