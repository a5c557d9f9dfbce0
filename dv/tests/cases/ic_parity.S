/* ic_parity: parity errors injected through ICINJ (doc/icache.rst, Parity errors): a lookup
   that finds a data or tag parity error is a miss (the line is invalidated and fetched again),
   the event is counted in ICPERRCNT, recorded in ICPREC and ICPRECADDR and reported to the ECC
   status (ECCSTAT.CEP), and the program runs on with the right instructions. Run with
   +test=ic +ic_lat=L. The routine (a0 += 7 over one cache line, A) is timed after each
   preparation (IC_RUN, third call); with kind 6 every call is prepared by odicinva, an ICINJ
   arm and an untimed call of A, whose fill is the next line written into the arrays, so the
   timed call finds the injected error. The reference for the misses is a plain miss of A
   (odicinva before each call, cache enabled): a part that fails its parity check is not
   available and is the head's miss in its L2 cycle, as a part that misses its tag (Request queue
   and lookup, Head evaluation), so both cost L + 3 over a hit. An uncached reference does not
   fit a routine of four fetch lines: uncached fetch has no fixed timing over several lines
   (doc/fetch.rst). Figures:
     #0  data parity (word 0 of fetch line 0) - plain miss: 0
     #1  ICPERRCNT after the three timed calls: 3
     #2  ICPREC + 16 x (ICPRECADDR is the line of A): 17 (valid, data, way 0: both ways were
         invalid at the fill)
     #3  ECCSTAT.CEP: 1
     #4  ICINJ after the fills (ARM used, fields 0 as written): 0
     #5  tag parity - plain miss: 0
     #6  ICPREC + 16 x (ICPRECADDR is the line of A) after it: 19 (valid, tag, way 0)
     #7  a later call (the line fetched again, clean) - hit: 0
   The program checks the sum in a0 after every run (7 per call). */
#include "ic_common.inc"

#define CODE IC_CODE
#define CTL_ON (IC_CTL_EN | IC_CTL_PCHK | IC_CTL_ALLOC(3))
#define INJ_ARM 0x1
#define INJ_TAG 0x2

  .text
  .globl main
main:
  ic_copy CODE, ic_r_add, ic_r_add_end
  li s0, CODE
  ic_ctl CTL_ON
  li a0, 0
  IC_RUN 1, s0, s2, s7
  check_eq a0, 21, 6
  li a0, 0
  IC_RUN 0, s0, s2, s1
  check_eq a0, 21, 2
  /* clear the count, the record and CEP */
  li s8, PERIPH + 0x3000
  li t0, 1
  sw zero, (IC_REG_PERRCNT - 0x3000)(s8)
  sw t0, (IC_REG_PREC - 0x3000)(s8)
  sw t0, (ECC_REG_STAT - 0x3000)(s8)
  li s9, PERIPH + IC_REG_INJ
  li s10, INJ_ARM
  li a0, 0
  IC_RUN 6, s0, s2, s3, s0
  check_eq a0, 42, 3
  fence
  IC_DIFF a2, s3, s7
  OD_RESULT a2
  lw a2, (IC_REG_PERRCNT - 0x3000)(s8)
  OD_RESULT a2
  jal prec
  OD_RESULT a2
  lw a2, (ECC_REG_STAT - 0x3000)(s8)
  andi a2, a2, 1
  OD_RESULT a2
  lw a2, (IC_REG_INJ - 0x3000)(s8)
  OD_RESULT a2
  /* tag parity */
  li t0, 1
  sw t0, (IC_REG_PREC - 0x3000)(s8)
  li s10, INJ_ARM | INJ_TAG
  li a0, 0
  IC_RUN 6, s0, s2, s4, s0
  check_eq a0, 42, 4
  fence
  IC_DIFF a2, s4, s7
  OD_RESULT a2
  jal prec
  OD_RESULT a2
  li a0, 0
  IC_RUN 0, s0, s2, s5
  check_eq a0, 21, 5
  IC_DIFF a2, s5, s1
  OD_RESULT a2
  OD_PASS

  /* a2 = ICPREC + 16 x (ICPRECADDR is the line of A) */
prec:
  lw a2, (IC_REG_PRECADDR - 0x3000)(s8)
  li t0, CODE
  xor a2, a2, t0
  seqz a2, a2
  slli a2, a2, 4
  lw t0, (IC_REG_PREC - 0x3000)(s8)
  add a2, a2, t0
  ret

  IC_ROUTINES
