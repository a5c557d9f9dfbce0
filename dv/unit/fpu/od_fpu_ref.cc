// Reference arithmetic of the FPU unit testbench (DPI-C), written from the floating-point unit
// page and the RISC-V "F" extension (version 2.2, IEEE 754-2019 minimumNumber/maximumNumber for
// FMIN/FMAX). It knows nothing of the RTL structure.
//
// Method. Special operands (NaN, infinity, zero, invalid cases) follow the page's rules written
// out below. Finite results are computed by the host's IEEE 754 binary32 arithmetic (x86-64 SSE:
// add, mul, div, sqrt, int-to-float conversion; std::fma) under fesetround() for RNE, RTZ, RDN
// and RUP, with the flags read by fetestexcept(). The host must detect tininess after rounding,
// as RISC-V does (x86 SSE does; the known answers of the model_kat test check it), and must not
// flush subnormals (MXCSR FTZ and DAZ are checked clear). RMM is not a host mode: it differs from
// RNE only on an exact tie, so the RNE result is kept unless the host's RNE result is inexact and
// the exact value equals the midpoint between the RTZ result and its neighbour away from zero;
// then RMM is the result rounded away from zero (RUP for a positive, RDN for a negative value),
// with that computation's flags. The midpoint test is exact in binary64: the product of two
// binary32 values and the sum of two binary64 values with its error term (TwoSum) are exact.
// FCVT.W(U).S round by the host (nearbyint) and saturate by the page's table. NaN results are
// the canonical NaN.
#include <cfenv>
#include <cmath>
#include <cstdint>
#include <cstring>
#if defined(__x86_64__) || defined(__i386__)
#include <xmmintrin.h>
#endif

namespace {

// Operation codes of od_fpu_pkg::od_fpu_op_e
enum Op : int {
  kAdd = 0x00,
  kSub = 0x01,
  kMul = 0x02,
  kMadd = 0x03,
  kMsub = 0x04,
  kNmsub = 0x05,
  kNmadd = 0x06,
  kDiv = 0x07,
  kSqrt = 0x08,
  kSgnj = 0x09,
  kSgnjn = 0x0A,
  kSgnjx = 0x0B,
  kMin = 0x0C,
  kMax = 0x0D,
  kEq = 0x0E,
  kLt = 0x0F,
  kLe = 0x10,
  kClass = 0x11,
  kCvtWS = 0x12,
  kCvtWuS = 0x13,
  kCvtSW = 0x14,
  kCvtSWu = 0x15,
  kMvXW = 0x16,
  kMvWX = 0x17
};

// Rounding modes of od_fpu_rm_e
enum Rm : int { kRne = 0, kRtz = 1, kRdn = 2, kRup = 3, kRmm = 4 };

// fflags bits
const uint32_t kNv = 0x10;
const uint32_t kDz = 0x08;
const uint32_t kOf = 0x04;
const uint32_t kUf = 0x02;
const uint32_t kNx = 0x01;

const uint32_t kCanonNan = 0x7FC00000u;
const uint32_t kSignBit = 0x80000000u;

struct Res {
  uint32_t bits;
  uint32_t flags;
};

float to_f(uint32_t u) {
  float f;
  std::memcpy(&f, &u, sizeof f);
  return f;
}

uint32_t to_u(float f) {
  uint32_t u;
  std::memcpy(&u, &f, sizeof u);
  return u;
}

bool is_nan(uint32_t u) { return (u & 0x7F800000u) == 0x7F800000u && (u & 0x007FFFFFu) != 0; }
bool is_snan(uint32_t u) { return is_nan(u) && (u & 0x00400000u) == 0; }
bool is_inf(uint32_t u) { return (u & 0x7FFFFFFFu) == 0x7F800000u; }
bool is_zero(uint32_t u) { return (u & 0x7FFFFFFFu) == 0; }
bool is_sub(uint32_t u) { return (u & 0x7F800000u) == 0 && (u & 0x007FFFFFu) != 0; }
bool sign_of(uint32_t u) { return (u & kSignBit) != 0; }

Res make(uint32_t bits, uint32_t flags) { return Res{bits, flags}; }

int host_mode(int rm) {
  switch (rm) {
    case kRtz:
      return FE_TOWARDZERO;
    case kRdn:
      return FE_DOWNWARD;
    case kRup:
      return FE_UPWARD;
    default:
      return FE_TONEAREST;
  }
}

uint32_t host_flags() {
  int ex = std::fetestexcept(FE_ALL_EXCEPT);
  uint32_t f = 0;
  if (ex & FE_INVALID) f |= kNv;
  if (ex & FE_DIVBYZERO) f |= kDz;
  if (ex & FE_OVERFLOW) f |= kOf;
  if (ex & FE_UNDERFLOW) f |= kUf;
  if (ex & FE_INEXACT) f |= kNx;
  return f;
}

// One host operation in one host rounding mode. The operands are read through volatile copies
// after the mode is set and the result is stored through a volatile before the flags are read,
// so that the compiler can neither fold nor move the operation across the fenv calls (the file
// is also compiled with -frounding-math).
enum HostOp { kHAdd, kHMul, kHFma, kHDiv, kHSqrt, kHFromInt, kHFromUint };

__attribute__((noinline)) Res host(HostOp hop, int mode, uint32_t a, uint32_t b, uint32_t c) {
  volatile float va = to_f(a);
  volatile float vb = to_f(b);
  volatile float vc = to_f(c);
  volatile int32_t vi = static_cast<int32_t>(a);
  volatile uint32_t vu = a;
  volatile float r = 0.0f;
  std::fesetround(mode);
  std::feclearexcept(FE_ALL_EXCEPT);
  switch (hop) {
    case kHAdd:
      r = va + vb;
      break;
    case kHMul:
      r = va * vb;
      break;
    case kHFma:
      r = std::fma(static_cast<float>(va), static_cast<float>(vb), static_cast<float>(vc));
      break;
    case kHDiv:
      r = va / vb;
      break;
    case kHSqrt:
      r = std::sqrt(static_cast<float>(va));
      break;
    case kHFromInt:
      r = static_cast<float>(static_cast<int32_t>(vi));
      break;
    case kHFromUint:
      r = static_cast<float>(static_cast<uint32_t>(vu));
      break;
  }
  float out = r;
  uint32_t fl = host_flags();
  std::fesetround(FE_TONEAREST);
  std::feclearexcept(FE_ALL_EXCEPT);
  return make(to_u(out), fl);
}

// The value halfway between a rounded-toward-zero result t (finite) and its neighbour away
// from zero, in binary64 (exact: it has at most 26 significant bits). The neighbour of the
// largest finite value is 2^128 (unbounded exponent).
double midpoint_away(uint32_t t) {
  uint32_t mag = t & 0x7FFFFFFFu;
  double lo = static_cast<double>(to_f(mag));
  double hi = (mag == 0x7F7FFFFFu) ? std::ldexp(1.0, 128) : static_cast<double>(to_f(mag + 1));
  double mid = (lo + hi) * 0.5;
  return sign_of(t) ? -mid : mid;
}

// Error-free sum in binary64 (round to nearest): s + e == x + y exactly
__attribute__((noinline)) void two_sum(double x, double y, double &s, double &e) {
  volatile double vs = x + y;
  volatile double vbb = vs - x;
  volatile double va = vs - vbb;
  e = (x - va) + (y - vbb);
  s = vs;
}

// Exact test "the exact result equals m" for each host operation
bool exact_equals(HostOp hop, uint32_t a, uint32_t b, uint32_t c, double m) {
  double da = to_f(a);
  double db = to_f(b);
  double dc = to_f(c);
  double s;
  double e;
  switch (hop) {
    case kHAdd:
      two_sum(da, db, s, e);
      return s == m && e == 0.0;
    case kHMul:
      return da * db == m;  // 48-bit product: exact in binary64
    case kHFma:
      two_sum(da * db, dc, s, e);
      return s == m && e == 0.0;
    case kHDiv:
      return m * db == da;  // at most 26 x 24 bits: exact
    case kHSqrt:
      return m * m == da;
    case kHFromInt:
      return static_cast<double>(static_cast<int32_t>(a)) == m;
    case kHFromUint:
      return static_cast<double>(a) == m;
  }
  return false;
}

// One rounded operation in any of the five modes
Res rounded(HostOp hop, int rm, uint32_t a, uint32_t b, uint32_t c) {
  if (rm != kRmm) return host(hop, host_mode(rm), a, b, c);
  Res ne = host(hop, FE_TONEAREST, a, b, c);
  if ((ne.flags & kNx) == 0) return ne;
  Res tz = host(hop, FE_TOWARDZERO, a, b, c);
  double mid = midpoint_away(tz.bits);
  if (!exact_equals(hop, a, b, c, mid)) return ne;
  return host(hop, sign_of(tz.bits) ? FE_DOWNWARD : FE_UPWARD, a, b, c);
}

uint32_t inf_of(bool s) { return s ? 0xFF800000u : 0x7F800000u; }
uint32_t zero_of(bool s) { return s ? kSignBit : 0u; }

Res op_add(int rm, uint32_t a, uint32_t b) {
  if (is_nan(a) || is_nan(b)) return make(kCanonNan, (is_snan(a) || is_snan(b)) ? kNv : 0);
  if (is_inf(a) && is_inf(b) && sign_of(a) != sign_of(b)) return make(kCanonNan, kNv);
  if (is_inf(a)) return make(a, 0);
  if (is_inf(b)) return make(b, 0);
  return rounded(kHAdd, rm, a, b, 0);
}

Res op_mul(int rm, uint32_t a, uint32_t b) {
  bool s = sign_of(a) != sign_of(b);
  if (is_nan(a) || is_nan(b)) return make(kCanonNan, (is_snan(a) || is_snan(b)) ? kNv : 0);
  if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) return make(kCanonNan, kNv);
  if (is_inf(a) || is_inf(b)) return make(inf_of(s), 0);
  return rounded(kHMul, rm, a, b, 0);
}

// a*b + c with the signs already applied (FMSUB, FNMSUB, FNMADD negate c, a or both)
Res op_fma(int rm, uint32_t a, uint32_t b, uint32_t c) {
  bool any_snan = is_snan(a) || is_snan(b) || is_snan(c);
  bool zero_inf = (is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b));
  if (is_nan(a) || is_nan(b) || is_nan(c) || zero_inf) {
    return make(kCanonNan, (any_snan || zero_inf) ? kNv : 0);
  }
  bool ps = sign_of(a) != sign_of(b);
  bool prod_inf = is_inf(a) || is_inf(b);
  if (prod_inf && is_inf(c) && ps != sign_of(c)) return make(kCanonNan, kNv);
  if (prod_inf) return make(inf_of(ps), 0);
  if (is_inf(c)) return make(c, 0);
  return rounded(kHFma, rm, a, b, c);
}

Res op_div(int rm, uint32_t a, uint32_t b) {
  bool s = sign_of(a) != sign_of(b);
  if (is_nan(a) || is_nan(b)) return make(kCanonNan, (is_snan(a) || is_snan(b)) ? kNv : 0);
  if (is_zero(a) && is_zero(b)) return make(kCanonNan, kNv);
  if (is_inf(a) && is_inf(b)) return make(kCanonNan, kNv);
  if (is_inf(a)) return make(inf_of(s), 0);
  if (is_inf(b)) return make(zero_of(s), 0);
  if (is_zero(a)) return make(zero_of(s), 0);
  if (is_zero(b)) return make(inf_of(s), kDz);
  return rounded(kHDiv, rm, a, b, 0);
}

Res op_sqrt(int rm, uint32_t a) {
  if (is_nan(a)) return make(kCanonNan, is_snan(a) ? kNv : 0);
  if (is_zero(a)) return make(a, 0);
  if (sign_of(a)) return make(kCanonNan, kNv);
  if (is_inf(a)) return make(a, 0);
  return rounded(kHSqrt, rm, a, 0, 0);
}

// -0 < +0 for FMIN/FMAX only
bool less_signed_zero(uint32_t a, uint32_t b) {
  if (is_zero(a) && is_zero(b)) return sign_of(a) && !sign_of(b);
  return to_f(a) < to_f(b);
}

Res op_minmax(bool is_max, uint32_t a, uint32_t b) {
  uint32_t fl = (is_snan(a) || is_snan(b)) ? kNv : 0;
  if (is_nan(a) && is_nan(b)) return make(kCanonNan, fl);
  if (is_nan(a)) return make(b, fl);
  if (is_nan(b)) return make(a, fl);
  bool a_lt_b = less_signed_zero(a, b);
  if (is_max) return make(a_lt_b ? b : a, fl);
  return make(a_lt_b ? a : b, fl);
}

Res op_cmp(int op, uint32_t a, uint32_t b) {
  bool nan = is_nan(a) || is_nan(b);
  if (op == kEq) {
    uint32_t fl = (is_snan(a) || is_snan(b)) ? kNv : 0;
    return make((!nan && to_f(a) == to_f(b)) ? 1u : 0u, fl);
  }
  if (nan) return make(0u, kNv);
  if (op == kLt) return make(to_f(a) < to_f(b) ? 1u : 0u, 0);
  return make(to_f(a) <= to_f(b) ? 1u : 0u, 0);
}

uint32_t classify(uint32_t a) {
  bool s = sign_of(a);
  if (is_inf(a)) return s ? (1u << 0) : (1u << 7);
  if (is_nan(a)) return is_snan(a) ? (1u << 8) : (1u << 9);
  if (is_zero(a)) return s ? (1u << 3) : (1u << 4);
  if (is_sub(a)) return s ? (1u << 2) : (1u << 5);
  return s ? (1u << 1) : (1u << 6);
}

// a rounded to an integer (binary64, exact) by rm, with the host's nearbyint
__attribute__((noinline)) double round_int(int rm, double x) {
  volatile double vx = x;
  int mode = host_mode(rm == kRmm ? kRne : rm);
  std::fesetround(mode);
  volatile double r = std::nearbyint(static_cast<double>(vx));
  std::fesetround(FE_TOWARDZERO);
  volatile double t = std::nearbyint(static_cast<double>(vx));
  std::fesetround(FE_TONEAREST);
  double rr = r;
  if (rm == kRmm) {
    double frac = vx - t;  // exact: the fraction of a binary32 value
    if (frac == 0.5) rr = t + 1.0;
    if (frac == -0.5) rr = t - 1.0;
  }
  std::feclearexcept(FE_ALL_EXCEPT);
  return rr;
}

Res op_cvt_to_int(bool is_unsigned, int rm, uint32_t a) {
  const uint32_t pos_sat = is_unsigned ? 0xFFFFFFFFu : 0x7FFFFFFFu;
  const uint32_t neg_sat = is_unsigned ? 0x00000000u : 0x80000000u;
  const double lo = is_unsigned ? 0.0 : -2147483648.0;
  const double hi = is_unsigned ? 4294967295.0 : 2147483647.0;
  if (is_nan(a)) return make(pos_sat, kNv);
  if (is_inf(a)) return make(sign_of(a) ? neg_sat : pos_sat, kNv);
  double x = to_f(a);
  double r = round_int(rm, x);
  if (r > hi) return make(pos_sat, kNv);
  if (r < lo) return make(neg_sat, kNv);
  uint32_t v = is_unsigned ? static_cast<uint32_t>(r)
                           : static_cast<uint32_t>(static_cast<int32_t>(r));
  return make(v, (r != x) ? kNx : 0);
}

}  // namespace

extern "C" {

// Result and flags of one operation; b and c are ignored by the operations that do not read
// them. Flags: {NV, DZ, OF, UF, NX} in bits [4:0].
void od_fpu_ref_calc(int op, int rm, unsigned int a, unsigned int b, unsigned int c,
                     unsigned int *res, unsigned int *flags) {
  Res r = make(0, 0);
  switch (op) {
    case kAdd:
      r = op_add(rm, a, b);
      break;
    case kSub:
      r = op_add(rm, a, b ^ kSignBit);
      break;
    case kMul:
      r = op_mul(rm, a, b);
      break;
    case kMadd:
      r = op_fma(rm, a, b, c);
      break;
    case kMsub:
      r = op_fma(rm, a, b, c ^ kSignBit);
      break;
    case kNmsub:
      r = op_fma(rm, a ^ kSignBit, b, c);
      break;
    case kNmadd:
      r = op_fma(rm, a ^ kSignBit, b, c ^ kSignBit);
      break;
    case kDiv:
      r = op_div(rm, a, b);
      break;
    case kSqrt:
      r = op_sqrt(rm, a);
      break;
    case kSgnj:
      r = make((a & ~kSignBit) | (b & kSignBit), 0);
      break;
    case kSgnjn:
      r = make((a & ~kSignBit) | (~b & kSignBit), 0);
      break;
    case kSgnjx:
      r = make(a ^ (b & kSignBit), 0);
      break;
    case kMin:
      r = op_minmax(false, a, b);
      break;
    case kMax:
      r = op_minmax(true, a, b);
      break;
    case kEq:
    case kLt:
    case kLe:
      r = op_cmp(op, a, b);
      break;
    case kClass:
      r = make(classify(a), 0);
      break;
    case kCvtWS:
      r = op_cvt_to_int(false, rm, a);
      break;
    case kCvtWuS:
      r = op_cvt_to_int(true, rm, a);
      break;
    case kCvtSW:
      r = rounded(kHFromInt, rm, a, 0, 0);
      break;
    case kCvtSWu:
      r = rounded(kHFromUint, rm, a, 0, 0);
      break;
    case kMvXW:
    case kMvWX:
      r = make(a, 0);
      break;
    default:
      r = make(0xDEADBEEFu, 0x1Fu);  // never a legal answer
      break;
  }
  // An arithmetic NaN is always the canonical one (the special cases above already give it)
  if (op <= kSqrt && is_nan(r.bits)) r.bits = kCanonNan;
  *res = r.bits;
  *flags = r.flags;
}

// 0 when the host arithmetic can serve as the reference: no flush-to-zero or denormals-are-zero
// mode, rounding-mode control working, subnormal arithmetic and after-rounding tininess
// (checked on values worked out by hand). A nonzero value names the first failed check.
int od_fpu_ref_host_check() {
#if defined(__x86_64__) || defined(__i386__)
  unsigned int csr = _mm_getcsr();
  if (csr & 0x0040u) return 1;  // DAZ
  if (csr & 0x8000u) return 2;  // FTZ
#endif
  Res r;
  // 1 + 2^-24 is a tie: RNE 1.0, RUP 1 + 2^-23
  r = host(kHAdd, FE_TONEAREST, 0x3F800000u, 0x33800000u, 0);
  if (r.bits != 0x3F800000u || r.flags != kNx) return 3;
  r = host(kHAdd, FE_UPWARD, 0x3F800000u, 0x33800000u, 0);
  if (r.bits != 0x3F800001u || r.flags != kNx) return 4;
  // 2^-126 * 2^-5 = 2^-131, an exact subnormal: no flag
  r = host(kHMul, FE_TONEAREST, 0x00800000u, 0x3D000000u, 0);
  if (r.bits != 0x00040000u || r.flags != 0) return 5;
  // (1 + 2^-23) * 2^-126 (1 - 2^-23) = 2^-126 (1 - 2^-46): rounds to 2^-126 at 24 bits with an
  // unbounded exponent, so it is not tiny after rounding: NX without UF (before-rounding
  // detection would set UF)
  r = host(kHMul, FE_TONEAREST, 0x3F800001u, 0x007FFFFFu, 0);
  if (r.bits != 0x00800000u || r.flags != kNx) return 6;
  std::fesetround(FE_TONEAREST);
  return 0;
}

}  // extern "C"
