/*
 * crt0.S: start-up code of the Omaha-DSP test programs.
 *
 * Runs from the boot address (start of .text in ITCM). Clears every GPR (the register file has
 * no reset, and the reference model and QEMU start from zero), points sp at the top of X DTCM,
 * clears .bss and .ybss, calls main and passes its return value to od_finish. It accesses no
 * CSR, so base-ISA programs also run unchanged under QEMU user mode.
 *
 * End-of-test convention: od_finish writes (code << 1) | 1 to the word tohost: 1 is a pass,
 * anything else a failure with the given code. The test bench ends the test when that store
 * retires. The exit system call that follows ends QEMU user-mode runs; on the core it is never
 * reached before the test bench stops.
 */
#include "od_dsp_asm.h"

  .section .text.init, "ax"
  .globl _start
_start:
  .irp n, 1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  li x\n, 0
  .endr
  la sp, __stack_top
  la gp, __global_pointer$
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sw zero, 0(t0)
  addi t0, t0, 4
  j 1b
2:
  la t0, __ybss_start
  la t1, __ybss_end
3:
  bgeu t0, t1, 4f
  sw zero, 0(t0)
  addi t0, t0, 4
  j 3b
4:
  li t0, 0
  li t1, 0
  call main

  /* a0: 0 pass, else failure code */
  .globl od_finish
od_finish:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sw a0, 0(t0)
  srli a0, a0, 1
  li a7, 93
  ecall
5:
  j 5b

  .section .tohost, "aw", @progbits
  .balign 8
  .globl tohost
tohost:
  .word 0
  .globl result
result:
  .word 0
