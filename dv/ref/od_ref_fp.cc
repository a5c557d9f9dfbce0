// F extension part of the model: the single-precision arithmetic of namespace fp (integer
// arithmetic only: operands are unpacked, the exact result or an exact significand with a sticky
// bit is formed in wide integers, then rounded once by round_pack) and the F instructions:
// FLW/FSW (and through RVC expansion C.FLW, C.FSW, C.FLWSP, C.FSWSP), OP-FP and the fused
// multiply-add opcodes. Without the FPU every F encoding is illegal.
//
// Rules of the F extension modelled here: canonical NaN results, sNaN operands raise NV,
// subnormal operands and results without flush to zero, tininess detected after rounding, UF
// only with an inexact tiny result, FMIN/FMAX as minimumNumber/maximumNumber (-0 < +0), FEQ
// quiet and FLT/FLE signaling, inf x 0 in a fused operation raises NV also with a quiet NaN
// addend, float-to-integer conversions saturate with NV (and no NX).
#include <utility>

#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

namespace fp {

namespace {

__extension__ typedef unsigned __int128 u128;

constexpr uint32_t kSign = 0x80000000u;
constexpr uint32_t kMag = 0x7FFFFFFFu;
constexpr uint32_t kInf = 0x7F800000u;
constexpr uint32_t kQuiet = 0x00400000u;
constexpr uint32_t kMaxFinite = 0x7F7FFFFFu;
constexpr uint32_t kHidden = 0x00800000u;  // the implicit leading significand bit
constexpr uint32_t kFracMask = 0x007FFFFFu;
constexpr int kEmin = -126;                 // exponent of the smallest normal
constexpr int kEmax = 127;
constexpr int kLsbSub = -149;               // weight of the subnormal LSB

bool is_nan(uint32_t x) { return (x & kMag) > kInf; }
bool is_snan(uint32_t x) { return is_nan(x) && (x & kQuiet) == 0; }
bool is_inf(uint32_t x) { return (x & kMag) == kInf; }
bool is_zero(uint32_t x) { return (x & kMag) == 0; }
bool sign_of(uint32_t x) { return (x & kSign) != 0; }
uint32_t signed_zero(bool neg) { return neg ? kSign : 0u; }

unsigned clz64(uint64_t v) { return static_cast<unsigned>(__builtin_clzll(v)); }  // v != 0

unsigned clz128(u128 v) {  // v != 0
  const uint64_t hi = static_cast<uint64_t>(v >> 64);
  return hi != 0 ? clz64(hi) : 64u + clz64(static_cast<uint64_t>(v));
}

// A finite nonzero operand as sig * 2^exp with sig in [2^23, 2^24) (subnormals normalized).
struct Unpacked {
  uint32_t sig;
  int exp;  // weight of the significand LSB
};

Unpacked unpack(uint32_t x) {
  const uint32_t e = bits(x, 30, 23);
  const uint32_t f = x & kFracMask;
  if (e != 0) return {kHidden | f, static_cast<int>(e) - 150};
  const unsigned sh = clz64(f) - 40u;  // moves the leading one to bit 23
  return {f << sh, kLsbSub - static_cast<int>(sh)};
}

// Rounding increment for the kept magnitude with its LSB, round bit and sticky bit.
bool round_up(unsigned rm, bool neg, bool lsb, bool rnd, bool sticky) {
  switch (rm) {
    case RM_RNE: return rnd && (sticky || lsb);
    case RM_RTZ: return false;
    case RM_RDN: return neg && (rnd || sticky);
    case RM_RUP: return !neg && (rnd || sticky);
    default: return rnd;  // RM_RMM
  }
}

// Splits sig at bit position `shift` (kept = sig >> shift) into the kept part, the round bit
// (bit shift - 1) and the sticky bit (everything below, or'ed with sticky_in). shift >= 1.
struct Split {
  uint64_t kept;
  bool rnd;
  bool sticky;
};

Split split(uint64_t sig, unsigned shift, bool sticky_in) {
  if (shift > 64) return {0, false, sig != 0 || sticky_in};
  if (shift == 64) return {0, (sig >> 63) != 0, (sig << 1) != 0 || sticky_in};
  const uint64_t below = sig & ((1ull << (shift - 1)) - 1u);
  return {sig >> shift, ((sig >> (shift - 1)) & 1u) != 0, below != 0 || sticky_in};
}

// Rounds the nonzero value (sig + sticky) * 2^exp to single precision with the sign neg:
// `sticky` says that the exact value lies strictly above sig * 2^exp by less than 2^exp.
// Overflow follows the rounding direction (inf or the largest finite value), tininess is detected
// after rounding (on the value rounded to 24 bits with an unbounded exponent), and UF is raised
// for a tiny result that is also inexact.
uint32_t round_pack(bool neg, int exp, uint64_t sig, bool sticky, unsigned rm, uint8_t& fl) {
  const unsigned lz = clz64(sig);
  sig <<= lz;
  const int e_top = exp + 63 - static_cast<int>(lz);  // weight of the leading one (bit 63)
  const uint32_t s = neg ? kSign : 0u;
  if (e_top >= kEmin) {
    const Split p = split(sig, 40, sticky);  // 24 kept bits
    uint64_t kept = p.kept;
    int e = e_top;
    if (round_up(rm, neg, (kept & 1u) != 0, p.rnd, p.sticky)) {
      ++kept;
      if ((kept >> 24) != 0) {
        kept >>= 1;
        ++e;
      }
    }
    if (e > kEmax) {
      fl |= FLAG_OF | FLAG_NX;
      const bool to_inf = rm == RM_RNE || rm == RM_RMM || (rm == RM_RUP && !neg) ||
                          (rm == RM_RDN && neg);
      return s | (to_inf ? kInf : kMaxFinite);
    }
    if (p.rnd || p.sticky) fl |= FLAG_NX;
    return s | (static_cast<uint32_t>(e + 127) << 23) | (static_cast<uint32_t>(kept) & kFracMask);
  }
  // Below the normal range before rounding. Only a value whose leading one has weight 2^-127
  // can round (at 24-bit precision) up to 2^-126, which is then not tiny.
  bool tiny = true;
  if (e_top == kEmin - 1) {
    const Split p = split(sig, 40, sticky);
    if (round_up(rm, neg, (p.kept & 1u) != 0, p.rnd, p.sticky) && p.kept == 0xFFFFFFu) {
      tiny = false;
    }
  }
  // Subnormal rounding: LSB weight 2^-149. A carry into bit 23 gives the smallest normal,
  // whose encoding is the same integer.
  const Split p = split(sig, static_cast<unsigned>(40 + (kEmin - e_top)), sticky);
  uint64_t kept = p.kept;
  if (round_up(rm, neg, (kept & 1u) != 0, p.rnd, p.sticky)) ++kept;
  if (p.rnd || p.sticky) {
    fl |= FLAG_NX;
    if (tiny) fl |= FLAG_UF;
  }
  return s | static_cast<uint32_t>(kept);
}

// NaN result of an operation with a NaN operand: canonical; NV for a signaling operand.
uint32_t nan_result(uint32_t a, uint32_t b, uint32_t c, uint8_t& fl) {
  if (is_snan(a) || is_snan(b) || is_snan(c)) fl |= FLAG_NV;
  return kCanonicalNaN;
}

uint32_t invalid(uint8_t& fl) {
  fl |= FLAG_NV;
  return kCanonicalNaN;
}

// Shifts right by d, or'ing the bits shifted out into the LSB.
uint64_t shr_jam64(uint64_t v, unsigned d) {
  if (d == 0) return v;
  if (d >= 64) return v != 0 ? 1u : 0u;
  return (v >> d) | ((v << (64 - d)) != 0 ? 1u : 0u);
}

u128 shr_jam128(u128 v, unsigned d) {
  if (d == 0) return v;
  if (d >= 128) return v != 0 ? 1u : 0u;
  return (v >> d) | ((v << (128 - d)) != 0 ? 1u : 0u);
}

// Sum of two signed magnitudes aligned to the same LSB weight in a wide integer. The operand
// that was shifted right for the alignment may be jammed (its shifted-out bits or'ed into the
// LSB); that only happens when the operands are so far apart that at most one leading bit can
// cancel, so the jammed bit stays below the round bit and the rounding is that of the exact
// sum. Returns false for an exact zero sum.
template <typename W>
bool add_mag(bool nx, W mx, bool ny, W my, bool& neg, W& sum) {
  if (nx == ny) {
    neg = nx;
    sum = mx + my;
    return true;
  }
  if (mx == my) return false;
  neg = (mx > my) ? nx : ny;
  sum = (mx > my) ? mx - my : my - mx;
  return true;
}

uint32_t op_add(uint32_t a, uint32_t b, unsigned rm, uint8_t& fl) {
  if (is_nan(a) || is_nan(b)) return nan_result(a, b, 0, fl);
  if (is_inf(a)) {
    if (is_inf(b) && sign_of(a) != sign_of(b)) return invalid(fl);
    return a;
  }
  if (is_inf(b)) return b;
  if (is_zero(a) && is_zero(b)) {
    // Exact zero sum: +0 unless both are -0, or -0 when rounding down.
    return (sign_of(a) == sign_of(b)) ? a : signed_zero(rm == RM_RDN);
  }
  if (is_zero(a)) return b;  // exact
  if (is_zero(b)) return a;
  Unpacked x = unpack(a);
  Unpacked y = unpack(b);
  bool nx = sign_of(a);
  bool ny = sign_of(b);
  if (x.exp < y.exp) {
    std::swap(x, y);
    std::swap(nx, ny);
  }
  // 38 guard bits below the larger operand's LSB; bit 63 stays free for the carry.
  const uint64_t mx = static_cast<uint64_t>(x.sig) << 38;
  const uint64_t my = shr_jam64(static_cast<uint64_t>(y.sig) << 38,
                                static_cast<unsigned>(x.exp - y.exp));
  bool neg = false;
  uint64_t sum = 0;
  if (!add_mag<uint64_t>(nx, mx, ny, my, neg, sum)) return signed_zero(rm == RM_RDN);
  return round_pack(neg, x.exp - 38, sum, false, rm, fl);
}

uint32_t op_mul(uint32_t a, uint32_t b, unsigned rm, uint8_t& fl) {
  const bool neg = sign_of(a) != sign_of(b);
  if (is_nan(a) || is_nan(b)) return nan_result(a, b, 0, fl);
  if (is_inf(a) || is_inf(b)) {
    if (is_zero(a) || is_zero(b)) return invalid(fl);
    return (neg ? kSign : 0u) | kInf;
  }
  if (is_zero(a) || is_zero(b)) return signed_zero(neg);
  const Unpacked x = unpack(a);
  const Unpacked y = unpack(b);
  const uint64_t p = static_cast<uint64_t>(x.sig) * y.sig;  // exact, 47 or 48 bits
  return round_pack(neg, x.exp + y.exp, p, false, rm, fl);
}

// (a * b) negated by neg_prod, plus c negated by neg_add, rounded once.
uint32_t op_fma(uint32_t a, uint32_t b, uint32_t c, bool neg_prod, bool neg_add, unsigned rm,
                uint8_t& fl) {
  const bool inf_times_zero = (is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b));
  if (inf_times_zero) {
    // NV even with a quiet NaN addend (the F extension requires it).
    return invalid(fl);
  }
  if (is_nan(a) || is_nan(b) || is_nan(c)) return nan_result(a, b, c, fl);
  const bool np = (sign_of(a) != sign_of(b)) != neg_prod;
  const bool nc = sign_of(c) != neg_add;
  if (is_inf(a) || is_inf(b)) {
    if (is_inf(c) && nc != np) return invalid(fl);
    return (np ? kSign : 0u) | kInf;
  }
  if (is_inf(c)) return (nc ? kSign : 0u) | kInf;
  const bool prod_zero = is_zero(a) || is_zero(b);
  if (prod_zero && is_zero(c)) return (np == nc) ? signed_zero(np) : signed_zero(rm == RM_RDN);
  if (prod_zero) return (c & kMag) | (nc ? kSign : 0u);  // exact
  const Unpacked x = unpack(a);
  const Unpacked y = unpack(b);
  const uint64_t p = static_cast<uint64_t>(x.sig) * y.sig;
  const int ep = x.exp + y.exp;
  if (is_zero(c)) return round_pack(np, ep, p, false, rm, fl);  // nonzero exact result
  const Unpacked z = unpack(c);
  // Both in a 128-bit frame with the leading one at bit 124 or 125: product << 78 (47/48
  // bits), addend << 102 (24 bits). The operand of the smaller frame exponent is aligned.
  u128 mp = static_cast<u128>(p) << 78;
  u128 mc = static_cast<u128>(z.sig) << 102;
  const int fp_exp = ep - 78;
  const int fc_exp = z.exp - 102;
  int f_exp;
  if (fp_exp >= fc_exp) {
    mc = shr_jam128(mc, static_cast<unsigned>(fp_exp - fc_exp));
    f_exp = fp_exp;
  } else {
    mp = shr_jam128(mp, static_cast<unsigned>(fc_exp - fp_exp));
    f_exp = fc_exp;
  }
  bool neg = false;
  u128 sum = 0;
  if (!add_mag<u128>(np, mp, nc, mc, neg, sum)) return signed_zero(rm == RM_RDN);
  const unsigned lz = clz128(sum);
  sum <<= lz;
  const uint64_t top = static_cast<uint64_t>(sum >> 64);
  const bool sticky = static_cast<uint64_t>(sum) != 0;
  return round_pack(neg, f_exp - static_cast<int>(lz) + 64, top, sticky, rm, fl);
}

uint32_t op_div(uint32_t a, uint32_t b, unsigned rm, uint8_t& fl) {
  const bool neg = sign_of(a) != sign_of(b);
  if (is_nan(a) || is_nan(b)) return nan_result(a, b, 0, fl);
  if (is_inf(a)) {
    if (is_inf(b)) return invalid(fl);
    return (neg ? kSign : 0u) | kInf;
  }
  if (is_inf(b)) return signed_zero(neg);
  if (is_zero(b)) {
    if (is_zero(a)) return invalid(fl);
    fl |= FLAG_DZ;
    return (neg ? kSign : 0u) | kInf;
  }
  if (is_zero(a)) return signed_zero(neg);
  const Unpacked x = unpack(a);
  const Unpacked y = unpack(b);
  // 40 or 41 quotient bits; the remainder gives the sticky bit.
  const uint64_t n = static_cast<uint64_t>(x.sig) << 40;
  const uint64_t q = n / y.sig;
  const bool rem = (n % y.sig) != 0;
  return round_pack(neg, x.exp - y.exp - 40, q, rem, rm, fl);
}

// Integer square root: floor(sqrt(n)), and whether n is not a perfect square.
uint64_t isqrt(uint64_t n, bool& inexact) {
  uint64_t root = 0;
  uint64_t bit = 1ull << 62;
  while (bit > n) bit >>= 2;
  while (bit != 0) {
    if (n >= root + bit) {
      n -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  inexact = n != 0;
  return root;
}

uint32_t op_sqrt(uint32_t a, unsigned rm, uint8_t& fl) {
  if (is_nan(a)) return nan_result(a, 0, 0, fl);
  if (is_zero(a)) return a;  // sqrt(-0) = -0
  if (sign_of(a)) return invalid(fl);
  if (is_inf(a)) return a;
  const Unpacked x = unpack(a);
  // sig * 2^exp = (sig << sh) * 2^(exp - sh) with exp - sh even; sig << sh < 2^63, and the
  // root has at least 31 bits.
  const unsigned sh = ((x.exp & 1) != 0) ? 39u : 38u;
  bool inexact = false;
  const uint64_t r = isqrt(static_cast<uint64_t>(x.sig) << sh, inexact);
  return round_pack(false, (x.exp - static_cast<int>(sh)) / 2, r, inexact, rm, fl);
}

uint32_t sgnj(uint32_t a, uint32_t b, Op op) {
  uint32_t s = b & kSign;
  if (op == OP_SGNJN) s ^= kSign;
  if (op == OP_SGNJX) s = (a ^ b) & kSign;
  return (a & kMag) | s;
}

// a < b on non-NaN values with -0 ordered below +0.
bool less_signed_zero(uint32_t a, uint32_t b) {
  if (sign_of(a) != sign_of(b)) return sign_of(a);
  return sign_of(a) ? (a > b) : (a < b);
}

uint32_t minmax(uint32_t a, uint32_t b, bool is_max, uint8_t& fl) {
  if (is_snan(a) || is_snan(b)) fl |= FLAG_NV;
  if (is_nan(a) && is_nan(b)) return kCanonicalNaN;
  if (is_nan(a)) return b;
  if (is_nan(b)) return a;
  const bool lt = less_signed_zero(a, b);
  return (lt != is_max) ? a : b;
}

uint32_t compare(uint32_t a, uint32_t b, Op op, uint8_t& fl) {
  if (is_nan(a) || is_nan(b)) {
    // FEQ is quiet (NV for a signaling NaN only); FLT and FLE signal on any NaN.
    if (op != OP_EQ || is_snan(a) || is_snan(b)) fl |= FLAG_NV;
    return 0;
  }
  const bool eq = (a == b) || (is_zero(a) && is_zero(b));
  const bool lt = !eq && less_signed_zero(a, b);
  switch (op) {
    case OP_EQ: return eq ? 1u : 0u;
    case OP_LT: return lt ? 1u : 0u;
    default: return (lt || eq) ? 1u : 0u;
  }
}

uint32_t classify(uint32_t a) {
  const bool neg = sign_of(a);
  const uint32_t e = bits(a, 30, 23);
  if (is_nan(a)) return is_snan(a) ? (1u << 8) : (1u << 9);
  if (is_inf(a)) return neg ? (1u << 0) : (1u << 7);
  if (is_zero(a)) return neg ? (1u << 3) : (1u << 4);
  if (e == 0) return neg ? (1u << 2) : (1u << 5);
  return neg ? (1u << 1) : (1u << 6);
}

// Float to integer: rounds to an integer per rm, then saturates. An out-of-range rounded value,
// inf or NaN raises NV (and not NX): NaN and +inf give the maximum, -inf the minimum.
uint32_t cvt_to_int(uint32_t a, bool is_signed, unsigned rm, uint8_t& fl) {
  const uint32_t max_v = is_signed ? 0x7FFFFFFFu : 0xFFFFFFFFu;
  const uint32_t min_v = is_signed ? 0x80000000u : 0u;
  if (is_nan(a)) {
    fl |= FLAG_NV;
    return max_v;
  }
  const bool neg = sign_of(a);
  if (is_inf(a)) {
    fl |= FLAG_NV;
    return neg ? min_v : max_v;
  }
  if (is_zero(a)) return 0;
  const Unpacked x = unpack(a);
  uint64_t mag;
  bool inexact = false;
  if (x.exp >= 0) {
    if (x.exp > 32) {
      fl |= FLAG_NV;  // at least 2^55
      return neg ? min_v : max_v;
    }
    mag = static_cast<uint64_t>(x.sig) << x.exp;
  } else {
    const Split p = split(x.sig, static_cast<unsigned>(-x.exp), false);
    mag = p.kept;
    if (round_up(rm, neg, (mag & 1u) != 0, p.rnd, p.sticky)) ++mag;
    inexact = p.rnd || p.sticky;
  }
  bool in_range;
  if (is_signed) {
    in_range = neg ? (mag <= 0x80000000ull) : (mag <= 0x7FFFFFFFull);
  } else {
    in_range = neg ? (mag == 0) : (mag <= 0xFFFFFFFFull);
  }
  if (!in_range) {
    fl |= FLAG_NV;
    return neg ? min_v : max_v;
  }
  if (inexact) fl |= FLAG_NX;
  const uint32_t m32 = static_cast<uint32_t>(mag);
  return neg ? (0u - m32) : m32;
}

uint32_t cvt_from_int(uint32_t v, bool is_signed, unsigned rm, uint8_t& fl) {
  if (v == 0) return 0;  // +0
  const bool neg = is_signed && (v & kSign) != 0;
  const uint64_t mag = neg ? (0x100000000ull - v) : v;
  return round_pack(neg, 0, mag, false, rm, fl);
}

// ---- BF16 (doc/isa.rst, BF16 operations) ----------------------------------------------------
// Computed apart from the single-precision operations above: every finite term is added
// exactly into one wide two's-complement fixed-point integer, and the exact sum is rounded
// once by a rounding of its own (round_wide) to p significand bits. No term is aligned with a
// sticky bit, so there is no argument about jammed bits to make: the sum is exact.
//
// Frame: 640 bits, LSB weight 2^-320. The smallest term is the product of two BF16
// subnormals, 1 * 2^-133 * 1 * 2^-133 = 2^-266 (bit 54); the largest a product of two
// maximal BF16 values, below 2^256 (bit 576), a single below 2^128; the sum of three terms
// stays below 2^258 (bit 578). Every bit of every term lies inside the frame.
class Wide {
 public:
  static constexpr int kWords = 20;
  static constexpr int kLsb = -320;  // weight of bit 0

  // Adds (or subtracts, neg) mag * 2^exp; mag < 2^32.
  void add(uint32_t mag, int exp, bool neg) {
    uint32_t t[kWords] = {};
    const int pos = exp - kLsb;
    const uint64_t m = static_cast<uint64_t>(mag) << (pos % 32);
    t[pos / 32] = static_cast<uint32_t>(m);
    if (pos / 32 + 1 < kWords) t[pos / 32 + 1] = static_cast<uint32_t>(m >> 32);
    uint64_t carry = neg ? 1u : 0u;
    for (int k = 0; k < kWords; ++k) {
      const uint64_t s = static_cast<uint64_t>(w_[k]) + (neg ? ~t[k] : t[k]) + carry;
      w_[k] = static_cast<uint32_t>(s);
      carry = s >> 32;
    }
  }
  bool negative() const { return (w_[kWords - 1] >> 31) != 0; }
  void negate() {
    uint64_t carry = 1;
    for (int k = 0; k < kWords; ++k) {
      const uint64_t s = static_cast<uint64_t>(~w_[k]) + carry;
      w_[k] = static_cast<uint32_t>(s);
      carry = s >> 32;
    }
  }
  // Index of the highest set bit, -1 for zero.
  int top() const {
    for (int k = kWords - 1; k >= 0; --k) {
      if (w_[k] != 0) return 32 * k + 31 - __builtin_clz(w_[k]);
    }
    return -1;
  }
  bool bit_at(int i) const { return i >= 0 && ((w_[i / 32] >> (i % 32)) & 1u) != 0; }
  bool any_below(int i) const {  // a set bit at an index < i
    for (int k = 0; k < i && k < 32 * kWords; ++k) {
      if (bit_at(k)) return true;
    }
    return false;
  }
  // Bits [i + n - 1 : i] as an integer (n <= 32, i >= 0).
  uint64_t field(int i, int n) const {
    uint64_t v = 0;
    for (int k = n - 1; k >= 0; --k) v = (v << 1) | (bit_at(i + k) ? 1u : 0u);
    return v;
  }

 private:
  uint32_t w_[kWords] = {};
};

bool rounds_up(unsigned rm, bool neg, bool lsb, bool rnd, bool sticky) {
  switch (rm) {
    case RM_RNE: return rnd && (sticky || lsb);
    case RM_RTZ: return false;
    case RM_RDN: return neg && (rnd || sticky);
    case RM_RUP: return !neg && (rnd || sticky);
    default: return rnd;
  }
}

// Rounds the nonzero magnitude m (sign neg) to a binary format of p significand bits with the
// exponent range of binary32 (emin -126, emax 127, bias 127; both binary32, p = 24, and BF16,
// p = 8, have it) and returns its encoding: sign at bit p + 7, exponent at bits p + 6..p - 1.
// Overflow gives infinity or the largest finite value by the direction; tininess is detected
// after rounding (the value rounded to p bits with an unbounded exponent is below 2^-126); UF
// needs a tiny inexact result.
uint32_t round_wide(const Wide& m, bool neg, int p, unsigned rm, uint8_t& fl) {
  constexpr int emin = -126;
  constexpr int emax = 127;
  const int top = m.top();
  const int lead = top + Wide::kLsb;  // weight of the leading one
  // Tininess: round at the unbounded-exponent position.
  bool tiny = lead < emin;
  if (lead == emin - 1) {
    const int u = top - (p - 1);
    const uint64_t q = m.field(u, p);
    if (rounds_up(rm, neg, (q & 1u) != 0, m.bit_at(u - 1), m.any_below(u - 1)) &&
        q == (1ull << p) - 1u) {
      tiny = false;
    }
  }
  // The result's LSB: p bits below the leading one, not below the subnormal LSB.
  const int lsb_w = (lead - (p - 1) > emin - (p - 1)) ? lead - (p - 1) : emin - (p - 1);
  const int lsb = lsb_w - Wide::kLsb;
  uint64_t q = (top >= lsb) ? m.field(lsb, top - lsb + 1) : 0u;
  const bool rnd = m.bit_at(lsb - 1);
  const bool sticky = m.any_below(lsb - 1);
  if (rounds_up(rm, neg, (q & 1u) != 0, rnd, sticky)) ++q;
  int e = lsb_w;  // value = q * 2^e
  if (q == (1ull << p)) {
    q >>= 1;
    ++e;
  }
  const uint32_t s = neg ? (1u << (p + 7)) : 0u;
  const bool inexact = rnd || sticky;
  if (inexact) fl |= FLAG_NX;
  if (tiny && inexact) fl |= FLAG_UF;
  if (q == 0) return s;  // a tiny value rounded to zero
  if (q < (1ull << (p - 1))) return s | static_cast<uint32_t>(q);  // subnormal
  const int exp_lead = e + p - 1;
  if (exp_lead > emax) {
    fl |= FLAG_OF | FLAG_NX;
    const bool to_inf = rm == RM_RNE || rm == RM_RMM || (rm == RM_RUP && !neg) ||
                        (rm == RM_RDN && neg);
    const uint32_t inf = 0xFFu << (p - 1);
    return s | (to_inf ? inf : inf - 1u);
  }
  return s | (static_cast<uint32_t>(exp_lead + 127) << (p - 1)) |
         (static_cast<uint32_t>(q) - (1u << (p - 1)));
}

// A BF16 value: class and, for finite nonzero values, sig * 2^exp.
struct Bf {
  bool neg;
  bool nan;
  bool snan;
  bool inf;
  bool zero;
  uint32_t sig;
  int exp;
};

Bf bf_unpack(uint32_t h) {
  Bf v{};
  const uint32_t e = bits(h, 14, 7);
  const uint32_t f = h & 0x7Fu;
  v.neg = bit(h, 15) != 0;
  v.nan = e == 0xFF && f != 0;
  v.snan = v.nan && bit(h, 6) == 0;
  v.inf = e == 0xFF && f == 0;
  v.zero = e == 0 && f == 0;
  v.sig = (e != 0) ? (0x80u | f) : f;
  v.exp = (e != 0) ? static_cast<int>(e) - 134 : -133;
  return v;
}

}  // namespace

// fd + a.hi * b.hi + a.lo * b.lo. Special cases in this order: NV for any signaling NaN among
// the five inputs and for inf x 0 in either product (with any other operand, a quiet NaN
// included); NV and NaN for infinities of opposite signs among the two products and fd (a
// quiet NaN among the other inputs included); a NaN result (canonical) for a NaN input or
// inf x 0; else an infinity. Finite
// terms: the exact sum, rounded once; an exact zero sum is the common sign of three zero terms
// of one sign, else +0 (-0 under RDN).
Result bfdot(uint32_t a, uint32_t b, uint32_t c, unsigned rm) {
  const Bf x[2] = {bf_unpack(a & 0xFFFFu), bf_unpack(a >> 16)};
  const Bf y[2] = {bf_unpack(b & 0xFFFFu), bf_unpack(b >> 16)};
  uint8_t fl = 0;
  const bool c_nan = is_nan(c);
  bool any_nan = c_nan;
  bool inv = false;
  if (is_snan(c)) fl |= FLAG_NV;
  for (unsigned k = 0; k < 2; ++k) {
    if (x[k].snan || y[k].snan) fl |= FLAG_NV;
    if (x[k].nan || y[k].nan) any_nan = true;
    if ((x[k].inf && y[k].zero) || (x[k].zero && y[k].inf)) inv = true;
  }
  if (inv) return {kCanonicalNaN, static_cast<uint8_t>(fl | FLAG_NV)};
  // Infinities: a product is infinite when either factor is (the other is not zero here) and
  // neither is a NaN. Infinities of opposite signs raise NV also when another term is a quiet
  // NaN (instruction-set page, BFDOT).
  bool pos_inf = is_inf(c) && !sign_of(c);
  bool neg_inf = is_inf(c) && sign_of(c);
  bool p_neg[2];
  bool p_zero[2];
  for (unsigned k = 0; k < 2; ++k) {
    p_neg[k] = x[k].neg != y[k].neg;
    p_zero[k] = x[k].zero || y[k].zero;
    if ((x[k].inf || y[k].inf) && !x[k].nan && !y[k].nan) {
      if (p_neg[k]) {
        neg_inf = true;
      } else {
        pos_inf = true;
      }
    }
  }
  if (pos_inf && neg_inf) return {kCanonicalNaN, static_cast<uint8_t>(fl | FLAG_NV)};
  if (any_nan) return {kCanonicalNaN, fl};
  if (pos_inf) return {kInf, 0};
  if (neg_inf) return {kSign | kInf, 0};
  // Finite: the exact sum.
  Wide sum;
  for (unsigned k = 0; k < 2; ++k) {
    if (!p_zero[k]) sum.add(x[k].sig * y[k].sig, x[k].exp + y[k].exp, p_neg[k]);
  }
  if (!is_zero(c)) {
    const uint32_t e = bits(c, 30, 23);
    const uint32_t f = c & kFracMask;
    sum.add((e != 0) ? (kHidden | f) : f, (e != 0) ? static_cast<int>(e) - 150 : kLsbSub,
            sign_of(c));
  }
  if (sum.top() < 0) {
    const bool all_zero = p_zero[0] && p_zero[1] && is_zero(c);
    if (all_zero && p_neg[0] == p_neg[1] && p_neg[0] == sign_of(c)) {
      return {signed_zero(sign_of(c)), 0};
    }
    return {signed_zero(rm == RM_RDN), 0};
  }
  const bool neg = sum.negative();
  if (neg) sum.negate();
  const uint32_t v = round_wide(sum, neg, 24, rm, fl);
  return {v, fl};
}

namespace {

// One single rounded to BF16 (16-bit encoding): NaN gives 0x7FC0 (NV for a signaling one).
uint32_t s_to_bf16(uint32_t v, unsigned rm, uint8_t& fl) {
  if (is_nan(v)) {
    if (is_snan(v)) fl |= FLAG_NV;
    return 0x7FC0u;
  }
  if (is_inf(v) || is_zero(v)) return v >> 16;  // exact
  Wide m;
  const uint32_t e = bits(v, 30, 23);
  const uint32_t f = v & kFracMask;
  m.add((e != 0) ? (kHidden | f) : f, (e != 0) ? static_cast<int>(e) - 150 : kLsbSub, false);
  return round_wide(m, sign_of(v), 8, rm, fl);
}

}  // namespace

Result bf16_pack(uint32_t lo, uint32_t hi, unsigned rm) {
  uint8_t fl = 0;
  const uint32_t l = s_to_bf16(lo, rm, fl);
  const uint32_t h = s_to_bf16(hi, rm, fl);
  return {(h << 16) | l, fl};
}

Result bf16_to_s(uint32_t h) {
  const Bf v = bf_unpack(h & 0xFFFFu);
  if (v.nan) return {kCanonicalNaN, static_cast<uint8_t>(v.snan ? FLAG_NV : 0)};
  return {(h & 0xFFFFu) << 16, 0};
}

namespace {

}  // namespace

Result compute(Op op, uint32_t a, uint32_t b, uint32_t c, unsigned rm) {
  uint8_t fl = 0;
  uint32_t v = 0;
  switch (op) {
    case OP_ADD: v = op_add(a, b, rm, fl); break;
    case OP_SUB: v = op_add(a, b ^ kSign, rm, fl); break;
    case OP_MUL: v = op_mul(a, b, rm, fl); break;
    case OP_DIV: v = op_div(a, b, rm, fl); break;
    case OP_SQRT: v = op_sqrt(a, rm, fl); break;
    case OP_MADD: v = op_fma(a, b, c, false, false, rm, fl); break;
    case OP_MSUB: v = op_fma(a, b, c, false, true, rm, fl); break;
    case OP_NMSUB: v = op_fma(a, b, c, true, false, rm, fl); break;
    case OP_NMADD: v = op_fma(a, b, c, true, true, rm, fl); break;
    case OP_SGNJ:
    case OP_SGNJN:
    case OP_SGNJX: v = sgnj(a, b, op); break;
    case OP_MIN: v = minmax(a, b, false, fl); break;
    case OP_MAX: v = minmax(a, b, true, fl); break;
    case OP_EQ:
    case OP_LT:
    case OP_LE: v = compare(a, b, op, fl); break;
    case OP_CLASS: v = classify(a); break;
    case OP_CVT_W_S: v = cvt_to_int(a, true, rm, fl); break;
    case OP_CVT_WU_S: v = cvt_to_int(a, false, rm, fl); break;
    case OP_CVT_S_W: v = cvt_from_int(a, true, rm, fl); break;
    case OP_CVT_S_WU: v = cvt_from_int(a, false, rm, fl); break;
    default: break;
  }
  return {v, fl};
}

}  // namespace fp

// Rounding mode of an instruction's rm field: 0..4 static, 7 takes frm; rm 5 and 6, and 7 with
// frm 5..7, are reserved (the model raises illegal instruction).
int Model::fp_rm(uint32_t in) const {
  unsigned rm = f_funct3(in);
  if (rm == 7) rm = frm_;
  return (rm <= fp::RM_RMM) ? static_cast<int>(rm) : -1;
}

void Model::wr_fpr(unsigned rd, uint32_t v) {
  f_[rd] = v;
  r_.fpr_we = true;
  r_.fpr_waddr = static_cast<uint8_t>(rd);
  r_.fpr_wdata = v;
}

// Every FPU instruction that executes (OP-FP and the fused forms, whatever its destination and
// whether or not it raises a flag) accrues its flags, reports the whole fflags after them in
// the retire record, and sets FS to Dirty.
void Model::fpu_done(uint8_t flags) {
  fflags_ |= flags;
  r_.fflags_we = true;
  r_.fflags_wdata = static_cast<uint8_t>(fflags_);
  fs_ = FS_DIRTY;
}

void Model::exec_load_fp(uint32_t in) {
  if (!fp_enabled() || f_funct3(in) != 2) {
    illegal();
    return;
  }
  const uint32_t addr = x_[f_rs1(in)] + static_cast<uint32_t>(sext(bits(in, 31, 20), 12));
  // FLW (and C.FLW, C.FLWSP): a 32-bit load, its upper halfword at addr + 2
  int fault = ld32_fault(addr, addr + 2);
  if (fault >= 0) {
    raise(static_cast<uint8_t>(fault), addr);
    return;
  }
  const uint32_t v = ld32(addr, addr + 2);
  rec_mem(0, MEMK_LOAD, addr, 4, 0, v);
  wr_fpr(f_rd(in), v);
  fs_ = FS_DIRTY;
}

// FSW reads the FP state only: FS is left as it is.
void Model::exec_store_fp(uint32_t in) {
  if (!fp_enabled() || f_funct3(in) != 2) {
    illegal();
    return;
  }
  const uint32_t off = (bits(in, 31, 25) << 5) | bits(in, 11, 7);
  const uint32_t addr = x_[f_rs1(in)] + static_cast<uint32_t>(sext(off, 12));
  int fault = data_fault(addr, 4, true);
  if (fault >= 0) {
    raise(static_cast<uint8_t>(fault), addr);
    return;
  }
  const uint32_t d = f_[f_rs2(in)];
  store_mem(addr, 4, d);
  store_periph(addr, d);
  rec_mem(0, MEMK_STORE, addr, 4, d, 0);
}

// OP-FP with fmt = S. funct5 [31:27] selects the operation; rs2 [24:20] is a sub-operation or
// must be 0 for the one-operand forms; funct3 is rm or a sub-operation. The accrued flags are
// or'ed into fflags and reported in fflags_we/fflags_wdata.
void Model::exec_op_fp(uint32_t in) {
  if (!fp_enabled() || f_funct2(in) != 0) {
    illegal();
    return;
  }
  enum Dest : uint8_t { DEST_FPR, DEST_GPR };
  const unsigned f5 = bits(in, 31, 27);
  const unsigned rs2 = f_rs2(in);
  const unsigned f3 = f_funct3(in);
  fp::Op op = fp::OP_ADD;
  Dest dest = DEST_FPR;
  bool rounds = false;   // rm field in funct3
  bool unary = false;    // rs2 selects a sub-operation or must be 0
  switch (f5) {
    case 0x00: op = fp::OP_ADD; rounds = true; break;
    case 0x01: op = fp::OP_SUB; rounds = true; break;
    case 0x02: op = fp::OP_MUL; rounds = true; break;
    case 0x03: op = fp::OP_DIV; rounds = true; break;
    case 0x0B:
      if (rs2 != 0) {
        illegal();
        return;
      }
      op = fp::OP_SQRT;
      rounds = true;
      break;
    case 0x04:
      if (f3 > 2) {
        illegal();
        return;
      }
      op = (f3 == 0) ? fp::OP_SGNJ : ((f3 == 1) ? fp::OP_SGNJN : fp::OP_SGNJX);
      break;
    case 0x05:
      if (f3 > 1) {
        illegal();
        return;
      }
      op = (f3 == 0) ? fp::OP_MIN : fp::OP_MAX;
      break;
    case 0x14:
      if (f3 > 2) {
        illegal();
        return;
      }
      op = (f3 == 2) ? fp::OP_EQ : ((f3 == 1) ? fp::OP_LT : fp::OP_LE);
      dest = DEST_GPR;
      break;
    case 0x18:
      if (rs2 > 1) {
        illegal();
        return;
      }
      op = (rs2 == 0) ? fp::OP_CVT_W_S : fp::OP_CVT_WU_S;
      dest = DEST_GPR;
      rounds = true;
      unary = true;
      break;
    case 0x1A:
      if (rs2 > 1) {
        illegal();
        return;
      }
      op = (rs2 == 0) ? fp::OP_CVT_S_W : fp::OP_CVT_S_WU;
      rounds = true;
      unary = true;
      break;
    case 0x1C:  // FMV.X.W, FCLASS.S
      if (rs2 != 0 || f3 > 1) {
        illegal();
        return;
      }
      if (f3 == 0) {
        wr_gpr(f_rd(in), f_[f_rs1(in)], false);
        fpu_done(0);
        return;
      }
      op = fp::OP_CLASS;
      dest = DEST_GPR;
      break;
    case 0x1E:  // FMV.W.X
      if (rs2 != 0 || f3 != 0) {
        illegal();
        return;
      }
      wr_fpr(f_rd(in), x_[f_rs1(in)]);
      fpu_done(0);
      return;
    default:
      illegal();
      return;
  }
  unsigned rm = 0;
  if (rounds) {
    const int m = fp_rm(in);
    if (m < 0) {
      illegal();
      return;
    }
    rm = static_cast<unsigned>(m);
  }
  // FCVT.S.W[U] reads an integer register; every other operation reads FPRs.
  const bool int_src = op == fp::OP_CVT_S_W || op == fp::OP_CVT_S_WU;
  const uint32_t a = int_src ? x_[f_rs1(in)] : f_[f_rs1(in)];
  const uint32_t b = unary ? 0u : f_[rs2];
  const fp::Result res = fp::compute(op, a, b, 0, rm);
  fpu_done(res.flags);
  if (dest == DEST_GPR) {
    wr_gpr(f_rd(in), res.value, false);
  } else {
    wr_fpr(f_rd(in), res.value);
  }
}

// FMADD.S, FMSUB.S, FNMSUB.S, FNMADD.S (R4 format: rs3 [31:27], fmt [26:25] = S).
void Model::exec_fma(uint32_t in) {
  if (!fp_enabled() || f_funct2(in) != 0) {
    illegal();
    return;
  }
  const int rm = fp_rm(in);
  if (rm < 0) {
    illegal();
    return;
  }
  fp::Op op = fp::OP_MADD;
  switch (in & 0x7Fu) {
    case OPC_MADD: op = fp::OP_MADD; break;
    case OPC_MSUB: op = fp::OP_MSUB; break;
    case OPC_NMSUB: op = fp::OP_NMSUB; break;
    default: op = fp::OP_NMADD; break;
  }
  const fp::Result res = fp::compute(op, f_[f_rs1(in)], f_[f_rs2(in)], f_[bits(in, 31, 27)],
                                     static_cast<unsigned>(rm));
  fpu_done(res.flags);
  wr_fpr(f_rd(in), res.value);
}

// BF16 operations (custom-0, f3 = 101, f2 = 01 BFDOT, 10 BFCVT.BF16.S, 11 BFCVT.S.BF16). Decode
// checks first (illegal: no BF16 in the configuration, no FPU, FS Off, frm 5..7, a BFCVT.S.BF16
// selector other than 0 and 1, a dynamic predicate on BFDOT or BFCVT.S.BF16), then the
// predicate (BFCVT.BF16.S: its GPR rd). A predicated-off instruction writes nothing, accrues no
// flag and leaves FS as it is. All three round by (or, for the exact widening, are checked
// against) frm, accrue fflags and set FS Dirty like the other FPU instructions.
void Model::exec_bf16(uint32_t in) {
  const unsigned f2 = f_funct2(in);
  const unsigned sel = f_rs2(in);
  if (!cfg_.has_bf16 || !fp_enabled() || frm_ > fp::RM_RMM || (f2 == 3 && sel > 1)) {
    illegal();
    return;
  }
  const unsigned rd = f_rd(in);
  if (!predicate(in, (f2 == 2) ? PRED_GPR : PRED_STATIC_ONLY, rd)) return;
  const unsigned rm = frm_;
  if (f2 == 1) {
    const fp::Result res = fp::bfdot(x_[f_rs1(in)], x_[sel], f_[rd], rm);
    fpu_done(res.flags);
    wr_fpr(rd, res.value);
  } else if (f2 == 2) {
    const fp::Result res = fp::bf16_pack(f_[f_rs1(in)], f_[sel], rm);
    fpu_done(res.flags);
    wr_gpr(rd, res.value, false);
  } else {
    const uint32_t src = x_[f_rs1(in)];
    const fp::Result res = fp::bf16_to_s((sel == 0) ? (src & 0xFFFFu) : (src >> 16));
    fpu_done(res.flags);
    wr_fpr(rd, res.value);
  }
}

}  // namespace od_ref
