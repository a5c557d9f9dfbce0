/* dsp_mac: the MAC unit at the top level (doc/isa.rst MAC and accumulator operations,
   doc/mac.rst). Every MAC operation in integer and fractional mode; the fractional -1 x -1
   saturation and the per-lane V of the dual forms; 40-bit accumulate saturation at both ends;
   extracts with every rounding, shifts 0, 1, 16 and 31, 16- and 32-bit saturation (V in
   odgprsat) and the packed pair; accumulator moves, clears and reads; the accumulator CSRs and
   the V flags in odflags; back-to-back MACs on one accumulator with every kind of reader right
   behind; predicates on accumulator flags true and false (and static and GPR predicates of
   MAC-class instructions); a MAC in slot 1 paired with a dual load in slot 0 in both orders
   (the dual-issue event count of 16 bundles is the result figure); MACs around an E2 hold (a
   data-side ITCM load); a MAC next to a trapping load and next to a mispredicted branch; the
   illegal encodings.
   The expected values (check table at the end) follow the instruction-set page; the
   scoreboard checks every retired instruction against the reference model besides. The
   checks are subroutines reading that table, so the program fits the sensor-hub ITCM. */
#include "od_test.h"

.macro expect_trap n, cause, code
  la t0, od_trap_rec
  lw t1, 0(t0)
  check_eq t1, \n, \code
  lw t1, 4(t0)
  check_eq t1, \cause, \code + 1
.endm

  .text
  .globl main
main:
  OD_DSP_INIT
  OD_MAC_INIT
  OD_TRAP_INIT od_skip_handler
  la s11, expect

  /* integer products: lo1 = -2, hi1 = 3, lo2 = 32767, hi2 = 5 */
  li s0, 0x0003fffe
  li s1, 0x00057fff
  muld 0, s0, s1
  jal chk_acc0
  jal chk_acc1
  macd 0, s0, s1
  jal chk_acc0
  jal chk_acc1
  macd 0, s0, s1
  jal chk_acc0
  jal chk_acc1
  msud 0, s0, s1
  jal chk_acc0
  jal chk_acc1
  muls 2, s0, s1
  jal chk_acc2
  macs 2, s0, s1
  jal chk_acc2
  msus 2, s0, s1
  jal chk_acc2
  msus 2, s0, s1
  jal chk_acc2
  macxs 2, s0, s1
  jal chk_acc2
  macl 2, s0, s1
  jal chk_acc2
  muld 2, s0, s1
  jal chk_acc2
  jal chk_acc3
  jal chk_accv
  /* largest integer products: -32768 x -32768 and -32768 x 32767 (no saturation) */
  li s2, 0x80008000
  li s3, 0x7fff8000
  muld 0, s2, s3
  jal chk_acc0
  jal chk_acc1
  macs 3, s2, s2
  jal chk_acc3
  jal chk_accv
  /* dot products: bytes of rs1 01 7f ff 80, of rs2 7f ff 01 80 (low byte first) */
  li s2, 0x80ff7f01
  li s3, 0x8001ff7f
  accclr 1
  dotss 1, s2, s3
  jal chk_acc1
  dotuu 1, s2, s3
  jal chk_acc1
  dotsu 1, s2, s3
  jal chk_acc1
  dotsu 1, s2, s3
  jal chk_acc1
  jal chk_accv

  /* fractional (Q15 x Q15 -> Q31): lo1 = -0.5, hi1 = 0.5, lo2 = 32767/32768, hi2 = 0.25 */
  li s0, 0x4000c000
  li s1, 0x20007fff
  muld.f 0, s0, s1
  jal chk_acc0
  jal chk_acc1
  macd.f 0, s0, s1
  jal chk_acc0
  jal chk_acc1
  msud.f 0, s0, s1
  jal chk_acc0
  jal chk_acc1
  msud.f 0, s0, s1
  jal chk_acc0
  jal chk_acc1
  muls.f 2, s0, s1
  jal chk_acc2
  macs.f 2, s0, s1
  jal chk_acc2
  msus.f 2, s0, s1
  jal chk_acc2
  macxs.f 3, s0, s1
  jal chk_acc3
  macl.f 3, s0, s1
  jal chk_acc3
  macl.f 3, s0, s1
  jal chk_acc3
  jal chk_accv

  /* fractional -1 x -1 saturates to 2^31 - 1 and sets V; in integer mode it does not */
  li s0, 0x80008000
  li s1, 0x80000100
  muld.f 0, s0, s0
  jal chk_acc0
  jal chk_acc1
  jal chk_accv
  muld 0, s0, s0
  jal chk_acc0
  jal chk_acc1
  jal chk_accv
  /* each lane of a dual operation has its own V: only the upper lane saturates */
  muld.f 0, s1, s1
  jal chk_acc0
  jal chk_acc1
  jal chk_accv
  macd.f 0, s1, s1
  jal chk_acc0
  jal chk_acc1
  jal chk_accv
  /* summed forms: the sum of two saturated products is exact, V set */
  accclr 2
  macs.f 2, s0, s0
  jal chk_acc2
  jal chk_accv
  msus.f 2, s0, s1
  jal chk_acc2
  accclr 3
  macl.f 3, s1, s1
  jal chk_acc3
  jal chk_accv
  macxs.f 3, s0, s1
  jal chk_acc3
  jal chk_accv
  muls.f 3, s1, s1
  jal chk_acc3
  jal chk_accv

  /* 40-bit accumulate saturation (V), positive and negative, per lane */
  li s0, 0x7fff7fff
  li s1, 0x7fff8000
  li t1, 0x7fffffff
  accwl 0, t1
  li t1, 0x0000007f
  accwh 0, t1
  macs.f 0, s0, s0
  jal chk_acc0
  jal chk_accv
  /* a non-saturating accumulate clears V */
  macl 0, zero, zero
  jal chk_acc0
  jal chk_accv
  /* exactly the largest value: no saturation */
  li t1, 0xc000fffe
  accwl 0, t1
  li t1, 0x0000007f
  accwh 0, t1
  macl 0, s0, s0
  jal chk_acc0
  jal chk_accv
  li t1, 0xc000ffff
  accwl 0, t1
  li t1, 0x0000007f
  accwh 0, t1
  macl 0, s0, s0
  jal chk_acc0
  jal chk_accv
  /* dual: lane 0 saturates, lane 1 does not */
  li t1, 0xffffff00
  accwl 0, t1
  li t1, 0x0000007f
  accwh 0, t1
  accclr 1
  macd 0, s0, s0
  jal chk_acc0
  jal chk_acc1
  jal chk_accv
  /* negative: the smallest value minus a product */
  li t1, 0x00000000
  accwl 1, t1
  li t1, 0x00000080
  accwh 1, t1
  msus.f 1, s0, s0
  jal chk_acc1
  jal chk_accv
  li t1, 0x00000005
  accwl 2, t1
  li t1, 0x00000080
  accwh 2, t1
  li t1, 0x40000000
  accwl 3, t1
  li t1, 0x00000080
  accwh 3, t1
  msud 2, s1, s0
  jal chk_acc2
  jal chk_acc3
  jal chk_accv
  /* an accumulate of a negative product from the largest value: exact, V cleared */
  li t1, 0xffffffff
  accwl 0, t1
  li t1, 0x0000007f
  accwh 0, t1
  macl.f 0, s1, s0
  jal chk_acc0
  jal chk_accv

  /* extracts: shift, truncation, two's-complement and convergent rounding, saturation */
  li t1, 0x00018000
  accwl 0, t1
  li t1, 0x00000000
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0x00028000
  accwl 0, t1
  li t1, 0x00000000
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0xfffe8000
  accwl 0, t1
  li t1, 0x000000ff
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0xfffd8000
  accwl 0, t1
  li t1, 0x000000ff
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0x00028001
  accwl 0, t1
  li t1, 0x00000000
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0x00027fff
  accwl 0, t1
  li t1, 0x00000000
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0xfffd8001
  accwl 0, t1
  li t1, 0x000000ff
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0x34567890
  accwl 0, t1
  li t1, 0x00000012
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0xcba98770
  accwl 0, t1
  li t1, 0x000000ed
  accwh 0, t1
  extr t2, 0, 16, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 0, 16, 2, 0
  mv t0, t2
  jal chk_word
  /* shift 0 ignores the rounding; shift 1 ties; shift 31 */
  li t1, 0x65432105
  accwl 1, t1
  li t1, 0x00000087
  accwh 1, t1
  extr t2, 1, 0, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 0, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 0, 2, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 1, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 1, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 1, 2, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 31, 0, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 31, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 31, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0x00000005
  accwl 1, t1
  li t1, 0x00000000
  accwh 1, t1
  extr t2, 1, 1, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 1, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0x00000007
  accwl 1, t1
  li t1, 0x00000000
  accwh 1, t1
  extr t2, 1, 1, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 1, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0xfffffffb
  accwl 1, t1
  li t1, 0x000000ff
  accwh 1, t1
  extr t2, 1, 1, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 1, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0xfffffff9
  accwl 1, t1
  li t1, 0x000000ff
  accwh 1, t1
  extr t2, 1, 1, 1, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 1, 2, 0
  mv t0, t2
  jal chk_word
  li t1, 0xffffffff
  accwl 1, t1
  li t1, 0x0000007f
  accwh 1, t1
  extr t2, 1, 31, 0, 1
  mv t0, t2
  jal chk_word
  extr t2, 1, 31, 1, 1
  mv t0, t2
  jal chk_word
  extr t2, 1, 31, 2, 1
  mv t0, t2
  jal chk_word
  /* convergent rounding with sticky bits below the round bit */
  li t1, 0x0002c001
  accwl 1, t1
  li t1, 0x00000000
  accwh 1, t1
  extr t2, 1, 15, 2, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 16, 2, 0
  mv t0, t2
  jal chk_word
  extr t2, 1, 17, 2, 0
  mv t0, t2
  jal chk_word
  /* 32-bit saturation sets the V flag of the GPR (odgprsat bit 7 for t2) */
  li t1, 0x00000000
  accwl 2, t1
  li t1, 0x00000001
  accwh 2, t1
  extr t2, 2, 0, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extr t2, 2, 0, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x00000000
  accwl 2, t1
  li t1, 0x00000001
  accwh 2, t1
  extr t2, 2, 1, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extr t2, 2, 1, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0xffffffff
  accwl 2, t1
  li t1, 0x00000000
  accwh 2, t1
  extr t2, 2, 1, 1, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extr t2, 2, 1, 1, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0xfffffffe
  accwl 2, t1
  li t1, 0x00000000
  accwh 2, t1
  extr t2, 2, 1, 2, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extr t2, 2, 1, 2, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x00000000
  accwl 2, t1
  li t1, 0x00000080
  accwh 2, t1
  extr t2, 2, 0, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extr t2, 2, 0, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x00000000
  accwl 2, t1
  li t1, 0x00000080
  accwh 2, t1
  extr t2, 2, 8, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extr t2, 2, 8, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x80000000
  accwl 2, t1
  li t1, 0x000000ff
  accwh 2, t1
  extr t2, 2, 0, 1, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extr t2, 2, 0, 1, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x7fffffff
  accwl 2, t1
  li t1, 0x00000000
  accwh 2, t1
  extr t2, 2, 0, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extr t2, 2, 0, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  /* EXTRH: 16-bit saturation, sign extension */
  li t1, 0x12345678
  accwl 3, t1
  li t1, 0x00000000
  accwh 3, t1
  extrh t2, 3, 16, 1, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 16, 1, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x7fff8000
  accwl 3, t1
  li t1, 0x00000000
  accwh 3, t1
  extrh t2, 3, 16, 1, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 16, 1, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x7fff7fff
  accwl 3, t1
  li t1, 0x00000000
  accwh 3, t1
  extrh t2, 3, 16, 2, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 16, 2, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x7fff7fff
  accwl 3, t1
  li t1, 0x000000ff
  accwh 3, t1
  extrh t2, 3, 16, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 16, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x7fff8000
  accwl 3, t1
  li t1, 0x000000ff
  accwh 3, t1
  extrh t2, 3, 16, 1, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 16, 1, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x0001ffff
  accwl 3, t1
  li t1, 0x00000000
  accwh 3, t1
  extrh t2, 3, 1, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 1, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x0000ffff
  accwl 3, t1
  li t1, 0x00000000
  accwh 3, t1
  extrh t2, 3, 0, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 0, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0xffff8000
  accwl 3, t1
  li t1, 0x000000ff
  accwh 3, t1
  extrh t2, 3, 0, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 0, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0xffff7fff
  accwl 3, t1
  li t1, 0x000000ff
  accwh 3, t1
  extrh t2, 3, 0, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrh t2, 3, 0, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  /* EXTRP: two accumulators into a packed pair, V when either half saturates */
  li t1, 0x12348000
  accwl 0, t1
  li t1, 0x00000000
  accwh 0, t1
  li t1, 0xedcb8000
  accwl 1, t1
  li t1, 0x000000ff
  accwh 1, t1
  extrp t2, 0, 16, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrp t2, 0, 16, 1, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrp t2, 0, 16, 2, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x00000000
  accwl 2, t1
  li t1, 0x00000001
  accwh 2, t1
  li t1, 0x00000005
  accwl 3, t1
  li t1, 0x00000000
  accwh 3, t1
  extrp t2, 2, 0, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrp t2, 2, 0, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  li t1, 0x00000007
  accwl 2, t1
  li t1, 0x00000000
  accwh 2, t1
  li t1, 0x00000000
  accwl 3, t1
  li t1, 0x000000ff
  accwh 3, t1
  extrp t2, 2, 0, 0, 1
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  extrp t2, 2, 0, 0, 0
  mv t0, t2
  jal chk_word
  jal chk_gprv_t2
  /* Q31 to Q15: shift 16 with saturation */
  li s0, 0x7fff4000
  li s1, 0x7fff4000
  muld.f 0, s0, s1
  extrp t2, 0, 16, 1, 1
  mv t0, t2
  jal chk_word
  /* an extract right after the MAC that writes its accumulator (E2 forwarding), its result */
  /* used right away (latency 2), and an extract to x0 */
  li s0, 0x00030005
  accclr 2
  macl 2, s0, s0
  extr t2, 2, 0, 0, 0
  addi t3, t2, 1
  mv t0, t3
  jal chk_word
  extr zero, 2, 0, 0, 0
  check_eq zero, 0, 5501

  /* accumulator moves: ACCWL sign-extends, ACCWH writes bits 39:32, ACCRH sign-extends them, */
  /* ACCMV copies, ACCCLR clears; every move clears V */
  li t1, 0x80000000
  accwl 1, t1
  jal chk_acc1
  li t1, 0xabcdef12
  accwh 1, t1
  jal chk_acc1
  li t1, 0x000000f0
  accwh 1, t1
  jal chk_acc1
  li t1, 0x7fffffff
  accwl 2, t1
  jal chk_acc2
  accmv 3, 1
  jal chk_acc3
  /* saturate acc0, then the moves clear its V */
  li s0, 0x7fff7fff
  li t1, 0xffffffff
  accwl 0, t1
  li t1, 0x0000007f
  accwh 0, t1
  macs.f 0, s0, s0
  jal chk_accv
  accmv 0, 0
  jal chk_acc0
  jal chk_accv
  macs.f 0, s0, s0
  accmv 2, 0
  jal chk_accv
  macs.f 0, s0, s0
  accclr 0
  jal chk_acc0
  jal chk_accv
  accmv 1, 2
  jal chk_acc1
  accclr 2
  accclr 3
  jal chk_acc2
  jal chk_acc3
  /* ACCRL and ACCRH to x0 write nothing */
  accrl zero, 1
  accrh zero, 1
  check_eq zero, 0, 5601

  /* accumulator CSRs acc0l..acc3h and the V flags in odflags [11:8] */
  li t1, 0x89abcdef
  li t2, 0x000001ff
  csrw CSR_ACCL(0), t1
  csrw CSR_ACCH(0), t2
  jal chk_acc0
  csrr t3, CSR_ACCL(0)
  check_eq t3, 0x89abcdef, 5701
  csrr t3, CSR_ACCH(0)
  check_eq t3, 0xffffffff, 5702
  li t1, 0x0000007f
  csrw CSR_ACCH(3), t1
  jal chk_acc3
  csrr t3, CSR_ACCH(3)
  check_eq t3, 0x0000007f, 5703
  /* set and clear on acc2l: the old value is returned */
  li t1, 0x00ff00ff
  accwl 2, t1
  li t1, 0x00000011
  accwh 2, t1
  li t1, 0x0f000f00
  csrrs t3, CSR_ACCL(2), t1
  check_eq t3, 0x00ff00ff, 5704
  jal chk_acc2
  li t1, 0x000000f0
  csrrc t3, CSR_ACCL(2), t1
  jal chk_acc2
  /* a CSR read right after a MAC sees the committed value */
  li s0, 0x00070009
  macs 2, s0, s0
  csrr t3, CSR_ACCL(2)
  check_eq t3, 0x0fff0f91, 5705
  csrr t3, CSR_ACCH(2)
  check_eq t3, 0x00000011, 5706
  /* a CSR write clears the V flag of its accumulator */
  li s0, 0x80008000
  muld.f 0, s0, s0
  jal chk_accv
  li t1, 0x00000001
  csrw CSR_ACCH(1), t1
  jal chk_accv
  jal chk_acc1
  csrw CSR_ACCL(0), zero
  jal chk_accv
  /* odflags: bits 7:0 are the static flags, 11:8 the accumulator V flags, the rest read 0 */
  li t1, 0xfffffa05
  csrw CSR_ODFLAGS, t1
  csrr t3, CSR_ODFLAGS
  check_eq t3, 0x00000a05, 5707
  jal chk_accv
  /* the V flags written through odflags drive accumulator predicates */
  li s0, 0x00010001
  macl 3, s0, s0, PRED_V
  jal chk_acc3
  macl 0, s0, s0, PRED_V
  jal chk_acc0
  macl 1, s0, s0, PRED_NV
  jal chk_acc1
  macl 2, s0, s0, PRED_NV
  jal chk_acc2
  jal chk_accv
  csrw CSR_ODFLAGS, zero
  csrr t3, CSR_ODFLAGS
  check_eq t3, 0, 5708

  /* back-to-back MACs into one accumulator (E2 to E2 forwarding), with every reader right */
  /* behind: a MAC, an extract, a move, ACCWH (reads bits 31:0), ACCRL */
  li s0, 0x00010002
  li s1, 0x7fff8000
  li s2, 0xffff0003
  li s3, 0x12345678
  li s4, 0x80018001
  li s8, 0x00ff00ff
  li s9, 0x7fff7fff
  li s10, 0x0000ffff
  accclr 0
  macl 0, s0, s3
  macl 0, s1, s4
  macl 0, s2, s8
  macl 0, s3, s9
  macl 0, s4, s10
  macl 0, s8, s0
  macl 0, s9, s1
  macl 0, s10, s2
  jal chk_acc0
  macd 2, s0, s1
  macd.f 2, s1, s2
  macd 2, s2, s3
  macd.f 2, s3, s4
  macd 2, s4, s8
  macd.f 2, s8, s9
  macd 2, s9, s10
  macd.f 2, s10, s0
  jal chk_acc2
  jal chk_acc3
  jal chk_accv
  macs 1, s0, s2
  msus 1, s1, s3
  macxs 1, s2, s4
  dotss 1, s3, s8
  dotuu 1, s4, s9
  dotsu 1, s8, s10
  jal chk_acc1
  macs.f 1, s0, s1
  extr t2, 1, 8, 1, 1
  mv t0, t2
  jal chk_word
  macs.f 1, s2, s3
  accmv 0, 1
  jal chk_acc0
  muls 3, s3, s4
  li t1, 0x00000055
  accwh 3, t1
  jal chk_acc3
  macl 3, s3, s4
  accrl t2, 3
  mv t0, t2
  jal chk_word
  /* a dual MAC followed by readers of its upper accumulator */
  macd 2, s1, s1
  accrh t2, 3
  mv t0, t2
  jal chk_word
  macd 2, s1, s9
  macl 3, s9, s9
  jal chk_acc2
  jal chk_acc3
  /* a MAC whose operands come from the instructions right before it */
  addi t1, s0, 7
  macl 0, t1, t1
  mul t2, s0, s1
  macl 0, t2, s0
  extr t2, 0, 0, 0, 0
  macl 0, t2, t2
  jal chk_acc0

  /* predicates on accumulator flags (the destination accumulator, acc[a] for dual forms), */
  /* true and false; a predicated-off instruction writes nothing and forwards nothing */
  li s0, 0x00020003
  li s1, 0xffff0004
  accclr 0
  accclr 1
  macl 1, s0, s0, PRED_Z
  jal chk_acc1
  macl 1, s0, s0, PRED_Z
  jal chk_acc1
  macl 1, s0, s0, PRED_NZ
  jal chk_acc1
  macl 1, s0, s0, PRED_P
  jal chk_acc1
  macl 1, s0, s0, PRED_NP
  jal chk_acc1
  macl 1, s0, s0, PRED_S
  jal chk_acc1
  macl 1, s0, s0, PRED_NS
  jal chk_acc1
  macl 1, s0, s0, PRED_V
  jal chk_acc1
  macl 1, s0, s0, PRED_NV
  jal chk_acc1
  /* negative accumulator */
  li t1, 0xfffffffd
  accwl 2, t1
  li t1, 0x000000ff
  accwh 2, t1
  macl 2, s0, s1, PRED_S
  macl 2, s0, s1, PRED_NS
  macl 2, s0, s1, PRED_P
  macl 2, s0, s1, PRED_NP
  macl 2, s0, s1, PRED_Z
  macl 2, s0, s1, PRED_NZ
  jal chk_acc2
  /* the writer right before (one interlock cycle), two before, three before */
  accclr 3
  macl 3, s0, s0, PRED_NZ
  macl 3, s0, s0, PRED_Z
  nop
  macl 3, s0, s0, PRED_Z
  nop
  nop
  macl 3, s0, s1, PRED_P
  jal chk_acc3
  /* a predicated-off MAC followed by a reader of its accumulator */
  macl 3, s0, s0, PRED_Z
  macl 3, s0, s0
  extr t2, 3, 0, 0, 0, PRED_NZ
  jal chk_acc3
  /* dual forms test acc[a] only: acc0 is zero, acc1 is not */
  accclr 0
  li t1, 0x0000004d
  accwl 1, t1
  li t1, 0x00000000
  accwh 1, t1
  macd 0, s0, s1, PRED_Z
  jal chk_acc0
  jal chk_acc1
  macd 0, s0, s1, PRED_Z
  muld 0, s0, s1, PRED_Z
  jal chk_acc0
  jal chk_acc1
  /* accumulator writes predicated on their destination */
  li t1, 0x00001234
  accclr 2
  accwl 2, t1, PRED_NZ
  accwl 2, t1, PRED_Z
  accwh 2, t1, PRED_Z
  accwh 2, t1, PRED_P
  jal chk_acc2
  accclr 2, PRED_S
  accmv 0, 2, PRED_NZ
  accmv 0, 2, PRED_Z
  jal chk_acc0
  jal chk_acc2
  accclr 2, PRED_P
  jal chk_acc2
  /* V as a predicate: after a saturation, and cleared by the next write */
  li s2, 0x80008000
  accclr 3
  macl.f 3, s2, s2
  macl 3, zero, zero, PRED_V
  macl 3, s0, s0, PRED_V
  macl 3, s0, s0, PRED_NV
  jal chk_acc3
  jal chk_accv
  /* static predicates on MAC-class instructions */
  cmpeqi 3, zero, 0
  cmpnei 4, zero, 0
  macl 3, s0, s0, PRED_F(3)
  macl 3, s0, s0, PRED_F(4)
  macl 3, s0, s0, PRED_NF(4)
  jal chk_acc3
  cmpeqi 5, zero, 0
  macl 3, s0, s0, PRED_NF(5)
  jal chk_acc3
  /* extracts and accumulator reads are predicated on their GPR */
  li t2, 0x00000000
  extr t2, 3, 0, 0, 0, PRED_Z
  mv t0, t2
  jal chk_word
  extr t2, 2, 0, 0, 0, PRED_Z
  mv t0, t2
  jal chk_word
  accrl t2, 1, PRED_NZ
  mv t0, t2
  jal chk_word
  accrh t2, 1, PRED_Z
  mv t0, t2
  jal chk_word

  /* MAC in slot 1 paired with a dual load in slot 0, both orders: 16 bundles, each counted */
  /* by the dual-issue event counter (mhpmcounter5) */
  la t0, xbuf
  arwr 0, ARSEL_A, t0
  li t0, 4
  arwr 0, ARSEL_M, t0
  la t0, ybuf
  arwr 1, ARSEL_A, t0
  li t0, 4
  arwr 1, ARSEL_M, t0
  li s0, 0x00030002
  li s1, 0x00050007
  accclr 2
  accclr 3
  .balign 8
  csrr s2, CSR_MCYCLE + HPM_DUAL_ISSUE
  dld a0, a1, 0, 1
  macd 2, s0, s1
  dld a0, a1, 0, 1
  macd 2, s0, s1
  dld a0, a1, 0, 1
  macd 2, s0, s1
  dld a0, a1, 0, 1
  macd 2, s0, s1
  dld a0, a1, 0, 1
  macd 2, s0, s1
  dld a0, a1, 0, 1
  macd 2, s0, s1
  dld a0, a1, 0, 1
  macd 2, s0, s1
  dld a0, a1, 0, 1
  macd 2, s0, s1
  macd 2, s0, s1
  dld a2, a3, 0, 1
  macd 2, s0, s1
  dld a2, a3, 0, 1
  macd 2, s0, s1
  dld a2, a3, 0, 1
  macd 2, s0, s1
  dld a2, a3, 0, 1
  macd 2, s0, s1
  dld a2, a3, 0, 1
  macd 2, s0, s1
  dld a2, a3, 0, 1
  macd 2, s0, s1
  dld a2, a3, 0, 1
  macd 2, s0, s1
  dld a2, a3, 0, 1
  csrr s3, CSR_MCYCLE + HPM_DUAL_ISSUE
  sub s3, s3, s2
  /* the count is the result figure (limits 16..16 in tests.list; the reference model does */
  /* not count cycles, so it is not checked here) */
  OD_RESULT s3
  mv t0, a0
  jal chk_word
  mv t0, a1
  jal chk_word
  mv t0, a2
  jal chk_word
  mv t0, a3
  jal chk_word
  jal chk_acc2
  jal chk_acc3
  /* load to MAC (one interlock cycle), MAC after a dual load in the same bundle position */
  la t0, xbuf
  arwr 0, ARSEL_A, t0
  la t0, ybuf
  arwr 1, ARSEL_A, t0
  accclr 0
  accclr 1
  dld a0, a1, 0, 1
  macd 0, a0, a1
  dld a0, a1, 0, 1
  macd 0, a0, a1
  dld a0, a1, 0, 1
  macd 0, a0, a1
  dld a0, a1, 0, 1
  macd 0, a0, a1
  jal chk_acc0
  jal chk_acc1
  /* dual load and MAC pairs with the MAC operands loaded two bundles earlier */
  accclr 0
  accclr 1
  dld a0, a1, 0, 1
  dld a2, a3, 0, 1
  dld a4, a5, 0, 1
  macd.f 0, a0, a1
  dld a0, a1, 0, 1
  macd.f 0, a2, a3
  dld a2, a3, 0, 1
  macd.f 0, a4, a5
  dld a4, a5, 0, 1
  macd.f 0, a0, a1
  dld a0, a1, 0, 1
  macd.f 0, a2, a3
  dld a2, a3, 0, 1
  macd.f 0, a4, a5
  jal chk_acc0
  jal chk_acc1

  /* a MAC beside or behind a trapping load: it commits only when older than the trap, and */
  /* runs once after the handler resumes */
  la s4, xbuf
  li s0, 0x00010001
  accclr 0
  .balign 8
  lw t1, 1(s4)
  macl 0, s0, s0
  expect_trap 1, EXC_LOAD_MISALIGNED, 6101
  jal chk_acc0
  lw t1, 5(s4)
  addi t2, zero, 1
  macl 0, s0, s0
  macl 0, s0, s0
  expect_trap 2, EXC_LOAD_MISALIGNED, 6111
  jal chk_acc0
  .balign 8
  macl 0, s0, s0
  lw t1, 3(s4)
  expect_trap 3, EXC_LOAD_MISALIGNED, 6131
  jal chk_acc0
  /* MACs around a data-side ITCM load, which holds E2 (and E1) while it waits for its bank: */
  /* the held MAC in E2 switches from the W value of the MAC before it to the committed one */
  la s4, itcm_word
  .balign 8
  macl 0, s0, s0
  macl 0, s0, s0
  macl 0, s0, s0
  lw t3, 0(s4)
  macl 0, s0, s0
  macl 0, s0, s0
  lw t4, 4(s4)
  macd 0, s0, s0
  extr t2, 0, 0, 0, 0
  mv t0, t3
  jal chk_word
  mv t0, t4
  jal chk_word
  mv t0, t2
  jal chk_word
  jal chk_acc0
  jal chk_acc1
  /* a mispredicted branch (first run of a forward taken branch) discards the younger MAC of */
  /* its bundle and what follows; an older MAC in its bundle commits */
  .balign 8
  beq zero, zero, 1f
  macl 0, s0, s0
  macd 0, s0, s0
1:
  jal chk_acc0
  jal chk_acc1
  .balign 8
  macl 0, s0, s0
  beq zero, zero, 2f
  macl 0, s0, s0
2:
  .balign 8
  bne zero, s0, 3f
  macl 0, s0, s0, PRED_NZ
3:
  .balign 8
  jal zero, 4f
  macl 0, s0, s0
4:
  jal chk_acc0
  /* illegal encodings of the MAC and accumulator groups (nothing written) */
  /* MACD with an odd accumulator */
  od_mac 0, 0, 1, s0, s0, 0
  expect_trap 4, EXC_ILLEGAL, 6201
  /* MULD.F with an odd accumulator */
  od_mac 2, 1, 3, s0, s0, 0
  expect_trap 5, EXC_ILLEGAL, 6203
  /* fractional DOTSS */
  od_mac 8, 1, 0, s0, s0, 0
  expect_trap 6, EXC_ILLEGAL, 6205
  /* fractional DOTSU */
  od_mac 10, 1, 0, s0, s0, 0
  expect_trap 7, EXC_ILLEGAL, 6207
  /* op4 = 1110 (1011 to 1101 are the complex MAC) */
  od_mac 14, 0, 0, s0, s0, 0
  expect_trap 8, EXC_ILLEGAL, 6209
  /* op4 = 1111 */
  od_mac 15, 0, 0, s0, s0, 0
  expect_trap 9, EXC_ILLEGAL, 6211
  /* EXTR with rounding 11 */
  od_accx 0, t2, 0, 4, 3, 0, 0
  expect_trap 10, EXC_ILLEGAL, 6213
  /* EXTRP of an odd accumulator */
  od_accx 2, t2, 1, 0, 0, 0, 0
  expect_trap 11, EXC_ILLEGAL, 6215
  /* ACCMOV operation 6 */
  od_accm 6, 0, 0, 0, 0, 0
  expect_trap 12, EXC_ILLEGAL, 6217
  /* ACCMOV operation 31 */
  od_accm 31, 0, 0, 0, 0, 0
  expect_trap 13, EXC_ILLEGAL, 6219
  /* ACCRL with bit 17 set */
  .insn 4, 0x0600707b | (1 << 17) | (5 << 7)
  expect_trap 14, EXC_ILLEGAL, 6221
  /* ACCRH with bit 19 set */
  .insn 4, 0x0600707b | (1 << 20) | (1 << 19) | (5 << 7)
  expect_trap 15, EXC_ILLEGAL, 6223
  /* ACCWL with bit 9 set */
  .insn 4, 0x0600707b | (2 << 20) | (1 << 9)
  expect_trap 16, EXC_ILLEGAL, 6225
  /* ACCCLR with bit 11 set */
  .insn 4, 0x0600707b | (4 << 20) | (1 << 11)
  expect_trap 17, EXC_ILLEGAL, 6227
  /* reserved predicate 01000 */
  od_mac 0, 0, 0, s0, s0, 0x08
  expect_trap 18, EXC_ILLEGAL, 6229
  /* reserved predicate 00101 */
  od_mac 7, 0, 0, s0, s0, 0x05
  expect_trap 19, EXC_ILLEGAL, 6231
  jal chk_acc0
  jal chk_acc1
  jal chk_accv
  /* every entry of the check table was used */
  check_eq_addr s11, expect_end, 6233
  OD_PASS

/* Checkers: compare with the next entry of the check table (s11 walks it); a mismatch ends
   the test with the entry number as failure code. They use t0, t1, t6 and ra. */
chk_acc0:
  accrl t0, 0
  accrh t1, 0
  j chk_pair
chk_acc1:
  accrl t0, 1
  accrh t1, 1
  j chk_pair
chk_acc2:
  accrl t0, 2
  accrh t1, 2
  j chk_pair
chk_acc3:
  accrl t0, 3
  accrh t1, 3
chk_pair:
  lw t6, 0(s11)
  bne t0, t6, chk_fail
  addi s11, s11, 4
  mv t0, t1
  j chk_word
chk_accv:
  csrr t0, CSR_ODFLAGS
  srli t0, t0, 8
  andi t0, t0, 0xf
  j chk_word
chk_gprv_t2:
  csrr t0, CSR_ODGPRSAT
  srli t0, t0, 7
  andi t0, t0, 1
chk_word:
  lw t6, 0(s11)
  bne t0, t6, chk_fail
  addi s11, s11, 4
  ret
chk_fail:
  la t6, expect
  sub a0, s11, t6
  srli a0, a0, 2
  addi a0, a0, 1
  j od_finish

  OD_SKIP_HANDLER

  .balign 8
itcm_word:
  .word 0x13572468, 0x0badf00d

  .data
  .balign 8
xbuf:
  .word 0x00010000, 0x00010003, 0x00010006, 0x00010009
  .word 0x0001000c, 0x0001000f, 0x00010012, 0x00010015
  .word 0x00010018, 0x0001001b, 0x0001001e, 0x00010021
  .word 0x00010024, 0x00010027, 0x0001002a, 0x0001002d

  .section .ydata, "aw", @progbits
  .balign 8
ybuf:
  .word 0x00200000, 0x00200005, 0x0020000a, 0x0020000f
  .word 0x00200014, 0x00200019, 0x0020001e, 0x00200023
  .word 0x00200028, 0x0020002d, 0x00200032, 0x00200037
  .word 0x0020003c, 0x00200041, 0x00200046, 0x0020004b

  /* check table: expected values in check order (the failure code is the entry number) */
  .balign 4
expect:
  .word 0xffff0002  /* #1: acc0 bits 31:0 */
  .word 0xffffffff  /* #2: acc0 bits 39:32, sign-extended */
  .word 0x0000000f  /* #3: acc1 bits 31:0 */
  .word 0x00000000  /* #4: acc1 bits 39:32, sign-extended */
  .word 0xfffe0004  /* #5: acc0 bits 31:0 */
  .word 0xffffffff  /* #6: acc0 bits 39:32, sign-extended */
  .word 0x0000001e  /* #7: acc1 bits 31:0 */
  .word 0x00000000  /* #8: acc1 bits 39:32, sign-extended */
  .word 0xfffd0006  /* #9: acc0 bits 31:0 */
  .word 0xffffffff  /* #10: acc0 bits 39:32, sign-extended */
  .word 0x0000002d  /* #11: acc1 bits 31:0 */
  .word 0x00000000  /* #12: acc1 bits 39:32, sign-extended */
  .word 0xfffe0004  /* #13: acc0 bits 31:0 */
  .word 0xffffffff  /* #14: acc0 bits 39:32, sign-extended */
  .word 0x0000001e  /* #15: acc1 bits 31:0 */
  .word 0x00000000  /* #16: acc1 bits 39:32, sign-extended */
  .word 0xffff0011  /* #17: acc2 bits 31:0 */
  .word 0xffffffff  /* #18: acc2 bits 39:32, sign-extended */
  .word 0xfffe0022  /* #19: acc2 bits 31:0 */
  .word 0xffffffff  /* #20: acc2 bits 39:32, sign-extended */
  .word 0xffff0011  /* #21: acc2 bits 31:0 */
  .word 0xffffffff  /* #22: acc2 bits 39:32, sign-extended */
  .word 0x00000000  /* #23: acc2 bits 31:0 */
  .word 0x00000000  /* #24: acc2 bits 39:32, sign-extended */
  .word 0x00017ff3  /* #25: acc2 bits 31:0 */
  .word 0x00000000  /* #26: acc2 bits 39:32, sign-extended */
  .word 0x00007ff5  /* #27: acc2 bits 31:0 */
  .word 0x00000000  /* #28: acc2 bits 39:32, sign-extended */
  .word 0xffff0002  /* #29: acc2 bits 31:0 */
  .word 0xffffffff  /* #30: acc2 bits 39:32, sign-extended */
  .word 0x0000000f  /* #31: acc3 bits 31:0 */
  .word 0x00000000  /* #32: acc3 bits 39:32, sign-extended */
  .word 0x00000000  /* #33: V flags of acc3..acc0 */
  .word 0x40000000  /* #34: acc0 bits 31:0 */
  .word 0x00000000  /* #35: acc0 bits 39:32, sign-extended */
  .word 0xc0008000  /* #36: acc1 bits 31:0 */
  .word 0xffffffff  /* #37: acc1 bits 39:32, sign-extended */
  .word 0x8000000f  /* #38: acc3 bits 31:0 */
  .word 0x00000000  /* #39: acc3 bits 39:32, sign-extended */
  .word 0x00000000  /* #40: V flags of acc3..acc0 */
  .word 0x00003fff  /* #41: acc1 bits 31:0 */
  .word 0x00000000  /* #42: acc1 bits 39:32, sign-extended */
  .word 0x0000fffe  /* #43: acc1 bits 31:0 */
  .word 0x00000000  /* #44: acc1 bits 39:32, sign-extended */
  .word 0x00013efd  /* #45: acc1 bits 31:0 */
  .word 0x00000000  /* #46: acc1 bits 39:32, sign-extended */
  .word 0x00017dfc  /* #47: acc1 bits 31:0 */
  .word 0x00000000  /* #48: acc1 bits 39:32, sign-extended */
  .word 0x00000000  /* #49: V flags of acc3..acc0 */
  .word 0xc0008000  /* #50: acc0 bits 31:0 */
  .word 0xffffffff  /* #51: acc0 bits 39:32, sign-extended */
  .word 0x10000000  /* #52: acc1 bits 31:0 */
  .word 0x00000000  /* #53: acc1 bits 39:32, sign-extended */
  .word 0x80010000  /* #54: acc0 bits 31:0 */
  .word 0xffffffff  /* #55: acc0 bits 39:32, sign-extended */
  .word 0x20000000  /* #56: acc1 bits 31:0 */
  .word 0x00000000  /* #57: acc1 bits 39:32, sign-extended */
  .word 0xc0008000  /* #58: acc0 bits 31:0 */
  .word 0xffffffff  /* #59: acc0 bits 39:32, sign-extended */
  .word 0x10000000  /* #60: acc1 bits 31:0 */
  .word 0x00000000  /* #61: acc1 bits 39:32, sign-extended */
  .word 0x00000000  /* #62: acc0 bits 31:0 */
  .word 0x00000000  /* #63: acc0 bits 39:32, sign-extended */
  .word 0x00000000  /* #64: acc1 bits 31:0 */
  .word 0x00000000  /* #65: acc1 bits 39:32, sign-extended */
  .word 0xd0008000  /* #66: acc2 bits 31:0 */
  .word 0xffffffff  /* #67: acc2 bits 39:32, sign-extended */
  .word 0xa0010000  /* #68: acc2 bits 31:0 */
  .word 0xffffffff  /* #69: acc2 bits 39:32, sign-extended */
  .word 0xd0008000  /* #70: acc2 bits 31:0 */
  .word 0xffffffff  /* #71: acc2 bits 39:32, sign-extended */
  .word 0xafff800f  /* #72: acc3 bits 31:0 */
  .word 0x00000000  /* #73: acc3 bits 39:32, sign-extended */
  .word 0x7000000f  /* #74: acc3 bits 31:0 */
  .word 0x00000000  /* #75: acc3 bits 39:32, sign-extended */
  .word 0x3000800f  /* #76: acc3 bits 31:0 */
  .word 0x00000000  /* #77: acc3 bits 39:32, sign-extended */
  .word 0x00000000  /* #78: V flags of acc3..acc0 */
  .word 0x7fffffff  /* #79: acc0 bits 31:0 */
  .word 0x00000000  /* #80: acc0 bits 39:32, sign-extended */
  .word 0x7fffffff  /* #81: acc1 bits 31:0 */
  .word 0x00000000  /* #82: acc1 bits 39:32, sign-extended */
  .word 0x00000003  /* #83: V flags of acc3..acc0 */
  .word 0x40000000  /* #84: acc0 bits 31:0 */
  .word 0x00000000  /* #85: acc0 bits 39:32, sign-extended */
  .word 0x40000000  /* #86: acc1 bits 31:0 */
  .word 0x00000000  /* #87: acc1 bits 39:32, sign-extended */
  .word 0x00000000  /* #88: V flags of acc3..acc0 */
  .word 0x00020000  /* #89: acc0 bits 31:0 */
  .word 0x00000000  /* #90: acc0 bits 39:32, sign-extended */
  .word 0x7fffffff  /* #91: acc1 bits 31:0 */
  .word 0x00000000  /* #92: acc1 bits 39:32, sign-extended */
  .word 0x00000002  /* #93: V flags of acc3..acc0 */
  .word 0x00040000  /* #94: acc0 bits 31:0 */
  .word 0x00000000  /* #95: acc0 bits 39:32, sign-extended */
  .word 0xfffffffe  /* #96: acc1 bits 31:0 */
  .word 0x00000000  /* #97: acc1 bits 39:32, sign-extended */
  .word 0x00000002  /* #98: V flags of acc3..acc0 */
  .word 0xfffffffe  /* #99: acc2 bits 31:0 */
  .word 0x00000000  /* #100: acc2 bits 39:32, sign-extended */
  .word 0x00000006  /* #101: V flags of acc3..acc0 */
  .word 0x80ffffff  /* #102: acc2 bits 31:0 */
  .word 0x00000000  /* #103: acc2 bits 39:32, sign-extended */
  .word 0x00020000  /* #104: acc3 bits 31:0 */
  .word 0x00000000  /* #105: acc3 bits 39:32, sign-extended */
  .word 0x00000006  /* #106: V flags of acc3..acc0 */
  .word 0x7f01ffff  /* #107: acc3 bits 31:0 */
  .word 0x00000000  /* #108: acc3 bits 39:32, sign-extended */
  .word 0x0000000e  /* #109: V flags of acc3..acc0 */
  .word 0x8001ffff  /* #110: acc3 bits 31:0 */
  .word 0x00000000  /* #111: acc3 bits 39:32, sign-extended */
  .word 0x0000000e  /* #112: V flags of acc3..acc0 */
  .word 0xffffffff  /* #113: acc0 bits 31:0 */
  .word 0x0000007f  /* #114: acc0 bits 39:32, sign-extended */
  .word 0x0000000f  /* #115: V flags of acc3..acc0 */
  .word 0xffffffff  /* #116: acc0 bits 31:0 */
  .word 0x0000007f  /* #117: acc0 bits 39:32, sign-extended */
  .word 0x0000000e  /* #118: V flags of acc3..acc0 */
  .word 0xffffffff  /* #119: acc0 bits 31:0 */
  .word 0x0000007f  /* #120: acc0 bits 39:32, sign-extended */
  .word 0x0000000e  /* #121: V flags of acc3..acc0 */
  .word 0xffffffff  /* #122: acc0 bits 31:0 */
  .word 0x0000007f  /* #123: acc0 bits 39:32, sign-extended */
  .word 0x0000000f  /* #124: V flags of acc3..acc0 */
  .word 0xffffffff  /* #125: acc0 bits 31:0 */
  .word 0x0000007f  /* #126: acc0 bits 39:32, sign-extended */
  .word 0x3fff0001  /* #127: acc1 bits 31:0 */
  .word 0x00000000  /* #128: acc1 bits 39:32, sign-extended */
  .word 0x0000000d  /* #129: V flags of acc3..acc0 */
  .word 0x00000000  /* #130: acc1 bits 31:0 */
  .word 0xffffff80  /* #131: acc1 bits 39:32, sign-extended */
  .word 0x0000000f  /* #132: V flags of acc3..acc0 */
  .word 0x3fff8005  /* #133: acc2 bits 31:0 */
  .word 0xffffff80  /* #134: acc2 bits 39:32, sign-extended */
  .word 0x0000ffff  /* #135: acc3 bits 31:0 */
  .word 0xffffff80  /* #136: acc3 bits 39:32, sign-extended */
  .word 0x00000003  /* #137: V flags of acc3..acc0 */
  .word 0x8000ffff  /* #138: acc0 bits 31:0 */
  .word 0x0000007f  /* #139: acc0 bits 39:32, sign-extended */
  .word 0x00000002  /* #140: V flags of acc3..acc0 */
  .word 0x00000001  /* #141: t2 */
  .word 0x00000002  /* #142: t2 */
  .word 0x00000002  /* #143: t2 */
  .word 0x00000002  /* #144: t2 */
  .word 0x00000003  /* #145: t2 */
  .word 0x00000002  /* #146: t2 */
  .word 0xfffffffe  /* #147: t2 */
  .word 0xffffffff  /* #148: t2 */
  .word 0xfffffffe  /* #149: t2 */
  .word 0xfffffffd  /* #150: t2 */
  .word 0xfffffffe  /* #151: t2 */
  .word 0xfffffffe  /* #152: t2 */
  .word 0x00000002  /* #153: t2 */
  .word 0x00000003  /* #154: t2 */
  .word 0x00000003  /* #155: t2 */
  .word 0x00000002  /* #156: t2 */
  .word 0x00000002  /* #157: t2 */
  .word 0x00000002  /* #158: t2 */
  .word 0xfffffffd  /* #159: t2 */
  .word 0xfffffffe  /* #160: t2 */
  .word 0xfffffffe  /* #161: t2 */
  .word 0x00123456  /* #162: t2 */
  .word 0x00123456  /* #163: t2 */
  .word 0x00123456  /* #164: t2 */
  .word 0xffedcba9  /* #165: t2 */
  .word 0xffedcbaa  /* #166: t2 */
  .word 0xffedcbaa  /* #167: t2 */
  .word 0x65432105  /* #168: t2 */
  .word 0x65432105  /* #169: t2 */
  .word 0x65432105  /* #170: t2 */
  .word 0xb2a19082  /* #171: t2 */
  .word 0xb2a19083  /* #172: t2 */
  .word 0xb2a19082  /* #173: t2 */
  .word 0xffffff0e  /* #174: t2 */
  .word 0xffffff0f  /* #175: t2 */
  .word 0xffffff0f  /* #176: t2 */
  .word 0x00000003  /* #177: t2 */
  .word 0x00000002  /* #178: t2 */
  .word 0x00000004  /* #179: t2 */
  .word 0x00000004  /* #180: t2 */
  .word 0xfffffffe  /* #181: t2 */
  .word 0xfffffffe  /* #182: t2 */
  .word 0xfffffffd  /* #183: t2 */
  .word 0xfffffffc  /* #184: t2 */
  .word 0x000000ff  /* #185: t2 */
  .word 0x00000100  /* #186: t2 */
  .word 0x00000100  /* #187: t2 */
  .word 0x00000006  /* #188: t2 */
  .word 0x00000003  /* #189: t2 */
  .word 0x00000001  /* #190: t2 */
  .word 0x7fffffff  /* #191: t2 */
  .word 0x00000001  /* #192: V flag of t2 */
  .word 0x00000000  /* #193: t2 */
  .word 0x00000000  /* #194: V flag of t2 */
  .word 0x7fffffff  /* #195: t2 */
  .word 0x00000001  /* #196: V flag of t2 */
  .word 0x80000000  /* #197: t2 */
  .word 0x00000000  /* #198: V flag of t2 */
  .word 0x7fffffff  /* #199: t2 */
  .word 0x00000001  /* #200: V flag of t2 */
  .word 0x80000000  /* #201: t2 */
  .word 0x00000000  /* #202: V flag of t2 */
  .word 0x7fffffff  /* #203: t2 */
  .word 0x00000000  /* #204: V flag of t2 */
  .word 0x7fffffff  /* #205: t2 */
  .word 0x00000000  /* #206: V flag of t2 */
  .word 0x80000000  /* #207: t2 */
  .word 0x00000001  /* #208: V flag of t2 */
  .word 0x00000000  /* #209: t2 */
  .word 0x00000000  /* #210: V flag of t2 */
  .word 0x80000000  /* #211: t2 */
  .word 0x00000000  /* #212: V flag of t2 */
  .word 0x80000000  /* #213: t2 */
  .word 0x00000000  /* #214: V flag of t2 */
  .word 0x80000000  /* #215: t2 */
  .word 0x00000000  /* #216: V flag of t2 */
  .word 0x80000000  /* #217: t2 */
  .word 0x00000000  /* #218: V flag of t2 */
  .word 0x7fffffff  /* #219: t2 */
  .word 0x00000000  /* #220: V flag of t2 */
  .word 0x7fffffff  /* #221: t2 */
  .word 0x00000000  /* #222: V flag of t2 */
  .word 0x00001234  /* #223: t2 */
  .word 0x00000000  /* #224: V flag of t2 */
  .word 0x00001234  /* #225: t2 */
  .word 0x00000000  /* #226: V flag of t2 */
  .word 0x00007fff  /* #227: t2 */
  .word 0x00000001  /* #228: V flag of t2 */
  .word 0xffff8000  /* #229: t2 */
  .word 0x00000000  /* #230: V flag of t2 */
  .word 0x00007fff  /* #231: t2 */
  .word 0x00000000  /* #232: V flag of t2 */
  .word 0x00007fff  /* #233: t2 */
  .word 0x00000000  /* #234: V flag of t2 */
  .word 0xffff8000  /* #235: t2 */
  .word 0x00000001  /* #236: V flag of t2 */
  .word 0x00007fff  /* #237: t2 */
  .word 0x00000000  /* #238: V flag of t2 */
  .word 0xffff8000  /* #239: t2 */
  .word 0x00000000  /* #240: V flag of t2 */
  .word 0xffff8000  /* #241: t2 */
  .word 0x00000000  /* #242: V flag of t2 */
  .word 0x00007fff  /* #243: t2 */
  .word 0x00000001  /* #244: V flag of t2 */
  .word 0xffffffff  /* #245: t2 */
  .word 0x00000000  /* #246: V flag of t2 */
  .word 0x00007fff  /* #247: t2 */
  .word 0x00000001  /* #248: V flag of t2 */
  .word 0xffffffff  /* #249: t2 */
  .word 0x00000000  /* #250: V flag of t2 */
  .word 0xffff8000  /* #251: t2 */
  .word 0x00000000  /* #252: V flag of t2 */
  .word 0xffff8000  /* #253: t2 */
  .word 0x00000000  /* #254: V flag of t2 */
  .word 0xffff8000  /* #255: t2 */
  .word 0x00000001  /* #256: V flag of t2 */
  .word 0x00007fff  /* #257: t2 */
  .word 0x00000000  /* #258: V flag of t2 */
  .word 0xedcb1234  /* #259: t2 */
  .word 0x00000000  /* #260: V flag of t2 */
  .word 0xedcc1235  /* #261: t2 */
  .word 0x00000000  /* #262: V flag of t2 */
  .word 0xedcc1234  /* #263: t2 */
  .word 0x00000000  /* #264: V flag of t2 */
  .word 0x00057fff  /* #265: t2 */
  .word 0x00000001  /* #266: V flag of t2 */
  .word 0x00050000  /* #267: t2 */
  .word 0x00000000  /* #268: V flag of t2 */
  .word 0x80000007  /* #269: t2 */
  .word 0x00000001  /* #270: V flag of t2 */
  .word 0x00000007  /* #271: t2 */
  .word 0x00000000  /* #272: V flag of t2 */
  .word 0x7ffe2000  /* #273: t2 */
  .word 0x0000001a  /* #274: t3 */
  .word 0x80000000  /* #275: acc1 bits 31:0 */
  .word 0xffffffff  /* #276: acc1 bits 39:32, sign-extended */
  .word 0x80000000  /* #277: acc1 bits 31:0 */
  .word 0x00000012  /* #278: acc1 bits 39:32, sign-extended */
  .word 0x80000000  /* #279: acc1 bits 31:0 */
  .word 0xfffffff0  /* #280: acc1 bits 39:32, sign-extended */
  .word 0x7fffffff  /* #281: acc2 bits 31:0 */
  .word 0x00000000  /* #282: acc2 bits 39:32, sign-extended */
  .word 0x80000000  /* #283: acc3 bits 31:0 */
  .word 0xfffffff0  /* #284: acc3 bits 39:32, sign-extended */
  .word 0x00000001  /* #285: V flags of acc3..acc0 */
  .word 0xffffffff  /* #286: acc0 bits 31:0 */
  .word 0x0000007f  /* #287: acc0 bits 39:32, sign-extended */
  .word 0x00000000  /* #288: V flags of acc3..acc0 */
  .word 0x00000001  /* #289: V flags of acc3..acc0 */
  .word 0x00000000  /* #290: acc0 bits 31:0 */
  .word 0x00000000  /* #291: acc0 bits 39:32, sign-extended */
  .word 0x00000000  /* #292: V flags of acc3..acc0 */
  .word 0xffffffff  /* #293: acc1 bits 31:0 */
  .word 0x0000007f  /* #294: acc1 bits 39:32, sign-extended */
  .word 0x00000000  /* #295: acc2 bits 31:0 */
  .word 0x00000000  /* #296: acc2 bits 39:32, sign-extended */
  .word 0x00000000  /* #297: acc3 bits 31:0 */
  .word 0x00000000  /* #298: acc3 bits 39:32, sign-extended */
  .word 0x89abcdef  /* #299: acc0 bits 31:0 */
  .word 0xffffffff  /* #300: acc0 bits 39:32, sign-extended */
  .word 0x00000000  /* #301: acc3 bits 31:0 */
  .word 0x0000007f  /* #302: acc3 bits 39:32, sign-extended */
  .word 0x0fff0fff  /* #303: acc2 bits 31:0 */
  .word 0x00000011  /* #304: acc2 bits 39:32, sign-extended */
  .word 0x0fff0f0f  /* #305: acc2 bits 31:0 */
  .word 0x00000011  /* #306: acc2 bits 39:32, sign-extended */
  .word 0x00000003  /* #307: V flags of acc3..acc0 */
  .word 0x00000001  /* #308: V flags of acc3..acc0 */
  .word 0x7fffffff  /* #309: acc1 bits 31:0 */
  .word 0x00000001  /* #310: acc1 bits 39:32, sign-extended */
  .word 0x00000000  /* #311: V flags of acc3..acc0 */
  .word 0x0000000a  /* #312: V flags of acc3..acc0 */
  .word 0x00000001  /* #313: acc3 bits 31:0 */
  .word 0x0000007f  /* #314: acc3 bits 39:32, sign-extended */
  .word 0x00000000  /* #315: acc0 bits 31:0 */
  .word 0x00000000  /* #316: acc0 bits 39:32, sign-extended */
  .word 0x7fffffff  /* #317: acc1 bits 31:0 */
  .word 0x00000001  /* #318: acc1 bits 39:32, sign-extended */
  .word 0x0fff0f92  /* #319: acc2 bits 31:0 */
  .word 0x00000011  /* #320: acc2 bits 39:32, sign-extended */
  .word 0x00000002  /* #321: V flags of acc3..acc0 */
  .word 0x2b3cdb6f  /* #322: acc0 bits 31:0 */
  .word 0x00000000  /* #323: acc0 bits 39:32, sign-extended */
  .word 0xba03bee8  /* #324: acc2 bits 31:0 */
  .word 0x00000010  /* #325: acc2 bits 39:32, sign-extended */
  .word 0xee4b1137  /* #326: acc3 bits 31:0 */
  .word 0x0000007e  /* #327: acc3 bits 39:32, sign-extended */
  .word 0x00000000  /* #328: V flags of acc3..acc0 */
  .word 0xa221918d  /* #329: acc1 bits 31:0 */
  .word 0x00000001  /* #330: acc1 bits 39:32, sign-extended */
  .word 0x01a22092  /* #331: t2 */
  .word 0xa22273f3  /* #332: acc0 bits 31:0 */
  .word 0x00000001  /* #333: acc0 bits 39:32, sign-extended */
  .word 0xcbaa68ac  /* #334: acc3 bits 31:0 */
  .word 0x00000055  /* #335: acc3 bits 39:32, sign-extended */
  .word 0xa06ebf24  /* #336: t2 */
  .word 0x00000055  /* #337: t2 */
  .word 0xba043ee8  /* #338: acc2 bits 31:0 */
  .word 0x00000010  /* #339: acc2 bits 39:32, sign-extended */
  .word 0x606bbf27  /* #340: acc3 bits 31:0 */
  .word 0x00000056  /* #341: acc3 bits 39:32, sign-extended */
  .word 0xd6f02654  /* #342: acc0 bits 31:0 */
  .word 0x00000001  /* #343: acc0 bits 39:32, sign-extended */
  .word 0x00000009  /* #344: acc1 bits 31:0 */
  .word 0x00000000  /* #345: acc1 bits 39:32, sign-extended */
  .word 0x00000009  /* #346: acc1 bits 31:0 */
  .word 0x00000000  /* #347: acc1 bits 39:32, sign-extended */
  .word 0x00000012  /* #348: acc1 bits 31:0 */
  .word 0x00000000  /* #349: acc1 bits 39:32, sign-extended */
  .word 0x0000001b  /* #350: acc1 bits 31:0 */
  .word 0x00000000  /* #351: acc1 bits 39:32, sign-extended */
  .word 0x0000001b  /* #352: acc1 bits 31:0 */
  .word 0x00000000  /* #353: acc1 bits 39:32, sign-extended */
  .word 0x0000001b  /* #354: acc1 bits 31:0 */
  .word 0x00000000  /* #355: acc1 bits 39:32, sign-extended */
  .word 0x00000024  /* #356: acc1 bits 31:0 */
  .word 0x00000000  /* #357: acc1 bits 39:32, sign-extended */
  .word 0x00000024  /* #358: acc1 bits 31:0 */
  .word 0x00000000  /* #359: acc1 bits 39:32, sign-extended */
  .word 0x0000002d  /* #360: acc1 bits 31:0 */
  .word 0x00000000  /* #361: acc1 bits 39:32, sign-extended */
  .word 0x0000002d  /* #362: acc2 bits 31:0 */
  .word 0x00000000  /* #363: acc2 bits 39:32, sign-extended */
  .word 0x00000015  /* #364: acc3 bits 31:0 */
  .word 0x00000000  /* #365: acc3 bits 39:32, sign-extended */
  .word 0x0000001e  /* #366: acc3 bits 31:0 */
  .word 0x00000000  /* #367: acc3 bits 39:32, sign-extended */
  .word 0x0000000c  /* #368: acc0 bits 31:0 */
  .word 0x00000000  /* #369: acc0 bits 39:32, sign-extended */
  .word 0x0000004b  /* #370: acc1 bits 31:0 */
  .word 0x00000000  /* #371: acc1 bits 39:32, sign-extended */
  .word 0x0000000c  /* #372: acc0 bits 31:0 */
  .word 0x00000000  /* #373: acc0 bits 39:32, sign-extended */
  .word 0x0000004b  /* #374: acc1 bits 31:0 */
  .word 0x00000000  /* #375: acc1 bits 39:32, sign-extended */
  .word 0x00001234  /* #376: acc2 bits 31:0 */
  .word 0x00000034  /* #377: acc2 bits 39:32, sign-extended */
  .word 0x00001234  /* #378: acc0 bits 31:0 */
  .word 0x00000034  /* #379: acc0 bits 39:32, sign-extended */
  .word 0x00001234  /* #380: acc2 bits 31:0 */
  .word 0x00000034  /* #381: acc2 bits 39:32, sign-extended */
  .word 0x00000000  /* #382: acc2 bits 31:0 */
  .word 0x00000000  /* #383: acc2 bits 39:32, sign-extended */
  .word 0x80000008  /* #384: acc3 bits 31:0 */
  .word 0x00000000  /* #385: acc3 bits 39:32, sign-extended */
  .word 0x00000000  /* #386: V flags of acc3..acc0 */
  .word 0x8000001a  /* #387: acc3 bits 31:0 */
  .word 0x00000000  /* #388: acc3 bits 39:32, sign-extended */
  .word 0x8000001a  /* #389: acc3 bits 31:0 */
  .word 0x00000000  /* #390: acc3 bits 39:32, sign-extended */
  .word 0x8000001a  /* #391: t2 */
  .word 0x8000001a  /* #392: t2 */
  .word 0x0000004b  /* #393: t2 */
  .word 0x0000004b  /* #394: t2 */
  .word 0x00010015  /* #395: a0 */
  .word 0x00200023  /* #396: a1 */
  .word 0x0001002d  /* #397: a2 */
  .word 0x0020004b  /* #398: a3 */
  .word 0x000000e0  /* #399: acc2 bits 31:0 */
  .word 0x00000000  /* #400: acc2 bits 39:32, sign-extended */
  .word 0x000000f0  /* #401: acc3 bits 31:0 */
  .word 0x00000000  /* #402: acc3 bits 39:32, sign-extended */
  .word 0x000000d2  /* #403: acc0 bits 31:0 */
  .word 0x00000000  /* #404: acc0 bits 39:32, sign-extended */
  .word 0x00000080  /* #405: acc1 bits 31:0 */
  .word 0x00000000  /* #406: acc1 bits 39:32, sign-extended */
  .word 0x00001fc2  /* #407: acc0 bits 31:0 */
  .word 0x00000000  /* #408: acc0 bits 39:32, sign-extended */
  .word 0x00000180  /* #409: acc1 bits 31:0 */
  .word 0x00000000  /* #410: acc1 bits 39:32, sign-extended */
  .word 0x00000001  /* #411: acc0 bits 31:0 */
  .word 0x00000000  /* #412: acc0 bits 39:32, sign-extended */
  .word 0x00000003  /* #413: acc0 bits 31:0 */
  .word 0x00000000  /* #414: acc0 bits 39:32, sign-extended */
  .word 0x00000004  /* #415: acc0 bits 31:0 */
  .word 0x00000000  /* #416: acc0 bits 39:32, sign-extended */
  .word 0x13572468  /* #417: t3 */
  .word 0x0badf00d  /* #418: t4 */
  .word 0x0000000a  /* #419: t2 */
  .word 0x0000000a  /* #420: acc0 bits 31:0 */
  .word 0x00000000  /* #421: acc0 bits 39:32, sign-extended */
  .word 0x00000181  /* #422: acc1 bits 31:0 */
  .word 0x00000000  /* #423: acc1 bits 39:32, sign-extended */
  .word 0x0000000a  /* #424: acc0 bits 31:0 */
  .word 0x00000000  /* #425: acc0 bits 39:32, sign-extended */
  .word 0x00000181  /* #426: acc1 bits 31:0 */
  .word 0x00000000  /* #427: acc1 bits 39:32, sign-extended */
  .word 0x0000000b  /* #428: acc0 bits 31:0 */
  .word 0x00000000  /* #429: acc0 bits 39:32, sign-extended */
  .word 0x0000000b  /* #430: acc0 bits 31:0 */
  .word 0x00000000  /* #431: acc0 bits 39:32, sign-extended */
  .word 0x00000181  /* #432: acc1 bits 31:0 */
  .word 0x00000000  /* #433: acc1 bits 39:32, sign-extended */
  .word 0x00000000  /* #434: V flags of acc3..acc0 */
expect_end:
