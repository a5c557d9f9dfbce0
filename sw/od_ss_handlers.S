/*
 * od_ss_handlers.S: shadow-stack spill and fill handlers (interface in sw/include/od_ss.h).
 *
 * The sequences are those of the trap page (Shadow stack): spill reads the 21 window words of
 * the oldest hardware entry (odssidx, then odssdata) onto the software stack and writes SPILL;
 * fill writes the 21 words of the most recently spilled entry into the staging entry and writes
 * FILL. SPILL and FILL are issued with csrs so that odssctl.EXC, which the exception entry set,
 * stays set and the closing MRET is an exception return. Exceptions leave mstatus.MIE clear, so
 * nothing interrupts the handlers. Every register is restored.
 */
#include "od_dsp_regs.h"
#include "od_ss.h"

  .section .text.od_ss, "ax"
  .option push
  .option norvc

  .balign 4
  .globl od_ss_trap_vector
od_ss_trap_vector:
  sw t0, -4(sp)
  csrr t0, mcause
  addi t0, t0, -OD_EXC_SS_OVERFLOW
  beqz t0, 1f
  addi t0, t0, -1
  beqz t0, 2f
  lw t0, -4(sp)
  j od_trap_other
1:
  lw t0, -4(sp)
  j od_ss_spill
2:
  lw t0, -4(sp)
  j od_ss_fill

  .balign 4
  .globl od_ss_spill
od_ss_spill:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  la t0, od_ss_sw_top
  lw t1, 0(t0)
  bnez t1, 1f
  la t1, od_ss_sw_area          /* first use: the stack is empty */
1:
  la t0, od_ss_sw_end
  bgeu t1, t0, od_ss_sw_full
  li t2, 0
2:
  csrw OD_CSR_ODSSIDX, t2
  csrr t0, OD_CSR_ODSSDATA
  sw t0, 0(t1)
  addi t1, t1, 4
  addi t2, t2, 1
  li t0, OD_SSW_WORDS
  blt t2, t0, 2b
  la t0, od_ss_sw_top
  sw t1, 0(t0)
  li t0, OD_SSCTL_SPILL
  csrs OD_CSR_ODSSCTL, t0
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret

  .balign 4
  .globl od_ss_fill
od_ss_fill:
  addi sp, sp, -16
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  la t0, od_ss_sw_top
  lw t1, 0(t0)
  la t2, od_ss_sw_area + OD_SS_ENTRY_BYTES
  bltu t1, t2, 3f                /* nothing spilled: return without a fill */
  addi t1, t1, -OD_SS_ENTRY_BYTES
  sw t1, 0(t0)
  li t2, 0
2:
  csrw OD_CSR_ODSSIDX, t2
  lw t0, 0(t1)
  csrw OD_CSR_ODSSDATA, t0
  addi t1, t1, 4
  addi t2, t2, 1
  li t0, OD_SSW_WORDS
  blt t2, t0, 2b
  li t0, OD_SSCTL_FILL
  csrs OD_CSR_ODSSCTL, t0
3:
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  addi sp, sp, 16
  mret

  /* defaults of the weak symbols: wait forever */
  .balign 4
  .weak od_trap_other
od_trap_other:
  j od_trap_other
  .weak od_ss_sw_full
od_ss_sw_full:
  j od_ss_sw_full

  .option pop

  .section .bss.od_ss, "aw", @nobits
  .balign 4
  .globl od_ss_sw_top
od_ss_sw_top:
  .space 4
  .globl od_ss_sw_area
od_ss_sw_area:
  .space OD_SS_SW_ENTRIES * OD_SS_ENTRY_BYTES
  .globl od_ss_sw_end
od_ss_sw_end:
