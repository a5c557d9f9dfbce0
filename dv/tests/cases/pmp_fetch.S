/* pmp_fetch: instruction-fetch checks of doc/pmp.rst in user mode. Entry 0 is TOR from 0 over
   the main code; the blocks after PMP_HANDLER are executable only through the entries the test
   sets. A 32-bit instruction straddling the end of an X region: at halfword 1 of a line whose
   word 1 is denied and at halfword 3 whose next line's word 0 is denied (instruction access
   fault, mepc = pc, mtval = pc + 2, raw = the first parcel); a 16-bit instruction whose parcel
   is denied (mtval = pc); the fetch fault before the illegal instruction it would be; code in
   AXI space denied (no X), allowed, and a line with word 0 allowed and word 1 denied (NA4); a
   hardware-loop body run from the loop buffer (lock mode) whose X is then removed: the next
   fetch of the body faults, and runs again once X is back. Expected values by hand. */
#include "od_test.h"
#include "od_pmp_test.h"
  .option norvc

.macro ok code, insn:vararg
  probe \insn
  expect_ok \code
.endm
.macro bad c, sym, code, insn:vararg
  probe \insn
  la t5, \sym
  expect_fault \c, t5, \code
.endm
/* expect the raw bits of the last trap record: mepc is checked, raw through the scoreboard */
.macro epc_is sym, code
  la t5, \sym
  beq s8, t5, 94f
  pmp_fail \code
94:
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  OD_TRAP_INIT pmp_handler
  li s11, 0
  pmp_word t0, code_end
  csrw pmpaddr0, t0
  li t0, PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  li a2, 0
  /* straddle A: entry 1 TOR [code_end, sa + 4) X: the instruction at sa + 2 has its second
     parcel in the denied word sa + 4 */
  pmp_word t0, sa, 4
  csrw pmpaddr1, t0
  li t0, (PMP_TOR | PMP_X) << 8 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  to_user u1
u1:
  bad EXC_INSTR_ACCESS, sa+4, 1, jal ra, sa
  epc_is sa+2, 2
  check_eq a2, 1, 3          /* the 16-bit instruction at sa ran */
  /* the 16-bit instruction at sa + 6: its only parcel is denied, mtval = pc */
  bad EXC_INSTR_ACCESS, sa+6, 4, jal ra, sa + 6
  epc_is sa+6, 5
  to_machine
  /* straddle B: X up to sb + 8: the instruction at sb + 6 has its second parcel in word 0 of
     the next line */
  pmp_word t0, sb, 8
  csrw pmpaddr1, t0
  to_user u2
u2:
  li a2, 0
  bad EXC_INSTR_ACCESS, sb+8, 6, jal ra, sb
  epc_is sb+6, 7
  check_eq a2, 1, 8
  to_machine
  /* with X up to sb + 16 both blocks run */
  pmp_word t0, sb, 16
  csrw pmpaddr1, t0
  to_user u3
u3:
  li a2, 0
  ok 9, jal ra, sa            /* sa falls through into sb: 0x12 + 0x11 */
  ok 10, jal ra, sb
  check_eq a2, 0x34, 11
  /* an illegal instruction in a denied word reports the fetch fault */
  bad EXC_INSTR_ACCESS, ill, 12, jal ra, ill
  to_machine
  /* the same word allowed: illegal instruction, mtval = the instruction bits */
  pmp_word t0, ill, 4
  csrw pmpaddr1, t0
  li s2, 0xffffffff
  to_user u4
u4:
  probe jal ra, ill
  expect_fault EXC_ILLEGAL, s2, 13
  to_machine

  /* AXI space: addi a2, a2, 1; addi a2, a2, 2; ret at 0x8000_0000 */
  li s3, 0x80000000
  li t0, 0x00160613
  sw t0, 0(s3)
  li t0, 0x00260613
  sw t0, 4(s3)
  li t0, 0x00008067
  sw t0, 8(s3)
  fence
  fence.i
  /* entry 2: NAPOT 16 bytes at 0x8000_0000 with R W, no X */
  li t0, 0x20000001
  csrw pmpaddr2, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W) << 16 | (PMP_TOR | PMP_X) << 8 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  to_user u5
u5:
  li a2, 0
  probe jalr ra, 0(s3)
  expect_fault EXC_INSTR_ACCESS, s3, 20
  to_machine
  li t0, (PMP_NAPOT | PMP_X) << 16 | (PMP_TOR | PMP_X) << 8 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  to_user u6
u6:
  li a2, 0
  ok 21, jalr ra, 0(s3)
  check_eq a2, 3, 22
  to_machine
  /* NA4 X on the first word only: the line is read, its second word faults */
  li t0, 0x20000000
  csrw pmpaddr2, t0
  li t0, (PMP_NA4 | PMP_X) << 16 | (PMP_TOR | PMP_X) << 8 | PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  addi s4, s3, 4
  to_user u7
u7:
  li a2, 0
  probe jalr ra, 0(s3)
  expect_fault EXC_INSTR_ACCESS, s4, 23
  check_eq a2, 1, 24
  to_machine

  /* loop buffer: entry 2 NAPOT 16 over the loop body (X), entry 3 NAPOT 64 over the routine
     (X); lock mode on while the routine runs once, so its lines stay in the buffer */
  pmp_napot t0, lb_body, 16
  csrw pmpaddr2, t0
  pmp_napot t0, lb_fn, 64
  csrw pmpaddr3, t0
  li t0, (PMP_NAPOT | PMP_X) << 24 | (PMP_NAPOT | PMP_X) << 16 | (PMP_TOR | PMP_X) << 8 | \
         PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  lbctl LB_INVAL
  li t0, 1
  csrw CSR_ODLBCTL, t0
  to_user u8
u8:
  li a2, 0
  ok 30, jal ra, lb_fn
  check_eq a2, 8, 31
  to_machine
  csrw CSR_ODLBCTL, zero
  /* X removed from the body (entry 2 R only): the first body fetch after the loop setup
     faults, with the body's lines still in the buffer */
  li t0, (PMP_NAPOT | PMP_X) << 24 | (PMP_NAPOT | PMP_R) << 16 | (PMP_TOR | PMP_X) << 8 | \
         PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  to_user u9
u9:
  li a2, 0
  bad EXC_INSTR_ACCESS, lb_body, 32, jal ra, lb_fn
  check_eq a2, 0, 33
  to_machine
  csrw CSR_LP0COUNT, zero
  /* X back: the routine runs again */
  li t0, (PMP_NAPOT | PMP_X) << 24 | (PMP_NAPOT | PMP_X) << 16 | (PMP_TOR | PMP_X) << 8 | \
         PMP_TOR | PMP_R | PMP_X
  csrw pmpcfg0, t0
  to_user u10
u10:
  li a2, 0
  ok 34, jal ra, lb_fn
  check_eq a2, 8, 35
  to_machine
  lbctl LB_UNLOCK
  lbctl LB_INVAL
  OD_PASS

  PMP_HANDLER

  /* blocks outside entry 0 (after code_end) */
  .balign 16
code_end:
  .word 0, 0
sa:                           /* a line: c.addi a2, 1 | addi a2, a2, 0x10 | c.addi a2, 1 */
  .half 0x0605
  .half 0x0613, 0x0106
  .half 0x0605
sb:                           /* a line: c.addi a2, 1 | c.nop | c.nop | addi (straddling) */
  .half 0x0605
  .half 0x0001
  .half 0x0001
  .half 0x0613, 0x0106        /* addi a2, a2, 0x10 at sb + 6 */
  .half 0x8082                /* ret at sb + 10 */
  .half 0x0001
  .balign 8
ill:
  .word 0xffffffff
  .word 0
  .balign 64
lb_fn:
  nop
  nop
  nop
  lpsetupi 0, 8, lb_end
lb_body:
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  addi a5, a5, 1
lb_end:
  ret
