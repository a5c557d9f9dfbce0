/*
 * od_irq.h: assembler macros of the interrupt test programs (dv/tests/cases/irq_*.S), on top of
 * od_test.h and the shipped register header (sw/include/od_dsp_regs.h).
 *
 *   IRQ_N, IRQ_NSRC, IRQ_DEPTH     external sources, all sources, shadow-stack depth of the
 *                                  configuration the program is built for (-DOD_CFG_npu or
 *                                  -DOD_CFG_sensor, dv/dv.mk)
 *   IRQ_BERR, IRQ_TIMER, IRQ_SOFT  IDs of the internal sources
 *   irq_cmd code, arg              command to the interrupt agent through mscratch (the tag 0xA
 *                                  in [31:28]; od_irq_mbox): IRQC_* codes below; uses t6
 *   irq_raise pin, delay / irq_lower / irq_pulse   pin commands, delay in cycles from the
 *                                  command's retirement
 *   irq_pair a, b, gap             pulses on pin a (16 cycles after the command, or the delay
 *                                  of irq_pbase) and on pin b `gap` cycles later
 *   irq_pbase delay                delay of pin a in the irq_pair commands that follow (0: 16)
 *   irq_pskew n                    n cycles added to the gap of the irq_pair commands that follow
 *   irq_expect n                   at least n entries must have been measured by the end
 *   preg_wr off, value / preg_rd rd, off   core-local register store / load (32-bit, t5, t6)
 *   irq_src id, prio, flags        CTRL[id] = EN | PRIO(prio) | flags
 *   irq_pend id                    set the edge latch of edge source id (software trigger)
 *   IRQ_VTAB name, handler         a vector table in .idata (ITCM, 512-byte aligned), every
 *                                  entry the address of handler
 *   vtab_set name, id, handler     entry id of the table = handler (then FENCE before use)
 *   irq_on mie_bits                mie |= bits, mstatus.MIE = 1; irq_off clears mstatus.MIE
 *   irq_id rd                      rd = ID of the running handler (mcause - 16, interrupt bit
 *                                  dropped)
 *   hsave / hrestore               push / pop t0..t6 on sp (32 bytes): a handler that another
 *                                  one can preempt, or that preempts, keeps the interrupted
 *                                  code's temporaries (the hardware saves no integer register)
 */
#ifndef OD_IRQ_H
#define OD_IRQ_H

#include "od_test.h"
#include "od_dsp_regs.h"
#include "od_ss.h"

#ifdef OD_CFG_sensor
#define IRQ_N      16
#define IRQ_DEPTH  2
#else
#define IRQ_N      64
#define IRQ_DEPTH  4
#endif
#define IRQ_NSRC   (IRQ_N + 5)
#define IRQ_BERR   (IRQ_N)
#define IRQ_TIMER  (IRQ_N + 1)
#define IRQ_SOFT   (IRQ_N + 2)
#define PERIPH     0x00040000

#define IRQC_RAISE  0x50
#define IRQC_LOWER  0x51
#define IRQC_PULSE  0x52
#define IRQC_WIDTH  0x53
#define IRQC_PHASE  0x54
#define IRQC_STORM  0x55
#define IRQC_EMASK  0x56
#define IRQC_LMASK  0x57
#define IRQC_LOWALL 0x58
#define IRQC_EXPECT 0x59
#define IRQC_PAIR   0x5A
#define IRQC_PBASE  0x5B
#define IRQC_PSKEW  0x5C

#ifdef __ASSEMBLER__

.macro irq_cmd code, arg
  li t6, (0xA << 28) | (((\arg) & 0xFFFFF) << 8) | (\code)
  csrw mscratch, t6
.endm

.macro irq_raise pin, delay
  irq_cmd IRQC_RAISE, ((\pin) & 0x7F) | ((\delay) << 7)
.endm

.macro irq_lower pin, delay
  irq_cmd IRQC_LOWER, ((\pin) & 0x7F) | ((\delay) << 7)
.endm

.macro irq_pulse pin, delay
  irq_cmd IRQC_PULSE, ((\pin) & 0x7F) | ((\delay) << 7)
.endm

.macro irq_pair pina, pinb, gap
  irq_cmd IRQC_PAIR, ((\pina) & 0x7F) | (((\pinb) & 0x7F) << 7) | (((\gap) & 0x3F) << 14)
.endm

.macro irq_pbase delay
  irq_cmd IRQC_PBASE, \delay
.endm

.macro irq_pskew n
  irq_cmd IRQC_PSKEW, \n
.endm

.macro irq_expect n
  irq_cmd IRQC_EXPECT, \n
.endm

.macro preg_wr off, value
  li t5, PERIPH + (\off)
  li t6, \value
  sw t6, 0(t5)
.endm

.macro preg_rd rd, off
  li t5, PERIPH + (\off)
  lw \rd, 0(t5)
.endm

.macro irq_src id, prio, flags
  preg_wr OD_IRQ_CTRL(\id), (OD_IRQ_CTRL_EN | OD_IRQ_CTRL_PRIO(\prio) | (\flags))
.endm

.macro irq_pend id
  preg_wr OD_IRQ_PEND((\id) >> 5), (1 << ((\id) & 31))
.endm

.macro IRQ_VTAB name, handler
  .pushsection .idata, "aw", @progbits
  .balign 512
  .globl \name
\name:
  .rept IRQ_NSRC
  .word \handler
  .endr
  .popsection
.endm

.macro vtab_set name, id, handler
  la t5, \name + 4 * (\id)
  la t6, \handler
  sw t6, 0(t5)
.endm

.macro vtab_use name
  fence
  la t6, \name
  csrw CSR_ODVTAB, t6
.endm

.macro irq_on bits
  li t6, \bits
  csrs mie, t6
  csrsi mstatus, 8
.endm

.macro irq_off
  csrci mstatus, 8
.endm

.macro hsave
  addi sp, sp, -32
  sw t0, 0(sp)
  sw t1, 4(sp)
  sw t2, 8(sp)
  sw t3, 12(sp)
  sw t4, 16(sp)
  sw t5, 20(sp)
  sw t6, 24(sp)
.endm

.macro hrestore
  lw t0, 0(sp)
  lw t1, 4(sp)
  lw t2, 8(sp)
  lw t3, 12(sp)
  lw t4, 16(sp)
  lw t5, 20(sp)
  lw t6, 24(sp)
  addi sp, sp, 32
.endm

.macro irq_id rd
  csrr \rd, mcause
  andi \rd, \rd, 0x7F
  addi \rd, \rd, -OD_IRQ_CAUSE_BASE
.endm

#endif /* __ASSEMBLER__ */
#endif /* OD_IRQ_H */
