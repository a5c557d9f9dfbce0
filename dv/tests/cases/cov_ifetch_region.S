/* cov_ifetch_region: instruction fetch outside the ITCM and the AXI space (doc/isa.rst, Memory
   and ordering: fetch from the DTCMs or the core-local region raises instruction access fault).
   Jumps to the first and the last word of X DTCM and Y DTCM and into the core-local region,
   each by JALR with the return address in ra; the handler records mcause, mtval and mepc and
   resumes at ra. Checks cause 1 (instruction access fault), mtval and mepc equal to the target,
   that the jump wrote ra, and that the instruction after each jump then runs normally. */
#include "od_test.h"

/* Memory map (doc/integration.rst, Memory map) */
#define XDTCM_BASE  0x00020000
#define YDTCM_BASE  0x00030000
#define PERIPH_BASE 0x00040000
#ifdef OD_CFG_sensor
#define DTCM_BYTES 4096
#else
#define DTCM_BYTES 65536
#endif

/* jump to addr; the handler must return to the next instruction with the trap recorded */
.macro fetch_fault n, addr, code
  li t1, \addr
  jalr ra, 0(t1)
  la t0, rec
  lw t2, 0(t0)
  check_eq t2, \n, \code
  lw t2, 4(t0)
  check_eq t2, EXC_INSTR_ACCESS, \code + 1
  lw t2, 8(t0)
  check_eq t2, \addr, \code + 2
  lw t2, 12(t0)
  check_eq t2, \addr, \code + 3
  addi s1, s1, 1
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_TRAP_INIT fetch_handler
  li s1, 0
  fetch_fault 1, XDTCM_BASE, 10
  fetch_fault 2, XDTCM_BASE + DTCM_BYTES - 4, 20
  fetch_fault 3, YDTCM_BASE, 30
  fetch_fault 4, YDTCM_BASE + DTCM_BYTES - 4, 40
  fetch_fault 5, PERIPH_BASE, 50
  fetch_fault 6, PERIPH_BASE + 0x100, 60
  /* a compressed jump into X DTCM, 2-byte aligned target */
  li t1, XDTCM_BASE + 0x102
  c.jalr t1
  la t0, rec
  lw t2, 0(t0)
  check_eq t2, 7, 70
  lw t2, 4(t0)
  check_eq t2, EXC_INSTR_ACCESS, 71
  lw t2, 8(t0)
  check_eq t2, XDTCM_BASE + 0x102, 72
  check_eq s1, 6, 73
  OD_PASS
fail:
  OD_FAIL(1)

/* Records the trap and resumes at ra (the instruction after the faulting jump) */
  .balign 4
fetch_handler:
  la t5, rec
  lw t6, 0(t5)
  addi t6, t6, 1
  sw t6, 0(t5)
  csrr t6, mcause
  sw t6, 4(t5)
  csrr t6, mtval
  sw t6, 8(t5)
  csrr t6, mepc
  sw t6, 12(t5)
  csrw mepc, ra
  mret

  .bss
  .balign 4
rec:
  .space 16   /* count, mcause, mtval, mepc */
