/* ind_biu: the AXI4 master port (doc/biu.rst) from the specification, with od_test_ind_biu
   watching the port. The test bench answers [0x8000_4000, 0x8000_5000) with SLVERR and
   [0x8000_6000, 0x8000_7000) with DECERR (+ind_err, +ind_decerr).
    1  stores of every size to AXI space, back to back (writes in flight up to the limit), loads
       of every size and extension
    2  a load right after a store to the same bytes, and to other bytes of the same word
    3  precise load faults: lw, lh and lbu from both error regions: mcause 5, mtval the
       address, mepc the load, the destination register unchanged
    4  fetch from AXI space: straight-line code (fetch reads in flight up to the limit), a loop,
       a loop that loads from AXI space (fetch and load reads in flight together)
    5  fetch from an error line: instruction access fault (mcause 1, mtval and mepc the
       address) only when the instruction would commit; code ending with a return just before
       the error region takes no fault (the error line may be fetched, nothing from it commits);
       the jump into the error region itself only in ind_biu_ifault
    6  a 32-bit instruction whose second half is in the error region: instruction access fault,
       mepc the instruction, mtval pc + 2
    7  write errors: imprecise, the program goes on; BERRST (0x0004_1000) shows pending, then
       BERRADDR (0x0004_1004) the store's address; two errors: pending and overflow, the first
       address kept; cleared by writing 1s
    8  FENCE waits for the posted writes: loads after it see them
   Failure codes: the number of the failing check. */
#include "od_irq.h"

/* ind_biu_ifault.S includes this program with IND_BIU_IFAULT_FIRST 1: the jump into the
   error region (a fault on the first halfword of an instruction) is only in that program */
#ifndef IND_BIU_IFAULT_FIRST
#define IND_BIU_IFAULT_FIRST 0
#endif

#define AXI_OK    0x80001000
#define AXI_CODE  0x80002000
#define AXI_EDGE  0x80004000    /* first byte of the SLVERR region */
#define AXI_SERR  0x80004000
#define AXI_DERR  0x80006000

/* trap record: count, mcause, mtval, mepc */
.macro trap_expect n, cause, tval, code
  la t0, trec
  lw t1, 0(t0)
  li t2, \n
  bne t1, t2, 97f
  lw t1, 4(t0)
  li t2, \cause
  bne t1, t2, 97f
  lw t1, 8(t0)
  li t2, \tval
  bne t1, t2, 97f
  j 98f
97:
  OD_FAIL(\code)
98:
.endm

  .text
  .globl main
main:
  OD_TRAP_INIT trap_h
  la s11, trec

  /* 1: stores of every size, back to back, then loads */
  li s0, AXI_OK
  li t0, 0x11223344
  li t1, 0x55667788
  sw t0, 0(s0)
  sw t1, 4(s0)
  sw t0, 8(s0)
  sw t1, 12(s0)
  sh t1, 16(s0)
  sh t0, 18(s0)
  sb t0, 20(s0)
  sb t1, 21(s0)
  sb t0, 22(s0)
  sb t1, 23(s0)
  sw t1, 24(s0)
  sw t0, 28(s0)
  lw a0, 0(s0)
  check_eq a0, 0x11223344, 1
  lw a0, 12(s0)
  check_eq a0, 0x55667788, 2
  lw a0, 16(s0)
  check_eq a0, 0x33447788, 3
  lw a0, 20(s0)
  check_eq a0, 0x88448844, 4
  lh a0, 18(s0)
  check_eq a0, 0x3344, 5
  lhu a0, 6(s0)
  check_eq a0, 0x5566, 6
  lh a0, 4(s0)
  check_eq a0, 0x7788, 7
  lb a0, 21(s0)
  check_eq a0, 0xffffff88, 8
  lbu a0, 21(s0)
  check_eq a0, 0x88, 9
  lb a0, 3(s0)
  check_eq a0, 0x11, 10
  lw a0, 28(s0)
  check_eq a0, 0x11223344, 11

  /* 2: a load right after a store to the same bytes, then to other bytes of the word */
  li t0, 0xcafe
  sh t0, 32(s0)
  lhu a0, 32(s0)
  check_eq a0, 0xcafe, 12
  li t0, 0x5a
  sb t0, 35(s0)
  sb t0, 34(s0)
  lw a1, 32(s0)
  lw a2, 32(s0)
  check_eq a1, 0x5a5acafe, 14
  check_eq a2, 0x5a5acafe, 15

  /* 3: precise load faults */
  li a3, 0x1111
  li t3, AXI_SERR + 0x10
ld_pc1:
  lw a3, 0(t3)
  check_eq a3, 0x1111, 20
  trap_expect 1, 5, AXI_SERR + 0x10, 21
  la t0, ld_pc1
  lw t1, 12(s11)
  bne t0, t1, fail22
  li t3, AXI_SERR + 0x22
  lh a3, 0(t3)
  check_eq a3, 0x1111, 23
  trap_expect 2, 5, AXI_SERR + 0x22, 24
  li t3, AXI_DERR + 0x3
  lbu a3, 0(t3)
  check_eq a3, 0x1111, 25
  trap_expect 3, 5, AXI_DERR + 0x3, 26
  /* a good load after the faults */
  lw a0, 0(s0)
  check_eq a0, 0x11223344, 27

  /* 4: code in AXI space: 48 x "addi a0, a0, 1" then ret; then a loop "addi a0, a0, 2;
     addi a1, a1, -1; bnez a1, loop; ret" */
  li t0, AXI_CODE
  li t1, 0x00150513
  li t2, 48
1:
  sw t1, 0(t0)
  addi t0, t0, 4
  addi t2, t2, -1
  bnez t2, 1b
  li t1, 0x00008067
  sw t1, 0(t0)
  li t0, AXI_CODE + 0x200
  li t1, 0x00250513            /* addi a0, a0, 2 */
  sw t1, 0(t0)
  li t1, 0xfff58593            /* addi a1, a1, -1 */
  sw t1, 4(t0)
  li t1, 0xfe059ce3            /* bnez a1, -8 */
  sw t1, 8(t0)
  li t1, 0x00008067
  sw t1, 12(t0)
  /* at +0x300: "lw a2, 0(s0); add a0, a0, a2; addi a1, a1, -1; bnez a1, -12; ret": loads
     from AXI space while fetch lines are in flight (two read IDs) */
  li t0, AXI_CODE + 0x300
  li t1, 0x00042603
  sw t1, 0(t0)
  li t1, 0x00c50533
  sw t1, 4(t0)
  li t1, 0xfff58593
  sw t1, 8(t0)
  li t1, 0xfe059ae3
  sw t1, 12(t0)
  li t1, 0x00008067
  sw t1, 16(t0)
  fence.i
  li a0, 0
  li t0, AXI_CODE
  jalr t0
  check_eq a0, 48, 30
  li a0, 0
  li a1, 10
  li t0, AXI_CODE + 0x300
  jalr t0
  check_eq a0, 0xab5600a8, 29
  li a0, 0
  li a1, 25
  li t0, AXI_CODE + 0x200
  jalr t0
  check_eq a0, 50, 31

  /* 5: code ending just before the SLVERR region: "addi a0, a0, 5; ret" at 0x8000_3ff8 */
  li t0, AXI_EDGE - 8
  li t1, 0x00550513
  sw t1, 0(t0)
  li t1, 0x00008067
  sw t1, 4(t0)
  fence.i
  li a0, 0
  li t0, AXI_EDGE - 8
  jalr t0
  check_eq a0, 5, 32
  lw t1, 0(s11)
  check_eq t1, 3, 33
#if IND_BIU_IFAULT_FIRST
  /* a jump into the error region: the fault is taken, the handler returns to ra */
  li a0, 7
  li t0, AXI_SERR + 0x100
  jalr t0
  check_eq a0, 7, 34
  trap_expect 4, 1, AXI_SERR + 0x100, 35
  lw t1, 12(s11)
  li t2, AXI_SERR + 0x100
  bne t1, t2, fail36
#endif

  /* 6: "c.nop; addi a0, a0, 9" at 0x8000_5ffc: the 32-bit instruction's second half is in
     the DECERR region. The c.nop commits; the addi faults with mtval = its pc + 2. */
  li t0, AXI_DERR - 4
  li t1, 0x0001
  sh t1, 0(t0)
  li t1, 0x0513               /* low half of addi a0, a0, 9 (0x00950513) */
  sh t1, 2(t0)
  fence.i
  li a0, 0
  li t0, AXI_DERR - 4
  jalr t0
  check_eq a0, 0, 37
  trap_expect (4+IND_BIU_IFAULT_FIRST), 1, AXI_DERR, 38
  lw t1, 12(s11)
  li t2, AXI_DERR - 2
  bne t1, t2, fail39

  /* 7: write errors */
  preg_rd a0, OD_IRQ_BERRST
  check_eq a0, 0, 40
  li t0, 0x12345678
  li t3, AXI_SERR + 0x200
  sw t0, 0(t3)
  li s1, 2000
1:
  preg_rd a0, OD_IRQ_BERRST
  andi a0, a0, 1
  bnez a0, 2f
  addi s1, s1, -1
  bnez s1, 1b
  OD_FAIL(41)
2:
  preg_rd a0, OD_IRQ_BERRST
  check_eq a0, 1, 42
  preg_rd a0, OD_IRQ_BERRADDR
  check_eq a0, AXI_SERR + 0x200, 43
  preg_wr OD_IRQ_BERRST, 3
  preg_rd a0, OD_IRQ_BERRST
  check_eq a0, 0, 44
  /* two errors, a halfword and a byte: pending and overflow, the first address */
  li t3, AXI_SERR + 0x302
  sh t0, 0(t3)
  li t3, AXI_DERR + 0x5
  sb t0, 0(t3)
  fence
  li s1, 2000
1:
  preg_rd a0, OD_IRQ_BERRST
  li t1, 3
  beq a0, t1, 2f
  addi s1, s1, -1
  bnez s1, 1b
  OD_FAIL(45)
2:
  preg_rd a0, OD_IRQ_BERRADDR
  check_eq a0, AXI_SERR + 0x302, 46
  preg_wr OD_IRQ_BERRST, 3
  preg_rd a0, OD_IRQ_BERRST
  check_eq a0, 0, 47
  /* a good store and load after the errors */
  li t0, 0x600d600d
  sw t0, 64(s0)
  lw a0, 64(s0)
  check_eq a0, 0x600d600d, 48
  /* no fault was taken by the stores */
  lw t1, 0(s11)
  check_eq t1, (4+IND_BIU_IFAULT_FIRST), 49

  /* 8: FENCE after a run of posted stores */
  li t0, 0x100
  sw t0, 96(s0)
  addi t0, t0, 1
  sw t0, 100(s0)
  addi t0, t0, 1
  sw t0, 104(s0)
  addi t0, t0, 1
  sw t0, 108(s0)
  addi t0, t0, 1
  sw t0, 112(s0)
  addi t0, t0, 1
  sw t0, 116(s0)
  fence
  lw a0, 116(s0)
  check_eq a0, 0x105, 50
  lw a0, 96(s0)
  check_eq a0, 0x100, 51
  OD_PASS

fail22:
  OD_FAIL(22)
fail36:
  OD_FAIL(36)
fail39:
  OD_FAIL(39)

/* Trap handler: records the trap; an instruction access fault returns to ra (the faulting
   code was called with jalr), any other trap resumes after the trapping instruction (read
   from ITCM) */
  .balign 4
trap_h:
  csrw mscratch, t5
  la t5, trec
  sw t6, 16(t5)
  lw t6, 0(t5)
  addi t6, t6, 1
  sw t6, 0(t5)
  csrr t6, mcause
  sw t6, 4(t5)
  csrr t6, mtval
  sw t6, 8(t5)
  csrr t6, mepc
  sw t6, 12(t5)
  csrr t6, mcause
  addi t6, t6, -1
  bnez t6, 1f
  csrw mepc, ra
  j 3f
1:
  csrr t6, mepc
  lhu t6, 0(t6)
  andi t6, t6, 3
  addi t6, t6, -3
  csrr t5, mepc
  bnez t6, 2f
  addi t5, t5, 2
2:
  addi t5, t5, 2
  csrw mepc, t5
3:
  la t5, trec
  lw t6, 16(t5)
  csrr t5, mscratch
  mret

  .bss
  .balign 4
trec:
  .space 20
