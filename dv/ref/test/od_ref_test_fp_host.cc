// F extension: randomized cross-check of the model's integer soft-float against the host's
// IEEE 754 single-precision arithmetic (an independent implementation). The host computes with
// volatile floats under fesetround() for RNE, RTZ, RDN and RUP, std::fma for the fused
// operations and std::sqrt; its exception flags give the expected fflags. The host has no
// ties-away mode, so RMM is derived: it equals RNE except on an exact tie, which is detected
// exactly in double arithmetic (the midpoint of the RTZ and away-from-zero results compared
// with the exact result: products of two floats and error-free sums are exact in double).
// Float-to-integer conversions use floor/ceil/trunc/round and the range rules of the F
// specification. Operands are random with a bias to special values, subnormals, the overflow
// and underflow ranges, cancellation and ties; the seeds are fixed.
//
// A host that does not round as asked, flushes subnormals or detects tininess before rounding
// cannot serve as the oracle: the probe case then fails, and so does every cross-check case.
#include <cfenv>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>

#include "od_ref_test_fp.h"

using namespace odt;
using namespace odt::fpt;
namespace f = od_ref::fp;

namespace {

constexpr uint32_t kSign = 0x80000000u;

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
bool nan_bits(uint32_t u) { return (u & 0x7FFFFFFFu) > 0x7F800000u; }
bool snan_bits(uint32_t u) { return nan_bits(u) && (u & 0x00400000u) == 0; }
bool inf_bits(uint32_t u) { return (u & 0x7FFFFFFFu) == 0x7F800000u; }
bool zero_bits(uint32_t u) { return (u & 0x7FFFFFFFu) == 0; }

const int kFeMode[4] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};

struct Expect {
  uint32_t v;
  uint32_t fl;
};

uint32_t host_flags() {
  const int e = std::fetestexcept(FE_ALL_EXCEPT);
  uint32_t fl = 0;
  if (e & FE_INEXACT) fl |= NX;
  if (e & FE_UNDERFLOW) fl |= UF;
  if (e & FE_OVERFLOW) fl |= OF;
  if (e & FE_DIVBYZERO) fl |= DZ;
  if (e & FE_INVALID) fl |= NV;
  return fl;
}

bool is_fused(Op op) {
  return op == f::OP_MADD || op == f::OP_MSUB || op == f::OP_NMSUB || op == f::OP_NMADD;
}

// One operation on the host in directed or nearest-even mode rm (0..3). The volatile operands
// are read after fesetround/feclearexcept and the volatile result is written before
// fetestexcept, so the operation cannot move out of the window.
Expect host_once(Op op, uint32_t a, uint32_t b, uint32_t c, unsigned rm) {
  volatile float va = u2f(a);
  volatile float vb = u2f(b);
  volatile float vc = u2f(c);
  volatile int32_t vi = static_cast<int32_t>(a);
  volatile uint32_t vu = a;
  std::fesetround(kFeMode[rm]);
  std::feclearexcept(FE_ALL_EXCEPT);
  float r = 0.0f;
  switch (op) {
    case f::OP_ADD: r = va + vb; break;
    case f::OP_SUB: r = va - vb; break;
    case f::OP_MUL: r = va * vb; break;
    case f::OP_DIV: r = va / vb; break;
    case f::OP_SQRT: r = std::sqrt(static_cast<float>(va)); break;
    case f::OP_MADD:
      r = std::fma(static_cast<float>(va), static_cast<float>(vb), static_cast<float>(vc));
      break;
    case f::OP_MSUB:
      r = std::fma(static_cast<float>(va), static_cast<float>(vb), -static_cast<float>(vc));
      break;
    case f::OP_NMSUB:
      r = std::fma(-static_cast<float>(va), static_cast<float>(vb), static_cast<float>(vc));
      break;
    case f::OP_NMADD:
      r = std::fma(-static_cast<float>(va), static_cast<float>(vb), -static_cast<float>(vc));
      break;
    case f::OP_CVT_S_W: r = static_cast<float>(static_cast<int32_t>(vi)); break;
    case f::OP_CVT_S_WU: r = static_cast<float>(static_cast<uint32_t>(vu)); break;
    default: break;
  }
  volatile float vr = r;
  Expect e{f2u(vr), host_flags()};
  std::fesetround(FE_TONEAREST);
  if (nan_bits(e.v)) e.v = CNAN;  // the F extension returns the canonical NaN
  if (is_fused(op) && ((inf_bits(a) && zero_bits(b)) || (zero_bits(a) && inf_bits(b)))) {
    // The F extension requires NV for inf x 0 also with a quiet NaN addend (IEEE 754 leaves
    // it open, so the host need not raise it).
    e = {CNAN, NV};
  }
  return e;
}

// Exact sum x + y as s + err (Knuth's two-sum, exact in round-to-nearest).
void two_sum(double x, double y, double& s, double& err) {
  s = x + y;
  const double yv = s - x;
  err = (x - (s - yv)) + (y - yv);
}

// RMM from the host: RNE except on an exact tie, where the away-from-zero neighbour is taken.
// The flags are those of RNE (the two modes differ only on ties, which change neither
// inexactness, overflow nor tininess after rounding).
Expect host_rmm(Op op, uint32_t a, uint32_t b, uint32_t c) {
  const Expect ne = host_once(op, a, b, c, RNE);
  if (nan_bits(ne.v)) return ne;  // canonical NaN and the same flags in every mode
  const Expect lo = host_once(op, a, b, c, RTZ);
  // The RTZ result carries the sign of the exact result.
  const Expect hi = host_once(op, a, b, c, (lo.v & kSign) ? RDN : RUP);
  if (lo.v == hi.v) return ne;  // exact
  if (inf_bits(hi.v)) return ne;  // past the largest finite value RMM overflows like RNE
  const double m = (static_cast<double>(u2f(lo.v)) + static_cast<double>(u2f(hi.v))) * 0.5;
  const double da = u2f(a);
  const double db = u2f(b);
  const double dc = u2f(c);
  bool tie = false;
  double s = 0.0;
  double err = 0.0;
  switch (op) {
    case f::OP_ADD:
      two_sum(da, db, s, err);
      tie = s == m && err == 0.0;
      break;
    case f::OP_SUB:
      two_sum(da, -db, s, err);
      tie = s == m && err == 0.0;
      break;
    case f::OP_MUL: tie = da * db == m; break;      // 48-bit product: exact in double
    case f::OP_DIV: tie = m * db == da; break;      // 25 x 24 bits: exact in double
    case f::OP_SQRT: tie = m * m == da; break;
    case f::OP_MADD:
    case f::OP_MSUB:
    case f::OP_NMSUB:
    case f::OP_NMADD: {
      const double p = (op == f::OP_NMSUB || op == f::OP_NMADD) ? -(da * db) : da * db;
      const double q = (op == f::OP_MSUB || op == f::OP_NMADD) ? -dc : dc;
      two_sum(p, q, s, err);
      tie = s == m && err == 0.0;
      break;
    }
    case f::OP_CVT_S_W: tie = static_cast<double>(static_cast<int32_t>(a)) == m; break;
    case f::OP_CVT_S_WU: tie = static_cast<double>(a) == m; break;
    default: break;
  }
  return {tie ? hi.v : ne.v, ne.fl};
}

// Float to integer from the host's rounding functions, which do not depend on the rounding
// mode (floor, ceil, trunc, round; nearest-even from floor and the exact fraction), and the
// range table of the F specification: NaN and values rounding above the range give the maximum,
// values rounding below it the minimum, both with NV only; otherwise NX when the rounded value
// differs from the operand.
Expect host_to_int(uint32_t a, bool is_signed, unsigned rm) {
  const float x = u2f(a);
  const uint32_t max_v = is_signed ? 0x7FFFFFFFu : 0xFFFFFFFFu;
  const uint32_t min_v = is_signed ? 0x80000000u : 0u;
  if (std::isnan(x)) return {max_v, NV};
  const double d = x;
  double r;
  switch (rm) {
    case RTZ: r = std::trunc(d); break;
    case RDN: r = std::floor(d); break;
    case RUP: r = std::ceil(d); break;
    case RMM: r = std::round(d); break;
    default: {
      const double fl = std::floor(d);
      const double frac = d - fl;  // exact
      if (frac > 0.5) r = fl + 1.0;
      else if (frac < 0.5) r = fl;
      else r = (std::fmod(fl, 2.0) == 0.0) ? fl : fl + 1.0;
      break;
    }
  }
  const uint32_t nx = (r != d) ? NX : 0u;
  if (is_signed) {
    if (r >= 2147483648.0) return {max_v, NV};
    if (r < -2147483648.0) return {min_v, NV};
    return {static_cast<uint32_t>(static_cast<int32_t>(r)), nx};
  }
  if (r >= 4294967296.0) return {max_v, NV};
  if (r <= -1.0) return {min_v, NV};
  return {static_cast<uint32_t>(static_cast<int64_t>(r)), nx};
}

// Non-rounding operations from host comparisons and copysign.
Expect host_misc(Op op, uint32_t a, uint32_t b) {
  const float x = u2f(a);
  const float y = u2f(b);
  const bool xn = std::isnan(x);
  const bool yn = std::isnan(y);
  const uint32_t sig_nv = (snan_bits(a) || snan_bits(b)) ? NV : 0u;
  const uint32_t any_nv = (xn || yn) ? NV : 0u;
  switch (op) {
    case f::OP_EQ: return {(!xn && !yn && x == y) ? 1u : 0u, sig_nv};
    case f::OP_LT: return {(!xn && !yn && x < y) ? 1u : 0u, any_nv};
    case f::OP_LE: return {(!xn && !yn && x <= y) ? 1u : 0u, any_nv};
    case f::OP_MIN:
    case f::OP_MAX: {
      const bool is_max = op == f::OP_MAX;
      if (xn && yn) return {CNAN, sig_nv};
      if (xn) return {b, sig_nv};
      if (yn) return {a, sig_nv};
      if (x < y) return {is_max ? b : a, sig_nv};
      if (y < x) return {is_max ? a : b, sig_nv};
      // equal values (possibly zeros of both signs): -0 is the smaller
      const bool x_neg = std::signbit(x);
      return {(x_neg != is_max) ? a : b, sig_nv};
    }
    case f::OP_CLASS: {
      const bool neg = std::signbit(x);
      switch (std::fpclassify(x)) {
        case FP_INFINITE: return {neg ? 1u << 0 : 1u << 7, 0};
        case FP_NORMAL: return {neg ? 1u << 1 : 1u << 6, 0};
        case FP_SUBNORMAL: return {neg ? 1u << 2 : 1u << 5, 0};
        case FP_ZERO: return {neg ? 1u << 3 : 1u << 4, 0};
        default: return {snan_bits(a) ? 1u << 8 : 1u << 9, 0};
      }
    }
    case f::OP_SGNJ: return {f2u(std::copysign(x, y)), 0};
    case f::OP_SGNJN: return {f2u(std::copysign(x, std::signbit(y) ? 1.0f : -1.0f)), 0};
    case f::OP_SGNJX:
      return {f2u(std::copysign(x, (std::signbit(x) != std::signbit(y)) ? -1.0f : 1.0f)), 0};
    default: return {0, 0};
  }
}

Expect host_expect(Op op, uint32_t a, uint32_t b, uint32_t c, unsigned rm) {
  switch (op) {
    case f::OP_CVT_W_S: return host_to_int(a, true, rm);
    case f::OP_CVT_WU_S: return host_to_int(a, false, rm);
    case f::OP_SGNJ:
    case f::OP_SGNJN:
    case f::OP_SGNJX:
    case f::OP_MIN:
    case f::OP_MAX:
    case f::OP_EQ:
    case f::OP_LT:
    case f::OP_LE:
    case f::OP_CLASS:
      return host_misc(op, a, b);
    default:
      return (rm == RMM) ? host_rmm(op, a, b, c) : host_once(op, a, b, c, rm);
  }
}

// The host must round as asked, keep subnormals, detect tininess after rounding and fuse the
// multiply-add; checked on values worked out by hand (see od_ref_test_fp.cc).
bool host_usable() {
  static int state = -1;
  if (state >= 0) return state == 1;
  struct Probe {
    Op op;
    uint32_t a;
    uint32_t b;
    uint32_t c;
    unsigned rm;
    uint32_t v;
    uint32_t fl;
    const char* what;
  };
  const Probe probes[] = {
      {f::OP_ADD, ONE, 0x33800000u, 0, RUP, 0x3F800001u, NX, "rounding up"},
      {f::OP_ADD, NONE, 0xB3800000u, 0, RDN, 0xBF800001u, NX, "rounding down"},
      {f::OP_DIV, ONE, THREE, 0, RTZ, 0x3EAAAAAAu, NX, "rounding toward zero"},
      {f::OP_DIV, ONE, THREE, 0, RNE, 0x3EAAAAABu, NX, "rounding to nearest"},
      {f::OP_MUL, MINS, ONE, 0, RNE, MINS, 0, "subnormal operands (no denormals-are-zero)"},
      {f::OP_MUL, MINN, HALF, 0, RNE, 0x00400000u, 0, "subnormal results (no flush to zero)"},
      {f::OP_MUL, MINN, 0x3F7FFFFFu, 0, RNE, MINN, UF | NX, "tininess after rounding"},
      {f::OP_MUL, 0x21118E00u, 0x1EE12000u, 0, RNE, MINN, NX, "tininess after rounding"},
      {f::OP_MADD, 0x3F800800u, 0x3F800800u, NONE, RNE, 0x3A000400u, 0, "fused multiply-add"},
      {f::OP_SQRT, TWO, 0, 0, RNE, 0x3FB504F3u, NX, "square root"},
  };
  state = 1;
  for (const Probe& p : probes) {
    const Expect e = host_once(p.op, p.a, p.b, p.c, p.rm);
    if (e.v != p.v || e.fl != p.fl) {
      std::printf("  host arithmetic unusable as the oracle (%s): %08x/%02x, expected %08x/%02x\n",
                  p.what, e.v, e.fl, p.v, p.fl);
      state = 0;
    }
  }
  return state == 1;
}

// Random operands, biased to the interesting parts of the encoding space.
class Gen {
 public:
  explicit Gen(uint64_t seed) : rng_(seed) {}
  uint32_t u32() { return static_cast<uint32_t>(rng_() >> 16); }
  unsigned below(unsigned n) { return static_cast<unsigned>((rng_() >> 11) % n); }
  bool coin() { return (rng_() >> 40) & 1u; }

  static uint32_t pack(bool neg, unsigned e, uint32_t frac) {
    return (neg ? kSign : 0u) | ((e & 0xFFu) << 23) | (frac & 0x7FFFFFu);
  }
  static unsigned bexp(uint32_t x) { return (x >> 23) & 0xFFu; }

  uint32_t frac() {
    switch (below(8)) {
      case 0: return 0;
      case 1: return 0x7FFFFFu;
      case 2: return 1u + below(4);
      case 3: return 0x400000u;
      case 4: return u32() & 0x7FF000u;  // short significand: exact results and ties
      case 5: return (u32() & 0x7FFFFFu) | 0x3FFu;
      case 6: return 0x7FFFFFu - below(8);
      default: return u32();
    }
  }

  uint32_t special() {
    static const uint32_t s[] = {PZERO, NZERO, PINF, NINF, CNAN, QNANP, SIGNAN, NSIGNAN,
                                 MAXF, NMAXF, MINN, MINS, NMINS, MAXS, ONE, NONE,
                                 TWO, HALF, THREE, 0x807FFFFFu, 0x80800000u, 0x3F7FFFFFu,
                                 0x3F800001u, 0x4B800000u, 0x33800000u, 0x7F7FFFFEu};
    return s[below(sizeof(s) / sizeof(s[0]))];
  }

  uint32_t operand() {
    const bool neg = coin();
    switch (below(10)) {
      case 0:
      case 1:
      case 2: return u32();
      case 3: return special();
      case 4: return pack(neg, below(3), frac());        // subnormals, smallest normals
      case 5: return pack(neg, 251 + below(4), frac());  // near the overflow threshold
      case 6:
      case 7: return pack(neg, 112 + below(31), frac());  // around 1.0
      case 8: return pack(neg, below(256), frac());
      default: return pack(neg, 1 + below(254), frac());
    }
  }

  // An operand close to x: a few ulps away, a shifted exponent, or a new significand.
  uint32_t near(uint32_t x) {
    uint32_t y = x;
    switch (below(4)) {
      case 0: y = x + below(9) - 4u; break;
      case 1: {
        const int e = static_cast<int>(bexp(x)) + static_cast<int>(below(61)) - 30;
        y = pack((x & kSign) != 0, static_cast<unsigned>(e < 0 ? 0 : (e > 254 ? 254 : e)),
                 below(2) ? frac() : x);
        break;
      }
      case 2: y = pack((x & kSign) != 0, bexp(x), frac()); break;
      default: y = x; break;
    }
    if (coin()) y ^= kSign;
    return y;
  }

  // An operand whose exponent puts a * b (or a / b) near a target exponent: underflow,
  // overflow, or anywhere.
  uint32_t scaled(uint32_t a, bool divide) {
    int target;
    switch (below(4)) {
      case 0: target = -127 - static_cast<int>(below(28)); break;  // subnormal results
      case 1: target = -126 + static_cast<int>(below(3)) - 1; break;
      case 2: target = 126 + static_cast<int>(below(4)); break;   // overflow
      default: target = static_cast<int>(below(254)) - 126; break;
    }
    const int ea = static_cast<int>(bexp(a)) - 127;
    const int eb = divide ? ea - target : target - ea;
    const int be = eb + 127;
    return pack(coin(), static_cast<unsigned>(be < 0 ? 0 : (be > 254 ? 254 : be)), frac());
  }

  int32_t integer() {
    switch (below(6)) {
      case 0: return static_cast<int32_t>(u32());
      case 1: return static_cast<int32_t>(u32() >> below(32));
      case 2: {  // powers of two and their neighbours
        const uint32_t p = 1u << below(32);
        return static_cast<int32_t>(p + below(5) - 2u);
      }
      case 3: return static_cast<int32_t>(0x7FFFFFFFu - below(300));
      case 4: return static_cast<int32_t>(0x80000000u + below(300));
      default: {  // 25 to 27 significant bits: ties at 24-bit precision
        const unsigned nb = 25 + below(3);
        const uint32_t v = (1u << (nb - 1)) | (u32() & ((1u << (nb - 1)) - 1u));
        return static_cast<int32_t>(coin() ? v : 0u - v);
      }
    }
  }

  // Floats around the integer ranges: halves, the 2^31 and 2^32 limits, small negatives.
  uint32_t int_range_float() {
    switch (below(4)) {
      case 0: return operand();
      case 1: return pack(coin(), 126 + below(34), frac());
      case 2: return pack(coin(), 157 + below(3), 0x7FFFFFu - below(3));
      default: return pack(coin(), 124 + below(6), frac());
    }
  }

 private:
  std::mt19937_64 rng_;
};

// Operands for one sample of op.
void operands(Gen& g, Op op, uint32_t& a, uint32_t& b, uint32_t& c) {
  a = g.operand();
  b = g.operand();
  c = g.operand();
  switch (op) {
    case f::OP_ADD:
    case f::OP_SUB:
      if (g.below(3) != 0) b = g.near(a);
      break;
    case f::OP_MUL:
      if (g.coin()) b = g.scaled(a, false);
      break;
    case f::OP_DIV:
      if (g.below(3) == 0) {
        b = g.near(a);
      } else if (g.coin()) {
        b = g.scaled(a, true);
        // a power of two: exact quotients, which tie when they land in the subnormal range
        if (g.coin()) b &= 0xFF800000u;
      }
      break;
    case f::OP_SQRT:
      if (g.below(5) != 0) a &= ~kSign;
      break;
    case f::OP_MADD:
    case f::OP_MSUB:
    case f::OP_NMSUB:
    case f::OP_NMADD: {
      if (g.coin()) b = g.scaled(a, false);
      if (g.below(3) != 0) {
        // An addend near the product: cancellation, and alignment of every distance.
        const uint32_t p = f2u(u2f(a) * u2f(b));
        c = g.near(p);
      }
      break;
    }
    case f::OP_CVT_S_W:
    case f::OP_CVT_S_WU:
      a = static_cast<uint32_t>(g.integer());
      break;
    case f::OP_CVT_W_S:
    case f::OP_CVT_WU_S:
      a = g.int_range_float();
      break;
    default:
      if (g.below(4) == 0) b = a ^ (g.coin() ? kSign : 0u);
      break;
  }
}

// What a cross-check run exercised: samples raising each flag, RMM ties (an RMM result that
// differs from RNE), subnormal results.
struct Coverage {
  unsigned long long flag[5] = {0, 0, 0, 0, 0};  // NX, UF, OF, DZ, NV
  unsigned long long ties = 0;
  unsigned long long subnormal = 0;
  unsigned long long min_normal = 0;  // inexact results of magnitude 2^-126
};

// Coverage events a run can be required to hit.
enum : unsigned { EV_TIES = 1, EV_SUBNORMAL = 2, EV_MIN_NORMAL = 4 };

// Minimum hits of each required event in a cross-check run (a run that misses one proves
// little, so it fails).
constexpr unsigned long long kMinHits = 100;

// Cross-checks fp::compute on n samples of each op in each rounding mode. need_flags lists the
// fflags bits the run must raise at least kMinHits times, need_events the EV_* events.
void cross_check(const char* name, std::initializer_list<Op> ops, unsigned n, uint64_t seed,
                 uint32_t need_flags, unsigned need_events) {
  if (!host_usable()) {
    CHECK(host_usable());
    return;
  }
  Gen g(seed);
  Coverage cov;
  unsigned long long total = 0;
  unsigned long long bad = 0;
  for (Op op : ops) {
    for (unsigned rm = 0; rm <= RMM; ++rm) {
      for (unsigned k = 0; k < n; ++k) {
        uint32_t a;
        uint32_t b;
        uint32_t c;
        operands(g, op, a, b, c);
        const f::Result r = f::compute(op, a, b, c, rm);
        const Expect e = host_expect(op, a, b, c, rm);
        ++total;
        if (r.value != e.v || r.flags != e.fl) {
          if (++bad <= 10) {
            std::printf("  %s: op %u rm %u a %08x b %08x c %08x: model %08x/%02x host %08x/%02x\n",
                        name, static_cast<unsigned>(op), rm, a, b, c, r.value, r.flags, e.v,
                        e.fl);
          }
        }
        for (unsigned i = 0; i < 5; ++i) cov.flag[i] += (e.fl >> i) & 1u;
        if (rm == RMM && e.v != f::compute(op, a, b, c, RNE).value) ++cov.ties;
        if (!int_dest(op) && (e.v & 0x7F800000u) == 0 && (e.v & 0x007FFFFFu) != 0) {
          ++cov.subnormal;
        }
        if (!int_dest(op) && (e.v & 0x7FFFFFFFu) == MINN && (e.fl & NX) != 0) ++cov.min_normal;
      }
    }
  }
  std::printf("  %s: %llu samples, %llu mismatches; NX %llu UF %llu OF %llu DZ %llu NV %llu,"
              " RMM ties %llu, subnormal results %llu, inexact 2^-126 results %llu\n",
              name, total, bad, cov.flag[0], cov.flag[1], cov.flag[2], cov.flag[3], cov.flag[4],
              cov.ties, cov.subnormal, cov.min_normal);
  CHECK_EQ(bad, 0u);
  for (unsigned i = 0; i < 5; ++i) {
    if ((need_flags >> i) & 1u) CHECK(cov.flag[i] >= kMinHits);
  }
  if (need_events & EV_TIES) CHECK(cov.ties >= kMinHits);
  if (need_events & EV_SUBNORMAL) CHECK(cov.subnormal >= kMinHits);
  if (need_events & EV_MIN_NORMAL) CHECK(cov.min_normal >= kMinHits);
}

constexpr unsigned kSamples = 200000;  // per operation and rounding mode

}  // namespace

TEST_CASE(fp_host_oracle_probe) { CHECK(host_usable()); }

// Sums of floats are exact in the subnormal range, so add/sub never raise UF.
TEST_CASE(fp_host_add_sub) {
  cross_check("add/sub", {f::OP_ADD, f::OP_SUB}, kSamples, 0x0D5F0001u, NX | OF | NV,
              EV_TIES | EV_SUBNORMAL);
}
TEST_CASE(fp_host_mul) {
  cross_check("mul", {f::OP_MUL}, kSamples, 0x0D5F0002u, NX | UF | OF | NV,
              EV_TIES | EV_SUBNORMAL | EV_MIN_NORMAL);
}
TEST_CASE(fp_host_div) {
  cross_check("div", {f::OP_DIV}, kSamples, 0x0D5F0003u, NX | UF | OF | DZ | NV,
              EV_TIES | EV_SUBNORMAL | EV_MIN_NORMAL);
}
// Square roots have no ties and stay far from the overflow and underflow thresholds.
TEST_CASE(fp_host_sqrt) {
  cross_check("sqrt", {f::OP_SQRT}, kSamples, 0x0D5F0004u, NX | NV, 0);
}
TEST_CASE(fp_host_fused) {
  cross_check("fused", {f::OP_MADD, f::OP_MSUB, f::OP_NMSUB, f::OP_NMADD}, kSamples,
              0x0D5F0005u, NX | UF | OF | NV, EV_TIES | EV_SUBNORMAL | EV_MIN_NORMAL);
}
TEST_CASE(fp_host_convert) {
  cross_check("convert", {f::OP_CVT_W_S, f::OP_CVT_WU_S, f::OP_CVT_S_W, f::OP_CVT_S_WU},
              kSamples, 0x0D5F0006u, NX | NV, EV_TIES);
}
TEST_CASE(fp_host_compare_minmax_class_sgnj) {
  cross_check("compare/minmax/class/sgnj",
              {f::OP_EQ, f::OP_LT, f::OP_LE, f::OP_MIN, f::OP_MAX, f::OP_CLASS, f::OP_SGNJ,
               f::OP_SGNJN, f::OP_SGNJX},
              kSamples / 5, 0x0D5F0007u, NV, EV_SUBNORMAL);
}

// The same oracle through the instructions: random operation, static or dynamic rounding mode.
TEST_CASE(fp_host_instructions) {
  if (!host_usable()) {
    CHECK(host_usable());
    return;
  }
  Gen g(0x0D5F0008u);
  FpRig rig;
  unsigned bad = 0;
  const unsigned n = 200000;
  for (unsigned k = 0; k < n; ++k) {
    const Op op = static_cast<Op>(g.below(f::NUM_OPS));
    const unsigned rm = g.below(RMM + 1);
    const bool dyn = g.coin();
    uint32_t a;
    uint32_t b;
    uint32_t c;
    operands(g, op, a, b, c);
    const Expect e = host_expect(op, a, b, c, rm);
    const FpRig::Out o = dyn ? rig.run(op, a, b, c, DYN, rm) : rig.run(op, a, b, c, rm);
    if (o.r.trap || o.value != e.v || o.fflags != e.fl) {
      if (++bad <= 10) {
        std::printf("  op %u rm %u%s a %08x b %08x c %08x: model %08x/%02x host %08x/%02x\n",
                    static_cast<unsigned>(op), rm, dyn ? " (frm)" : "", a, b, c, o.value,
                    o.fflags, e.v, e.fl);
      }
    }
  }
  std::printf("  instructions: %u samples, %u mismatches\n", n, bad);
  CHECK_EQ(bad, 0u);
}
