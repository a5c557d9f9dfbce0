/* lb_store_timing: the cycle count of code that stores and loads does not depend on the
   loop-buffer state (the requirements: every loop takes a known number of cycles;
   doc/architecture.rst, Determinism; doc/loop_buffer.rst: hit or miss never changes the cycle
   count; doc/interfaces.rst, ITCM fetch port: a hit or miss never changes timing).
   Seven subroutines in the ITCM, each 12 x (memory access, ADDI, ADDI) with a return, differ
   only in their accesses:
     V0  SW into an ITCM data area (.idata)
     V1  SH and SB into the ITCM data area (sub-word stores)
     V2  SW into X DTCM
     V3  SW into Y DTCM
     V4  SW into the ITCM data area, then LW of another word of it
     V5  SW into X DTCM, then LW from Y DTCM
     V6  SH and SB into X DTCM
   Each is called from a timing stub at a 64-byte boundary that executes FENCE (the store
   buffer is empty), reads mcycle, calls the subroutine, and reads mcycle again. A stub is
   timed in four buffer states, each right after a call of the same stub (so the branch
   predictor holds the same entries every time):
     cold     after LBCTL invalidate-all (LBCTL 3): every line is read from the ITCM
     warm     the lines that the previous call left in the buffer (all of the body in
              npu-control; in sensor-hub's 8-line buffer only the lines allocated last)
     evict4   after a straight-line block of 4 lines (part of the body evicted)
     evict16  after a straight-line block of 16 lines (more of it evicted)
   Layout: 32-bit instructions only. The transfers inside the timed window (the stub's JAL and
   the subroutine's return) sit on odd fetch lines of distinct BTB indices; every other taken
   transfer of the program between a preparing call and its timed call (the call sites, the
   stub's return, the blocks' returns) sits on an even line, so no BTB entry of the window is
   replaced by them in either configuration (doc/fetch.rst, Branch target buffer: direct
   mapped on the low line-address bits).
   Results, per subroutine V0..V6 in this order, each expected 0 (one count in every buffer
   state): warm - cold, evict4 - cold, evict16 - cold.
   The program checks nothing between a preparing call and its timed call (a taken branch there
   could replace a BTB entry of the window).
   Failure codes: 1 the six calls of a subroutine did not add 6 x 24; 2 an ITCM store did not
   land; 3 an X DTCM store did not land; 4 a Y DTCM store did not land. */
#include "od_test.h"

  .option norvc

#define NREP 12

/* one subroutine: 12 x (access, addi, addi); s0 = store base, s1 = load base; the first
   instruction on an odd line, the return on line (start + 18), also odd */
.macro sub_body kind
  .set i, 0
  .rept NREP
  .if \kind == 0
  sw t2, (4 * i)(s0)
  .elseif \kind == 1
  .if (i % 2) == 0
  sh t2, (2 * i)(s0)
  .else
  sb t2, (2 * i + 1)(s0)
  .endif
  .elseif \kind == 2
  sw t2, (4 * i)(s0)
  .elseif \kind == 3
  sw t2, (4 * i)(s0)
  .elseif \kind == 4
  sw t2, (4 * i)(s0)
  lw t3, (4 * i)(s1)
  .elseif \kind == 5
  sw t2, (4 * i)(s0)
  lw t3, (4 * i)(s1)
  .else
  .if (i % 2) == 0
  sh t2, (2 * i)(s0)
  .else
  sb t2, (2 * i + 1)(s0)
  .endif
  .endif
  .if (\kind == 4) || (\kind == 5)
  addi a1, a1, 2
  .else
  addi a1, a1, 1
  addi a1, a1, 1
  .endif
  .set i, i + 1
  .endr
  ret
.endm

/* timing stub and subroutine of kind k: the stub at a 64-byte boundary (line 0 mod 8), its
   JAL on line 1, its return on line 4; the subroutine from line 9 to its return on line 27
   (index 3 mod 8); a0 = cycles from the first mcycle read to the second */
.macro timed k
  .balign 64
stub\k:
  mv s11, ra
  fence
  csrr t0, mcycle
  jal ra, sub\k
  csrr t1, mcycle
  sub a0, t1, t0
  mv ra, s11
  nop
  ret
  .balign 8
  .rept 8
  nop
  .endr
sub\k:
  sub_body \k
.endm

/* a call from an even line */
.macro call_even target
  .balign 16
  jal ra, \target
.endm

/* the four measurements of stub k with bases s0 and s1: three results */
.macro measure k, sbase, lbase
  la s0, \sbase
  la s1, \lbase
  li a1, 0
  call_even stub\k
  lbctl LB_INVAL
  call_even stub\k
  mv s2, a0
  call_even stub\k
  mv s3, a0
  call_even evict4
  call_even stub\k
  mv s4, a0
  call_even stub\k
  call_even evict16
  call_even stub\k
  mv s5, a0
  sub t0, s3, s2
  OD_RESULT t0
  sub t0, s4, s2
  OD_RESULT t0
  sub t0, s5, s2
  OD_RESULT t0
  check_eq a1, 6 * 24, 1
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  li t2, 0x5a5a5a5a
  measure 0, itcm_buf, itcm_buf
  measure 1, itcm_buf, itcm_buf
  measure 2, x_buf, x_buf
  measure 3, y_buf, y_buf
  measure 4, itcm_buf, itcm_buf + 64
  measure 5, x_buf, y_buf
  measure 6, x_buf, x_buf
  la t0, itcm_buf
  lw t1, 44(t0)
  check_eq t1, 0x5a5a5a5a, 2
  la t0, x_buf
  lw t1, 44(t0)
  check_eq t1, 0x5a5a5a5a, 3
  la t0, y_buf
  lw t1, 44(t0)
  check_eq t1, 0x5a5a5a5a, 4
  OD_PASS

/* straight-line blocks of 4 and 16 lines; their returns on even lines */
  .balign 16
evict4:
  .rept 8
  nop
  .endr
  ret
  .balign 16
evict16:
  .rept 32
  nop
  .endr
  ret

  timed 0
  timed 1
  timed 2
  timed 3
  timed 4
  timed 5
  timed 6

  .section .idata, "aw", @progbits
  .balign 8
itcm_buf:
  .space 128

  .section .data
  .balign 8
x_buf:
  .space 64

  .section .ydata, "aw", @progbits
  .balign 8
y_buf:
  .space 64
