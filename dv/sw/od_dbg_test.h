/*
 * od_dbg_test.h: assembler macros of the debug test programs (dv/tests/cases/dbg_*.S), on top
 * of od_test.h. A program talks to the debug sequence of its test (od_test_dbg, +dbg_seq=) by
 * writing mscratch with the tag 0xA in [31:28], a code in [7:0] and an argument in [27:8]
 * (od_dbg_mbox):
 *
 *   dbg_sync point     0x60 SYNC: the program has reached `point` and runs on (uses t6)
 *   dbg_wait point     0x61 WAIT: a7 = 0, the command, then a spin until a7 != 0; the sequence
 *                      halts the core, does its work, sets a7 (GPR window) and resumes, or sets
 *                      DPC past the spin (uses t6, a7)
 *   dbg_expect n       0x62 EXPECT: at least n debug halts by the end of the test (uses t6)
 *   dbg_tail           a short delay loop before the end of the test, so that the transfer of
 *                      the sequence's last RESUME completes before the program stores tohost
 *                      (the core leaves the halted state before that transfer completes; uses t6)
 *   DBG_VAL(n)         the pattern the sequences write to x[n] (and the program checks)
 */
#ifndef OD_DBG_TEST_H
#define OD_DBG_TEST_H

#include "od_test.h"

#define DBGC_SYNC   0x60
#define DBGC_WAIT   0x61
#define DBGC_EXPECT 0x62

#define DBG_VAL(n)  (0xDB000000 | ((n) << 8) | (n))

#ifdef __ASSEMBLER__

.macro dbg_cmd code, arg
  li t6, (0xA << 28) | (((\arg) & 0xFFFFF) << 8) | (\code)
  csrw mscratch, t6
.endm

.macro dbg_sync point
  dbg_cmd DBGC_SYNC, \point
.endm

.macro dbg_wait point
  li a7, 0
  dbg_cmd DBGC_WAIT, \point
98:
  beqz a7, 98b
.endm

.macro dbg_expect n
  dbg_cmd DBGC_EXPECT, \n
.endm

.macro dbg_tail
  li t6, 64
97:
  addi t6, t6, -1
  bnez t6, 97b
.endm

#endif
#endif
