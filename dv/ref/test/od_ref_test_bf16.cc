// BF16 tests (doc/isa.rst, BF16 operations). Corner values worked out by hand from the page and
// IEEE 754: BFDOT ties in every rounding mode (also a tie broken only by the second product,
// which an early rounding would lose), exact cancellation of products beyond the single range,
// NaN (quiet, signaling, in each of the five inputs), inf x 0, infinities of opposite signs,
// overflow to infinity or the largest finite value by the mode, subnormal inputs and results,
// tininess after rounding, the signs of exact zeros; BFCVT.BF16.S rounding, overflow, NaN and
// subnormals; BFCVT.S.BF16 widening. Then the instructions: encodings, the retire record,
// fflags accrual and FS Dirty, predication, and every illegal case (FS Off, frm 5..7, the
// reserved selector, dynamic predicates, no FPU, no BF16). Last, a randomized cross-check of
// fp::bfdot against the host's IEEE 754 arithmetic: with one product zero, BFDOT equals the
// host's fused multiply-add of the widened operands; with both products nonzero, the exact sum
// formed in double (when the error-free transformations show that it is exact) converted to
// single under the host rounding mode.
#include <cfenv>
#include <cmath>
#include <cstring>
#include <random>

#include "od_ref_test_fp.h"

using namespace odt;
using namespace odt::fpt;
using namespace odt::dsp;
namespace f = od_ref::fp;

namespace {

constexpr unsigned ALLRM = 8;

// BF16 values
enum : uint32_t {
  B1 = 0x3F80,     // 1
  BN1 = 0xBF80,    // -1
  B2 = 0x4000,     // 2
  B3 = 0x4040,     // 3
  BH = 0x3F00,     // 0.5
  BP0 = 0x0000,
  BN0 = 0x8000,
  BINF = 0x7F80,
  BNINF = 0xFF80,
  BQNAN = 0x7FC0,
  BSNAN = 0x7F81,
  BMAX = 0x7F7F,   // (2 - 2^-7) 2^127
  BNMAX = 0xFF7F,
  B2M12 = 0x3980,  // 2^-12
  BN2M12 = 0xB980,
  B2M30 = 0x3080,  // 2^-30
  BN2M30 = 0xB080,
  B2M70 = 0x1C80,  // 2^-70
  B2M75 = 0x1A00,  // 2^-75
  B2M76 = 0x1980,  // 2^-76
  B2P64 = 0x5F80,  // 2^64
  BSUB1 = 0x0001,  // 2^-133, the smallest BF16 subnormal
};

constexpr uint32_t pk(uint32_t hi, uint32_t lo) { return (hi << 16) | lo; }

struct Dot {
  uint32_t a;
  uint32_t b;
  uint32_t c;
  unsigned rm;
  uint32_t expect;
  uint32_t flags;
};

const Dot kDot[] = {
    // 1 * 2 + 2 * 0.5... : (a.hi, a.lo) = (1, 2), (b.hi, b.lo) = (3, 0.5): 1 + 3 + 1 = 5
    {pk(B1, B2), pk(B3, BH), ONE, ALLRM, 0x40A00000u, 0},
    // 1 + 2^-24: a tie between 1 (even) and 1 + 2^-23
    {pk(B2M12, BP0), pk(B2M12, BP0), ONE, RNE, ONE, NX},
    {pk(B2M12, BP0), pk(B2M12, BP0), ONE, RTZ, ONE, NX},
    {pk(B2M12, BP0), pk(B2M12, BP0), ONE, RDN, ONE, NX},
    {pk(B2M12, BP0), pk(B2M12, BP0), ONE, RUP, 0x3F800001u, NX},
    {pk(B2M12, BP0), pk(B2M12, BP0), ONE, RMM, 0x3F800001u, NX},
    // the same tie from the lo lanes
    {pk(BP0, B2M12), pk(B1, B2M12), ONE, RNE, ONE, NX},
    {pk(BP0, B2M12), pk(B1, B2M12), ONE, RMM, 0x3F800001u, NX},
    // (1 + 2^-23) + 2^-24: a tie between odd 0x3F800001 and even 0x3F800002
    {pk(B2M12, BP0), pk(B2M12, BP0), 0x3F800001u, RNE, 0x3F800002u, NX},
    {pk(B2M12, BP0), pk(B2M12, BP0), 0x3F800001u, RTZ, 0x3F800001u, NX},
    {pk(B2M12, BP0), pk(B2M12, BP0), 0x3F800001u, RDN, 0x3F800001u, NX},
    {pk(B2M12, BP0), pk(B2M12, BP0), 0x3F800001u, RUP, 0x3F800002u, NX},
    {pk(B2M12, BP0), pk(B2M12, BP0), 0x3F800001u, RMM, 0x3F800002u, NX},
    // negative tie: -1 - 2^-24
    {pk(BN2M12, BP0), pk(B2M12, BP0), NONE, RNE, NONE, NX},
    {pk(BN2M12, BP0), pk(B2M12, BP0), NONE, RTZ, NONE, NX},
    {pk(BN2M12, BP0), pk(B2M12, BP0), NONE, RDN, 0xBF800001u, NX},
    {pk(BN2M12, BP0), pk(B2M12, BP0), NONE, RUP, NONE, NX},
    {pk(BN2M12, BP0), pk(B2M12, BP0), NONE, RMM, 0xBF800001u, NX},
    // 1 + 2^-24 + 2^-60: just above the tie (only the exact sum sees the second product)
    {pk(B2M12, B2M30), pk(B2M12, B2M30), ONE, RNE, 0x3F800001u, NX},
    {pk(B2M12, B2M30), pk(B2M12, B2M30), ONE, RTZ, ONE, NX},
    {pk(B2M12, B2M30), pk(B2M12, B2M30), ONE, RMM, 0x3F800001u, NX},
    // 1 + 2^-24 - 2^-60: just below the tie
    {pk(B2M12, BN2M30), pk(B2M12, B2M30), ONE, RNE, ONE, NX},
    {pk(B2M12, BN2M30), pk(B2M12, B2M30), ONE, RUP, 0x3F800001u, NX},
    {pk(B2M12, BN2M30), pk(B2M12, B2M30), ONE, RMM, ONE, NX},
    // exact cancellation of two products beyond the single range: max * 2 - max * 2 + 1 = 1
    {pk(BMAX, BNMAX), pk(B2, B2), ONE, ALLRM, ONE, 0},
    // 2^128 - (2^128 - 2^104) = 2^104 exactly
    {pk(B2P64, BP0), pk(B2P64, BP0), 0xFF7FFFFFu, ALLRM, 0x73800000u, 0},
    // exact zero sums: cancellation gives +0 (-0 in RDN)
    {pk(B1, BP0), pk(B1, BP0), NONE, RNE, PZERO, 0},
    {pk(B1, BP0), pk(B1, BP0), NONE, RTZ, PZERO, 0},
    {pk(B1, BP0), pk(B1, BP0), NONE, RUP, PZERO, 0},
    {pk(B1, BP0), pk(B1, BP0), NONE, RMM, PZERO, 0},
    {pk(B1, BP0), pk(B1, BP0), NONE, RDN, NZERO, 0},
    {pk(B1, BN1), pk(B3, B3), PZERO, RNE, PZERO, 0},
    {pk(B1, BN1), pk(B3, B3), NZERO, RDN, NZERO, 0},
    // three zero terms of one sign keep it; mixed signs give +0 (-0 in RDN)
    {pk(BN0, BN0), pk(B1, B1), NZERO, ALLRM, NZERO, 0},
    {pk(BP0, BP0), pk(B1, B1), PZERO, ALLRM, PZERO, 0},
    {pk(BN0, BP0), pk(B1, BN1), NZERO, ALLRM, NZERO, 0},  // -0, -0, -0
    {pk(BN0, BN0), pk(B1, B1), PZERO, RNE, PZERO, 0},
    {pk(BN0, BN0), pk(B1, B1), PZERO, RDN, NZERO, 0},
    {pk(BP0, BN0), pk(B1, B1), NZERO, RUP, PZERO, 0},
    {pk(BP0, BN0), pk(B1, B1), NZERO, RDN, NZERO, 0},
    // a zero product with fd nonzero: fd exactly (sign kept)
    {pk(BN0, BP0), pk(B3, B2), NONE, ALLRM, NONE, 0},
    // NaN: a quiet NaN in any input gives the canonical NaN without a flag
    {pk(BQNAN, B1), pk(B1, B1), ONE, ALLRM, CNAN, 0},
    {pk(B1, B1), pk(B1, 0xFFC1), ONE, ALLRM, CNAN, 0},
    {pk(B1, B1), pk(B1, B1), QNANP, ALLRM, CNAN, 0},
    // a signaling NaN in any of the five inputs raises NV
    {pk(BSNAN, B1), pk(B1, B1), ONE, ALLRM, CNAN, NV},
    {pk(B1, BSNAN), pk(B1, B1), ONE, ALLRM, CNAN, NV},
    {pk(B1, B1), pk(0xFF81, B1), ONE, ALLRM, CNAN, NV},
    {pk(B1, B1), pk(B1, BSNAN), ONE, ALLRM, CNAN, NV},
    {pk(B1, B1), pk(B1, B1), SIGNAN, ALLRM, CNAN, NV},
    {pk(BQNAN, B1), pk(B1, B1), NSIGNAN, ALLRM, CNAN, NV},
    // inf x 0 in either product: NV, also with a quiet NaN elsewhere
    {pk(BINF, B1), pk(BP0, B1), ONE, ALLRM, CNAN, NV},
    {pk(B1, BN0), pk(B1, BNINF), ONE, ALLRM, CNAN, NV},
    {pk(BINF, B1), pk(BN0, B1), QNANP, ALLRM, CNAN, NV},
    {pk(BINF, BQNAN), pk(BP0, B1), ONE, ALLRM, CNAN, NV},
    // infinities: a product or fd infinite gives it; opposite signs are invalid
    {pk(BINF, B1), pk(B1, B1), ONE, ALLRM, PINF, 0},
    {pk(BINF, B1), pk(BN1, B1), ONE, ALLRM, NINF, 0},
    {pk(B1, B1), pk(B1, B1), NINF, ALLRM, NINF, 0},
    {pk(BINF, BINF), pk(B1, B2), PINF, ALLRM, PINF, 0},
    {pk(BINF, BNINF), pk(B1, B1), ONE, ALLRM, CNAN, NV},
    {pk(BINF, B1), pk(B1, B1), NINF, ALLRM, CNAN, NV},
    {pk(BMAX, B1), pk(BMAX, B1), NINF, ALLRM, NINF, 0},  // an overflowing finite product
    // overflow of the rounded sum: max * max (positive and negative) by rounding mode
    {pk(BMAX, BP0), pk(BMAX, BP0), ONE, RNE, PINF, OF | NX},
    {pk(BMAX, BP0), pk(BMAX, BP0), ONE, RTZ, MAXF, OF | NX},
    {pk(BMAX, BP0), pk(BMAX, BP0), ONE, RDN, MAXF, OF | NX},
    {pk(BMAX, BP0), pk(BMAX, BP0), ONE, RUP, PINF, OF | NX},
    {pk(BMAX, BP0), pk(BMAX, BP0), ONE, RMM, PINF, OF | NX},
    {pk(BNMAX, BP0), pk(BMAX, BP0), ONE, RNE, NINF, OF | NX},
    {pk(BNMAX, BP0), pk(BMAX, BP0), ONE, RTZ, NMAXF, OF | NX},
    {pk(BNMAX, BP0), pk(BMAX, BP0), ONE, RDN, NINF, OF | NX},
    {pk(BNMAX, BP0), pk(BMAX, BP0), ONE, RUP, NMAXF, OF | NX},
    {pk(BNMAX, BP0), pk(BMAX, BP0), ONE, RMM, NINF, OF | NX},
    // the largest single + half its ulp (2^52 * 2^51 = 2^103): a tie with an odd significand,
    // so RNE and RMM round to 2^128 and overflow; RTZ and RDN keep the largest value (NX only)
    {pk(0x5980, BP0), pk(0x5900, BP0), MAXF, RNE, PINF, OF | NX},
    {pk(0x5980, BP0), pk(0x5900, BP0), MAXF, RMM, PINF, OF | NX},
    {pk(0x5980, BP0), pk(0x5900, BP0), MAXF, RUP, PINF, OF | NX},
    {pk(0x5980, BP0), pk(0x5900, BP0), MAXF, RTZ, MAXF, NX},
    {pk(0x5980, BP0), pk(0x5900, BP0), MAXF, RDN, MAXF, NX},
    // subnormal results: exact (no UF) and inexact (UF)
    {pk(B2M70, BP0), pk(B2M70, BP0), PZERO, ALLRM, 0x00000200u, 0},  // 2^-140
    {pk(B2M75, BP0), pk(B2M75, BP0), PZERO, RNE, PZERO, UF | NX},    // 2^-150: tie to 0
    {pk(B2M75, BP0), pk(B2M75, BP0), PZERO, RTZ, PZERO, UF | NX},
    {pk(B2M75, BP0), pk(B2M75, BP0), PZERO, RDN, PZERO, UF | NX},
    {pk(B2M75, BP0), pk(B2M75, BP0), PZERO, RUP, MINS, UF | NX},
    {pk(B2M75, BP0), pk(B2M75, BP0), PZERO, RMM, MINS, UF | NX},
    {pk(B2M75, BP0), pk(0x9A00, BP0), PZERO, RDN, NMINS, UF | NX},   // -2^-150
    {pk(B2M75, BP0), pk(0x9A00, BP0), PZERO, RNE, NZERO, UF | NX},
    // BF16 subnormal inputs: 2^-133 * 1 = single subnormal 0x00010000; 2^-133 * 2^-133
    {pk(BSUB1, BP0), pk(B1, BP0), PZERO, ALLRM, 0x00010000u, 0},
    {pk(BSUB1, BSUB1), pk(B1, BSUB1), PZERO, RNE, 0x00010000u, UF | NX},
    {pk(BSUB1, BSUB1), pk(B1, BSUB1), PZERO, RUP, 0x00010001u, UF | NX},
    {pk(0x807F, BP0), pk(B1, BP0), PZERO, ALLRM, 0x807F0000u, 0},  // largest negative subnormal
    // single subnormal fd: largest subnormal + 2^-150 = 2^-126 - 2^-150: tiny after rounding
    // (24 bits, unbounded exponent: exact, below 2^-126), rounds to the smallest normal
    {pk(B2M75, BP0), pk(B2M75, BP0), MAXS, RNE, MINN, UF | NX},
    {pk(B2M75, BP0), pk(B2M75, BP0), MAXS, RTZ, MAXS, UF | NX},
    {pk(B2M75, BP0), pk(B2M75, BP0), MAXS, RUP, MINN, UF | NX},
    // largest subnormal + 2^-150 + 2^-151 = 2^-126 - 2^-151: rounds to 2^-126 at 24 bits, so
    // it is not tiny in RNE (NX only); in RTZ it is (UF)
    {pk(B2M75, B2M75), pk(B2M75, B2M76), MAXS, RNE, MINN, NX},
    {pk(B2M75, B2M75), pk(B2M75, B2M76), MAXS, RTZ, MAXS, UF | NX},
    {pk(B2M75, B2M75), pk(B2M75, B2M76), MAXS, RUP, MINN, NX},
};

struct Cvt {
  uint32_t s;
  unsigned rm;
  uint32_t expect;  // BF16
  uint32_t flags;
};

const Cvt kCvt[] = {
    {ONE, ALLRM, B1, 0},
    {NZERO, ALLRM, BN0, 0},
    {PINF, ALLRM, BINF, 0},
    {NINF, ALLRM, BNINF, 0},
    {SIGNAN, ALLRM, BQNAN, NV},
    {0xFFC00001u, ALLRM, BQNAN, 0},
    // 1 + 2^-8: tie between 0x3F80 (even) and 0x3F81
    {0x3F808000u, RNE, 0x3F80, NX},
    {0x3F808000u, RTZ, 0x3F80, NX},
    {0x3F808000u, RDN, 0x3F80, NX},
    {0x3F808000u, RUP, 0x3F81, NX},
    {0x3F808000u, RMM, 0x3F81, NX},
    // 1 + 3 * 2^-8: tie between odd 0x3F81 and 0x3F82
    {0x3F818000u, RNE, 0x3F82, NX},
    {0x3F818000u, RTZ, 0x3F81, NX},
    {0x3F818000u, RMM, 0x3F82, NX},
    // just above the tie
    {0x3F808001u, RNE, 0x3F81, NX},
    {0x3F807FFFu, RNE, 0x3F80, NX},
    {0x3F807FFFu, RUP, 0x3F81, NX},
    // negative tie
    {0xBF808000u, RNE, 0xBF80, NX},
    {0xBF808000u, RTZ, 0xBF80, NX},
    {0xBF808000u, RDN, 0xBF81, NX},
    {0xBF808000u, RUP, 0xBF80, NX},
    {0xBF808000u, RMM, 0xBF81, NX},
    // overflow: the largest single rounds past the largest BF16
    {MAXF, RNE, BINF, OF | NX},
    {MAXF, RTZ, BMAX, NX},
    {MAXF, RDN, BMAX, NX},
    {MAXF, RUP, BINF, OF | NX},
    {MAXF, RMM, BINF, OF | NX},
    {NMAXF, RNE, BNINF, OF | NX},
    {NMAXF, RTZ, BNMAX, NX},
    {NMAXF, RDN, BNINF, OF | NX},
    {NMAXF, RUP, BNMAX, NX},
    {0x7F7F8000u, RNE, BINF, OF | NX},  // the largest BF16 plus half an ulp: tie, odd
    {0x7F7F8000u, RTZ, BMAX, NX},
    {0x7F7F0000u, ALLRM, BMAX, 0},
    // subnormals: exact, ties at the BF16 subnormal LSB (2^-133), tininess
    {0x00400000u, ALLRM, 0x0040, 0},        // 2^-127
    {MINN, ALLRM, 0x0080, 0},               // 2^-126
    {0x00008000u, RNE, 0x0000, UF | NX},    // 2^-134: half the LSB
    {0x00008000u, RUP, 0x0001, UF | NX},
    {0x00008000u, RMM, 0x0001, UF | NX},
    {0x00018000u, RNE, 0x0002, UF | NX},    // 1.5 LSB: tie to even
    {0x00018000u, RTZ, 0x0001, UF | NX},
    {0x80018000u, RDN, 0x8002, UF | NX},
    {MINS, RNE, 0x0000, UF | NX},
    {NMINS, RDN, 0x8001, UF | NX},
    {NMINS, RNE, 0x8000, UF | NX},
    // the largest single subnormal rounds up to the smallest normal at 8 bits: not tiny
    {MAXS, RNE, 0x0080, NX},
    {MAXS, RTZ, 0x007F, UF | NX},
    {MAXS, RUP, 0x0080, NX},
};

bool all_or(unsigned want, unsigned rm) { return want == ALLRM || want == rm; }

// ---- host oracle -----------------------------------------------------------------------------
constexpr int kFeMode[4] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};

float u2f(uint32_t u) {
  float x;
  std::memcpy(&x, &u, sizeof(x));
  return x;
}
uint32_t f2u(float x) {
  uint32_t u;
  std::memcpy(&u, &x, sizeof(u));
  return u;
}
uint32_t host_flags() {
  uint32_t fl = 0;
  if (std::fetestexcept(FE_INEXACT)) fl |= NX;
  if (std::fetestexcept(FE_UNDERFLOW)) fl |= UF;
  if (std::fetestexcept(FE_OVERFLOW)) fl |= OF;
  if (std::fetestexcept(FE_INVALID)) fl |= NV;
  return fl;
}

// Host fma in single precision under rm (RNE..RUP); NaN results canonicalized.
f::Result host_fma(uint32_t a, uint32_t b, uint32_t c, unsigned rm) {
  volatile float x = u2f(a);
  volatile float y = u2f(b);
  volatile float z = u2f(c);
  std::fesetround(kFeMode[rm]);
  std::feclearexcept(FE_ALL_EXCEPT);
  volatile float r = std::fmaf(x, y, z);
  const uint32_t fl = host_flags();
  std::fesetround(FE_TONEAREST);
  uint32_t v = f2u(r);
  if ((v & 0x7FFFFFFFu) > 0x7F800000u) v = CNAN;
  return {v, static_cast<uint8_t>(fl)};
}

// Host conversion of an exact double to single under rm.
f::Result host_round(double s, unsigned rm) {
  volatile double d = s;
  std::fesetround(kFeMode[rm]);
  std::feclearexcept(FE_ALL_EXCEPT);
  volatile float r = static_cast<float>(d);
  const uint32_t fl = host_flags();
  std::fesetround(FE_TONEAREST);
  return {f2u(r), static_cast<uint8_t>(fl)};
}

}  // namespace

TEST_CASE(bf16_dot_corners) {
  for (const Dot& d : kDot) {
    for (unsigned rm = RNE; rm <= RMM; ++rm) {
      if (!all_or(d.rm, rm)) continue;
      const f::Result r = f::bfdot(d.a, d.b, d.c, rm);
      if (r.value != d.expect || r.flags != d.flags) {
        std::printf("  bfdot a %08x b %08x c %08x rm %u: %08x/%02x, expected %08x/%02x\n", d.a,
                    d.b, d.c, rm, r.value, r.flags, d.expect, d.flags);
      }
      CHECK_EQ(r.value, d.expect);
      CHECK_EQ(r.flags, d.flags);
    }
  }
}

TEST_CASE(bf16_cvt_corners) {
  for (const Cvt& d : kCvt) {
    for (unsigned rm = RNE; rm <= RMM; ++rm) {
      if (!all_or(d.rm, rm)) continue;
      // in the lo and in the hi half, the other half a value converted exactly
      const f::Result lo = f::bf16_pack(d.s, TWO, rm);
      const f::Result hi = f::bf16_pack(TWO, d.s, rm);
      if (lo.value != ((B2 << 16) | d.expect) || lo.flags != d.flags) {
        std::printf("  bf16 cvt %08x rm %u: %08x/%02x, expected %04x/%02x\n", d.s, rm, lo.value,
                    lo.flags, d.expect, d.flags);
      }
      CHECK_EQ(lo.value, (B2 << 16) | d.expect);
      CHECK_EQ(lo.flags, d.flags);
      CHECK_EQ(hi.value, (d.expect << 16) | B2);
      CHECK_EQ(hi.flags, d.flags);
    }
  }
  // flags of both halves are or'ed
  const f::Result r = f::bf16_pack(SIGNAN, 0x3F808000u, RNE);
  CHECK_EQ(r.value, 0x3F807FC0u);
  CHECK_EQ(r.flags, NV | NX);
}

TEST_CASE(bf16_widen) {
  const uint32_t in[][3] = {
      {B1, ONE, 0},          {BN0, NZERO, 0},       {BINF, PINF, 0},
      {BNINF, NINF, 0},      {BSUB1, 0x00010000u, 0}, {0x807F, 0x807F0000u, 0},
      {BMAX, 0x7F7F0000u, 0}, {BQNAN, CNAN, 0},      {0xFFC1, CNAN, 0},
      {BSNAN, CNAN, NV},     {0xFFBF, CNAN, NV},
  };
  for (const auto& v : in) {
    const f::Result r = f::bf16_to_s(v[0]);
    CHECK_EQ(r.value, v[1]);
    CHECK_EQ(r.flags, v[2]);
  }
}

extern "C" {
unsigned od_ref_bf16_result(unsigned kind, unsigned a, unsigned b, unsigned c, unsigned rm);
unsigned od_ref_bf16_flags(unsigned kind, unsigned a, unsigned b, unsigned c, unsigned rm);
}

TEST_CASE(bf16_dpi) {
  CHECK_EQ(od_ref_bf16_result(0, pk(B2M12, BP0), pk(B2M12, BP0), ONE, RUP), 0x3F800001u);
  CHECK_EQ(od_ref_bf16_flags(0, pk(B2M12, BP0), pk(B2M12, BP0), ONE, RUP), NX);
  CHECK_EQ(od_ref_bf16_result(1, 0x3F808000u, SIGNAN, 0, RMM), 0x7FC03F81u);
  CHECK_EQ(od_ref_bf16_flags(1, 0x3F808000u, SIGNAN, 0, RMM), NV | NX);
  CHECK_EQ(od_ref_bf16_result(2, 0xFFFF0001u, 0, 0, RNE), 0x00010000u);
  CHECK_EQ(od_ref_bf16_flags(2, BSNAN, 0, 0, RNE), NV);
  CHECK_EQ(od_ref_bf16_result(3, 0, 0, 0, RNE), 0u);
  CHECK_EQ(od_ref_bf16_flags(3, 0, 0, 0, RNE), 0xFFFFFFFFu);
  CHECK_EQ(od_ref_bf16_flags(0, 0, 0, 0, 5), 0xFFFFFFFFu);
}

namespace {

// custom-0 f3 = 101: f2 01 BFDOT (fd = rd, FPR), 10 BFCVT.BF16.S (rd GPR, rs1/rs2 FPRs),
// 11 BFCVT.S.BF16 (fd = rd, selector in rs2)
constexpr uint32_t bfdot(unsigned fd, unsigned rs1, unsigned rs2, unsigned pred = 0) {
  return simd(5, 1, fd, rs1, rs2, pred);
}
constexpr uint32_t bfcvt_bs(unsigned rd, unsigned fs1, unsigned fs2, unsigned pred = 0) {
  return simd(5, 2, rd, fs1, fs2, pred);
}
constexpr uint32_t bfcvt_sb(unsigned fd, unsigned rs1, unsigned sel, unsigned pred = 0) {
  return simd(5, 3, fd, rs1, sel, pred);
}

constexpr uint32_t MSTATUS = 0x300;
unsigned fs_of(Rig& t) { return (t.m.csr(MSTATUS) >> 13) & 3u; }

}  // namespace

TEST_CASE(bf16_instructions_record) {
  Rig t(fpu_cfg());
  // BFDOT f4 += x1 . x2 with frm = RUP: 1 + 2^-24 -> 1 + 2^-23, NX
  t.m.set_csr(CSR_FRM, RUP);
  t.m.set_fpr(4, ONE);
  const od_ref::Retire& r = t.exec2(bfdot(4, 1, 2), pk(B2M12, BP0), pk(B2M12, BP0));
  CHECK(!r.trap);
  CHECK(r.fpr_we);
  CHECK_EQ(r.fpr_waddr, 4);
  CHECK_EQ(r.fpr_wdata, 0x3F800001u);
  CHECK(r.fflags_we);
  CHECK_EQ(r.fflags_wdata, NX);
  CHECK(!r.gpr_we);
  CHECK_EQ(t.m.fpr(4), 0x3F800001u);
  CHECK_EQ(fs_of(t), 3u);
  // BFCVT.BF16.S x5 = {bf16(f7), bf16(f6)}: flags accrue (NX kept, NV added)
  t.m.set_fpr(6, SIGNAN);
  t.m.set_fpr(7, 0x40490FDBu);  // pi: 0x4049 (RUP rounds up: 0x404A)
  t.op(bfcvt_bs(5, 6, 7));
  const od_ref::Retire& r2 = t.step();
  CHECK(r2.gpr_we);
  CHECK_EQ(r2.gpr_waddr, 5);
  CHECK_EQ(r2.gpr_wdata, 0x404A7FC0u);
  CHECK(!r2.fpr_we);
  CHECK(r2.fflags_we);
  CHECK_EQ(r2.fflags_wdata, NX | NV);
  CHECK_EQ((t.m.csr(0x801) >> 5) & 1u, 0u);  // V of x5 = 0
  // BFCVT.S.BF16 f8 = f32(x5.hi), f9 = f32(x5.lo) (the canonical NaN stays quiet: no flag)
  t.m.set_csr(CSR_FFLAGS, 0);
  t.op(bfcvt_sb(8, 5, 1));
  t.op(bfcvt_sb(9, 5, 0));
  const od_ref::Retire& r3 = t.step();
  CHECK(r3.fpr_we);
  CHECK_EQ(r3.fpr_waddr, 8);
  CHECK_EQ(r3.fpr_wdata, 0x404A0000u);
  CHECK(r3.fflags_we);
  CHECK_EQ(r3.fflags_wdata, 0);
  t.step();
  CHECK_EQ(t.m.fpr(9), CNAN);
  CHECK_EQ(t.m.csr(CSR_FFLAGS), 0u);
  // a signaling BF16 NaN widened: canonical NaN, NV
  t.m.set_gpr(10, pk(BSNAN, B1));
  t.op(bfcvt_sb(11, 10, 1));
  const od_ref::Retire& r4 = t.step();
  CHECK_EQ(r4.fpr_wdata, CNAN);
  CHECK_EQ(r4.fflags_wdata, NV);
  // rd = x0 for BFCVT.BF16.S: no GPR write, flags still accrue
  t.m.set_csr(CSR_FFLAGS, 0);
  t.op(bfcvt_bs(0, 6, 7));
  const od_ref::Retire& r5 = t.step();
  CHECK(!r5.trap);
  CHECK(!r5.gpr_we);
  CHECK_EQ(r5.fflags_wdata, NX | NV);
}

TEST_CASE(bf16_rounding_by_frm) {
  // BFDOT and BFCVT.BF16.S round by frm (no rm field): the tie cases under each frm value
  for (unsigned rm = RNE; rm <= RMM; ++rm) {
    Rig t(fpu_cfg());
    t.m.set_csr(CSR_FRM, rm);
    t.m.set_fpr(3, 0x3F800001u);
    t.m.set_fpr(5, 0x3F818000u);
    t.exec2(bfdot(3, 1, 2), pk(B2M12, BP0), pk(B2M12, BP0));
    const uint32_t want[5] = {0x3F800002u, 0x3F800001u, 0x3F800001u, 0x3F800002u, 0x3F800002u};
    CHECK_EQ(t.m.fpr(3), want[rm]);
    t.op(bfcvt_bs(6, 5, 5));
    t.step();
    const uint32_t wc[5] = {0x3F82, 0x3F81, 0x3F81, 0x3F82, 0x3F82};
    CHECK_EQ(t.m.gpr(6), (wc[rm] << 16) | wc[rm]);
  }
}

TEST_CASE(bf16_predication) {
  Rig t(fpu_cfg());
  t.m.set_fpr(4, ONE);
  // static predicate false: nothing written, no flags, FS unchanged (Initial)
  const od_ref::Retire& r = t.exec2(bfdot(4, 1, 2, PS(2)), pk(BSNAN, B1), pk(B1, B1));
  CHECK(!r.trap);
  CHECK(r.pred_off);
  CHECK(!r.fpr_we);
  CHECK(!r.fflags_we);
  CHECK_EQ(t.m.fpr(4), ONE);
  CHECK_EQ(fs_of(t), 1u);
  // inverted static flag: executes
  t.op(bfdot(4, 1, 2, PS(2, true)));
  const od_ref::Retire& r2 = t.step();
  CHECK(!r2.pred_off);
  CHECK_EQ(r2.fpr_wdata, CNAN);
  CHECK_EQ(r2.fflags_wdata, NV);
  // BFCVT.BF16.S: dynamic predicate on its rd (x3 = 0 -> Z)
  t.m.set_fpr(1, ONE);
  t.m.set_fpr(2, TWO);
  t.op(bfcvt_bs(3, 1, 2, PD(dsp::DZ)));
  t.op(bfcvt_bs(3, 2, 1, PD(dsp::DZ)));
  const od_ref::Retire& r3 = t.step();
  CHECK(!r3.pred_off);
  CHECK_EQ(t.m.gpr(3), pk(B2, B1));
  CHECK(t.step().pred_off);
  CHECK_EQ(t.m.gpr(3), pk(B2, B1));
  // BFCVT.S.BF16 with a static predicate
  t.op(bfcvt_sb(7, 3, 1, PS(0)));
  CHECK(t.step().pred_off);
  CHECK_EQ(t.m.fpr(7), 0u);
}

TEST_CASE(bf16_illegal) {
  auto expect_illegal = [](Rig& t, uint32_t insn) {
    const od_ref::Retire& r = t.exec2(insn, pk(B1, B1), pk(B1, B1));
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, insn);
    CHECK(!r.fpr_we);
    CHECK(!r.gpr_we);
    CHECK(!r.fflags_we);
  };
  const uint32_t forms[3] = {bfdot(4, 1, 2), bfcvt_bs(5, 1, 2), bfcvt_sb(4, 1, 1)};
  for (uint32_t insn : forms) {
    {  // FS Off
      Rig t(fpu_cfg());
      t.m.set_csr(MSTATUS, t.m.csr(MSTATUS) & ~(3u << 13));
      expect_illegal(t, insn);
    }
    for (unsigned frm = 5; frm <= 7; ++frm) {  // reserved frm
      Rig t(fpu_cfg());
      t.m.set_csr(CSR_FRM, frm);
      expect_illegal(t, insn);
    }
    {  // no FPU
      Rig t;
      expect_illegal(t, insn);
    }
    {  // no BF16 in the configuration
      od_ref::Config c = fpu_cfg();
      c.has_bf16 = false;
      Rig t(c);
      expect_illegal(t, insn);
    }
    {  // reserved predicate encodings
      Rig t(fpu_cfg());
      expect_illegal(t, insn | (PD(0, true) << 27));
    }
    {  // frm = RMM is legal
      Rig t(fpu_cfg());
      t.m.set_csr(CSR_FRM, RMM);
      CHECK(!t.exec2(insn, pk(B1, B1), pk(B1, B1)).trap);
    }
  }
  // reserved BFCVT.S.BF16 selectors 2..31
  for (unsigned sel = 2; sel < 32; ++sel) {
    Rig t(fpu_cfg());
    expect_illegal(t, bfcvt_sb(4, 1, sel));
  }
  // dynamic predicates: illegal on BFDOT and BFCVT.S.BF16 (no predicate register), legal on
  // BFCVT.BF16.S
  for (unsigned cond = dsp::DZ; cond <= dsp::DP; ++cond) {
    for (unsigned inv = 0; inv < 2; ++inv) {
      Rig t(fpu_cfg());
      expect_illegal(t, bfdot(4, 1, 2, PD(cond, inv != 0)));
      Rig u(fpu_cfg());
      expect_illegal(u, bfcvt_sb(4, 1, 0, PD(cond, inv != 0)));
      Rig w(fpu_cfg());
      CHECK(!w.exec2(bfcvt_bs(5, 1, 2, PD(cond, inv != 0)), 0, 0).trap);
    }
  }
  // the unary group (f2 = 00) is unchanged
  Rig t(fpu_cfg());
  CHECK(!t.exec2(simd(5, 0, 3, 1, 9), 0x12345678u, 0).trap);
  CHECK_EQ(t.m.gpr(3), 0x56781234u);
}

TEST_CASE(bf16_host_fma_crosscheck) {
  // One product zero: BFDOT = fma(f32(x), f32(y), fd) with one rounding (RNE..RUP; RMM is
  // checked through the corner tables). Operands from every exponent range.
  std::mt19937 g(0xBF16D07u);
  unsigned n = 0;
  unsigned bad = 0;
  for (unsigned k = 0; k < 200000; ++k) {
    // exponents anywhere (0: zero or subnormal), fd near the product or anywhere
    const int ex = static_cast<int>(g() % 255);
    const int ey = static_cast<int>(g() % 255);
    const uint32_t x = ((g() & 1u) << 15) | (static_cast<uint32_t>(ex) << 7) | (g() & 0x7Fu);
    const uint32_t y = ((g() & 1u) << 15) | (static_cast<uint32_t>(ey) << 7) | (g() & 0x7Fu);
    int ec = ex + ey - 127 + static_cast<int>(g() % 17) - 8;
    if (g() % 4 == 0) ec = static_cast<int>(g() % 255);
    ec = (ec < 0) ? 0 : (ec > 254) ? 254 : ec;
    const uint32_t c = (g() & 0x807FFFFFu) | (static_cast<uint32_t>(ec) << 23);
    // the other lane: a zero product with the sign of fd (the three-zero sign rule then
    // matches the two-term rule of the fused multiply-add)
    const uint32_t other = ((c >> 31) != 0) ? BN1 : B1;
    const bool in_hi = (g() & 1u) != 0;
    const uint32_t a = in_hi ? pk(x, BP0) : pk(BP0, x);
    const uint32_t b = in_hi ? pk(y, other) : pk(other, y);
    const unsigned rm = g() % 4;
    const f::Result m = f::bfdot(a, b, c, rm);
    const f::Result h = host_fma(x << 16, y << 16, c, rm);
    ++n;
    if (m.value != h.value || m.flags != h.flags) {
      if (bad < 5) {
        std::printf("  bfdot %08x %08x %08x rm %u: model %08x/%02x host %08x/%02x\n", a, b, c,
                    rm, m.value, m.flags, h.value, h.flags);
      }
      ++bad;
    }
  }
  std::printf("  bfdot against the host fma: %u samples, %u mismatches\n", n, bad);
  CHECK_EQ(bad, 0u);
  CHECK(n == 200000u);
}

TEST_CASE(bf16_host_exact_sum_crosscheck) {
  // Both products nonzero: when the double sum of the three terms is exact (checked with
  // two error-free additions), its conversion to single under the host mode is the correctly
  // rounded BFDOT result with its flags. Exponents near each other so that most sums are exact.
  std::mt19937 g(0xD07D07u);
  unsigned checked = 0;
  unsigned bad = 0;
  for (unsigned k = 0; k < 400000; ++k) {
    // product exponents near a target t (biased), fd near it too (0: subnormal)
    const int t = static_cast<int>(g() % 254) + 1;
    auto pair = [&](uint32_t& xx, uint32_t& yy) {
      int bx = static_cast<int>(g() % 254) + 1;
      int by = t + 127 - bx + static_cast<int>(g() % 5) - 2;
      if (by < 1 || by > 254) {
        by = (by < 1) ? 1 : 254;
        bx = t + 127 - by;
        bx = (bx < 1) ? 1 : (bx > 254) ? 254 : bx;
      }
      xx = ((g() & 1u) << 15) | (static_cast<uint32_t>(bx) << 7) | (g() & 0x7Fu);
      yy = ((g() & 1u) << 15) | (static_cast<uint32_t>(by) << 7) | (g() & 0x7Fu);
    };
    uint32_t x1;
    uint32_t y1;
    uint32_t x0;
    uint32_t y0;
    pair(x1, y1);
    pair(x0, y0);
    int ce = t + static_cast<int>(g() % 13) - 6;
    ce = (ce < 0) ? 0 : (ce > 254) ? 254 : ce;
    const uint32_t c = (g() & 0x807FFFFFu) | (static_cast<uint32_t>(ce) << 23);
    const unsigned rm = g() % 4;
    const double p1 = static_cast<double>(u2f(x1 << 16)) * static_cast<double>(u2f(y1 << 16));
    const double p0 = static_cast<double>(u2f(x0 << 16)) * static_cast<double>(u2f(y0 << 16));
    const double cd = static_cast<double>(u2f(c));
    // TwoSum error terms (round to nearest)
    const double s1 = p1 + p0;
    const double bb1 = s1 - p1;
    const double e1 = (p1 - (s1 - bb1)) + (p0 - bb1);
    const double s2 = s1 + cd;
    const double bb2 = s2 - s1;
    const double e2 = (s1 - (s2 - bb2)) + (cd - bb2);
    if (e1 != 0.0 || e2 != 0.0 || s2 == 0.0 || !std::isfinite(s2)) continue;
    const f::Result m = f::bfdot(pk(x1, x0), pk(y1, y0), c, rm);
    const f::Result h = host_round(s2, rm);
    ++checked;
    if (m.value != h.value || m.flags != h.flags) {
      if (bad < 5) {
        std::printf("  bfdot %08x %08x %08x rm %u: model %08x/%02x host %08x/%02x\n",
                    pk(x1, x0), pk(y1, y0), c, rm, m.value, m.flags, h.value, h.flags);
      }
      ++bad;
    }
  }
  std::printf("  bfdot against the host exact double sum: %u samples, %u mismatches\n", checked,
              bad);
  CHECK_EQ(bad, 0u);
  CHECK(checked > 100000u);
}
