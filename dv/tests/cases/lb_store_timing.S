/* lb_store_timing: the cycle count of code that stores and loads does not depend on the
   loop-buffer state (the requirements: every loop takes a known number of cycles;
   doc/architecture.rst, Determinism; doc/loop_buffer.rst: hit or miss never changes the cycle
   count; doc/interfaces.rst, ITCM fetch port: a hit or miss never changes timing).
   Twelve subroutines in the ITCM, each n x (memory access, ADDI, ADDI) with a return:
     V0  n = 12, SW into an ITCM data area (.idata)      V6   n = 12, SH and SB into X DTCM
     V1  n = 12, SH and SB into the ITCM data area       V7   n = 4, as V0
     V2  n = 12, SW into X DTCM                          V8   n = 8, as V0
     V3  n = 12, SW into Y DTCM                          V9   n = 4, as V1
     V4  n = 12, SW into the ITCM data area, then LW     V10  n = 8, as V4
         of another word of it (ADDI once)               V11  n = 4, as V2
     V5  n = 12, SW into X DTCM, then LW from Y DTCM
   Each is called from a timing stub at a 64-byte boundary that executes FENCE (the store
   buffer is empty), reads mcycle, calls the subroutine, and reads mcycle again; D0, D1, D4,
   D7 and D8 time V0, V1, V4, V7 and V8 once more at their call sites instead (FENCE, mcycle,
   JAL, mcycle at an aligned call site). Each is timed in four buffer states, each right after
   a call of the same code (so the branch predictor holds the same entries every time):
     cold     after LBCTL invalidate-all (LBCTL 3): every line is read from the ITCM
     warm     the lines that the previous call left in the buffer (all of a body in
              npu-control; in sensor-hub's 8-line buffer only the lines allocated last, part of
              a body)
     evict4   after a straight-line block of 4 lines (part of the body evicted)
     evict16  after a straight-line block of 16 lines (more of it evicted)
   Layout: 32-bit instructions only. The transfers inside a stub's timed window (its JAL and
   the subroutine's return) sit on odd fetch lines of distinct BTB indices; every other taken
   transfer of the program between a preparing call and its timed call (the call sites, the
   stub's return, the blocks' returns) sits on an even line, so no BTB entry of the window is
   replaced by them in either configuration (doc/fetch.rst, Branch target buffer: direct
   mapped on the low line-address bits). A call site is executed once, so its JAL always
   misses in the BTB.
   Results, per subroutine V0..V11, then D0, D1, D4, D7, D8, in this order, each expected 0 (one
   count in every buffer state): warm - cold, evict4 - cold, evict16 - cold (51 figures).
   The program checks nothing between a preparing call and its timed call (a taken branch there
   could replace a BTB entry of the window).
   Failure codes: 1 the six calls of a subroutine did not add 12 n; 2 an ITCM store did not
   land; 3 an X DTCM store did not land; 4 a Y DTCM store did not land. */
#include "od_test.h"

  .option norvc

/* one subroutine: n x (access, addi, addi) (n a multiple of 4); s0 = store base, s1 = load
   base; the first instruction on an odd line, the return on line (start + 1.5 n), also odd */
.macro sub_body kind, n
  .set i, 0
  .rept \n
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

/* timing stub and subroutine k of kind kind with n repetitions: the stub at a 64-byte boundary
   (line 0 mod 8), its JAL on line 1, its return on line 4; the subroutine from line 9 to its
   return on line 9 + 1.5 n (27, 21 or 15: index 3, 5 or 7 mod 8); a0 = cycles from the first
   mcycle read to the second */
.macro timed k, kind, n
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
  sub_body \kind, \n
.endm

/* a call from an even line */
.macro call_even target
  .balign 16
  jal ra, \target
.endm

/* the four measurements of stub k with bases s0 and s1: three results */
.macro measure k, n, sbase, lbase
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
  check_eq a1, 12 * \n, 1
.endm

/* a timed call of subroutine k straight from the call site: FENCE, mcycle, JAL (on an even
   line; a call site is executed once, so its JAL is never in the BTB), mcycle; a0 = cycles */
.macro dcall k
  .balign 16
  nop
  nop
  fence
  csrr t0, mcycle
  jal ra, sub\k
  csrr t1, mcycle
  sub a0, t1, t0
.endm

/* the four measurements of subroutine k timed at its call sites: three results */
.macro measure_direct k, n, sbase, lbase
  la s0, \sbase
  la s1, \lbase
  li a1, 0
  dcall \k
  lbctl LB_INVAL
  dcall \k
  mv s2, a0
  dcall \k
  mv s3, a0
  call_even evict4
  dcall \k
  mv s4, a0
  dcall \k
  call_even evict16
  dcall \k
  mv s5, a0
  sub t0, s3, s2
  OD_RESULT t0
  sub t0, s4, s2
  OD_RESULT t0
  sub t0, s5, s2
  OD_RESULT t0
  check_eq a1, 12 * \n, 1
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_LOOP_INIT
  li t2, 0x5a5a5a5a
  measure 0, 12, itcm_buf, itcm_buf
  measure 1, 12, itcm_buf, itcm_buf
  measure 2, 12, x_buf, x_buf
  measure 3, 12, y_buf, y_buf
  measure 4, 12, itcm_buf, itcm_buf + 64
  measure 5, 12, x_buf, y_buf
  measure 6, 12, x_buf, x_buf
  measure 7, 4, itcm_buf, itcm_buf
  measure 8, 8, itcm_buf, itcm_buf
  measure 9, 4, itcm_buf, itcm_buf
  measure 10, 8, itcm_buf, itcm_buf + 64
  measure 11, 4, x_buf, x_buf
  measure_direct 0, 12, itcm_buf, itcm_buf
  measure_direct 1, 12, itcm_buf, itcm_buf
  measure_direct 4, 12, itcm_buf, itcm_buf + 64
  measure_direct 7, 4, itcm_buf, itcm_buf
  measure_direct 8, 8, itcm_buf, itcm_buf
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

  timed 0, 0, 12
  timed 1, 1, 12
  timed 2, 2, 12
  timed 3, 3, 12
  timed 4, 4, 12
  timed 5, 5, 12
  timed 6, 6, 12
  timed 7, 0, 4
  timed 8, 0, 8
  timed 9, 1, 4
  timed 10, 4, 8
  timed 11, 2, 4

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
