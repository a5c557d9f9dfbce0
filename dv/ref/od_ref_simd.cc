// Custom-0: packed 2x16 and 4x8 SIMD ALU operations, rounding shifts, bit fields, unary
// operations, clip and quantize (doc/isa.rst, SIMD ALU operations). The predicate register is
// rd; V is set when any lane saturated or clamped.
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

namespace {

int32_t h16(uint32_t x, unsigned i) { return static_cast<int16_t>(x >> (16 * i)); }
int32_t b8(uint32_t x, unsigned i) { return static_cast<int8_t>(x >> (8 * i)); }

int64_t clamp(int64_t v, int64_t lo, int64_t hi, bool& sat) {
  if (v < lo) {
    sat = true;
    return lo;
  }
  if (v > hi) {
    sat = true;
    return hi;
  }
  return v;
}

// (x + (sh ? 2^(sh-1) : 0)) >>> sh, exact in 64 bits.
int64_t round_shift(int64_t x, unsigned sh) {
  if (sh == 0) return x;
  return (x + (1ll << (sh - 1))) >> sh;
}

// Applies f to each 16-bit lane pair; f returns the lane result (truncated to 16 bits here).
template <typename F>
uint32_t lanes16(uint32_t a, uint32_t b, F f) {
  uint32_t r = 0;
  for (unsigned i = 0; i < 2; ++i) {
    r |= (static_cast<uint32_t>(f(h16(a, i), h16(b, i))) & 0xFFFFu) << (16 * i);
  }
  return r;
}

template <typename F>
uint32_t lanes8(uint32_t a, uint32_t b, F f) {
  uint32_t r = 0;
  for (unsigned i = 0; i < 4; ++i) {
    r |= (static_cast<uint32_t>(f(b8(a, i), b8(b, i))) & 0xFFu) << (8 * i);
  }
  return r;
}

// Count of leading bits equal to the sign bit, sign bit excluded.
uint32_t cls32(uint32_t x) { return static_cast<uint32_t>(__builtin_clrsb(static_cast<int>(x))); }

}  // namespace

void Model::exec_simd(uint32_t in) {
  const unsigned f3 = f_funct3(in);
  const unsigned f2 = f_funct2(in);
  const unsigned f_r2 = f_rs2(in);
  const uint32_t a = x_[f_rs1(in)];
  const uint32_t b = x_[f_r2];
  const int32_t sa = static_cast<int32_t>(a);
  bool v = false;
  uint32_t r = 0;
  // BF16 operations share f3 = 101 with the unary group (f2 = 00); the FPU executes them.
  if (f3 == 5 && f2 != 0) {
    exec_bf16(in);
    return;
  }
  // Decode legality first: reserved f2 of the bit-field group, unary selector, imm[4].
  if (f3 == 4 && f2 == 3) {
    illegal();
    return;
  }
  if (f3 == 5 && (f2 != 0 || f_r2 > 9)) {
    illegal();
    return;
  }
  if (f3 == 6 && f2 != 3 && bit(f_r2, 4)) {
    illegal();
    return;
  }
  if (!predicate(in, PRED_GPR, f_rd(in))) return;

  switch (f3) {
    case 0:  // ADD16 SUB16 ADDS16 SUBS16
      r = lanes16(a, b, [&](int32_t x, int32_t y) -> int32_t {
        const int64_t s = (f2 & 1u) ? static_cast<int64_t>(x) - y : static_cast<int64_t>(x) + y;
        return static_cast<int32_t>((f2 & 2u) ? clamp(s, -32768, 32767, v) : s);
      });
      break;
    case 1:  // ADD8 SUB8 ADDS8 SUBS8
      r = lanes8(a, b, [&](int32_t x, int32_t y) -> int32_t {
        const int64_t s = (f2 & 1u) ? static_cast<int64_t>(x) - y : static_cast<int64_t>(x) + y;
        return static_cast<int32_t>((f2 & 2u) ? clamp(s, -128, 127, v) : s);
      });
      break;
    case 2:  // MIN16 MAX16 MIN8 MAX8
      if (f2 < 2) {
        r = lanes16(a, b, [&](int32_t x, int32_t y) { return (f2 == 0) ? (x < y ? x : y)
                                                                      : (x > y ? x : y); });
      } else {
        r = lanes8(a, b, [&](int32_t x, int32_t y) { return (f2 == 2) ? (x < y ? x : y)
                                                                     : (x > y ? x : y); });
      }
      break;
    case 3:
      switch (f2) {
        case 0: r = (b << 16) | (a & 0xFFFFu); break;           // PKLL16
        case 1: r = (b & 0xFFFF0000u) | (a >> 16); break;       // PKHH16
        case 2: {                                              // SRAR16
          const unsigned sh = b & 15u;
          r = lanes16(a, 0, [&](int32_t x, int32_t) {
            return static_cast<int32_t>(round_shift(x, sh));
          });
          break;
        }
        default:  // SRAR
          r = static_cast<uint32_t>(round_shift(sa, b & 31u));
          break;
      }
      break;
    case 4: {  // BFEXT BFEXTU BFINS
      const unsigned pos = bits(b, 12, 8);
      const unsigned len = bits(b, 4, 0);
      if (f2 < 2) {
        const uint32_t mask = (len == 0) ? 0u : ((1u << len) - 1u);
        r = (a >> pos) & mask;
        if (f2 == 0 && len != 0 && bit(r, len - 1)) r |= ~mask;
      } else {
        const unsigned l = (len < 16) ? len : 16;
        const uint32_t mask = static_cast<uint32_t>(((1ull << l) - 1ull) << pos);
        r = (a & ~mask) | (static_cast<uint32_t>(static_cast<uint64_t>(b >> 16) << pos) & mask);
      }
      break;
    }
    case 5:  // unary, selected by the rs2 field
      switch (f_r2) {
        case 0:
          r = lanes16(a, 0, [&](int32_t x, int32_t) {
            return static_cast<int32_t>(clamp(x < 0 ? -x : x, 0, 32767, v));
          });
          break;
        case 1:
          r = lanes8(a, 0, [&](int32_t x, int32_t) {
            return static_cast<int32_t>(clamp(x < 0 ? -x : x, 0, 127, v));
          });
          break;
        case 2: {
          const int64_t m = (sa < 0) ? -static_cast<int64_t>(sa) : sa;
          r = static_cast<uint32_t>(clamp(m, 0, 0x7FFFFFFF, v));
          break;
        }
        case 3: r = cls32(a); break;
        case 4:
          r = lanes16(a, 0, [&](int32_t x, int32_t) {
            return static_cast<int32_t>(cls32(static_cast<uint32_t>(x)) - 16u);
          });
          break;
        case 5: r = (static_cast<uint32_t>(b8(a, 1)) << 16) | (static_cast<uint32_t>(b8(a, 0)) &
                                                             0xFFFFu); break;
        case 6: r = (static_cast<uint32_t>(b8(a, 3)) << 16) | (static_cast<uint32_t>(b8(a, 2)) &
                                                             0xFFFFu); break;
        case 7: r = (bits(a, 15, 8) << 16) | bits(a, 7, 0); break;
        case 8: r = (bits(a, 31, 24) << 16) | bits(a, 23, 16); break;
        default: r = (a << 16) | (a >> 16); break;
      }
      break;
    case 6: {  // SLLI16 SRAI16 SRARI16 SRARI
      const unsigned sh = f_r2;
      switch (f2) {
        case 0:
          r = lanes16(a, 0, [&](int32_t x, int32_t) { return static_cast<int32_t>(
                                                           static_cast<uint32_t>(x) << sh); });
          break;
        case 1:
          r = lanes16(a, 0, [&](int32_t x, int32_t) { return x >> sh; });
          break;
        case 2:
          r = lanes16(a, 0, [&](int32_t x, int32_t) {
            return static_cast<int32_t>(round_shift(x, sh));
          });
          break;
        default:
          r = static_cast<uint32_t>(round_shift(sa, sh));
          break;
      }
      break;
    }
    default: {  // CLIPI CLIPUI QNT8 QNT16, n = rs2 field
      const unsigned n = f_r2;
      switch (f2) {
        case 0: r = static_cast<uint32_t>(clamp(sa, -(1ll << n), (1ll << n) - 1, v)); break;
        case 1: r = static_cast<uint32_t>(clamp(sa, 0, (1ll << n) - 1, v)); break;
        case 2: r = static_cast<uint32_t>(clamp(round_shift(sa, n), -128, 127, v)); break;
        default: r = static_cast<uint32_t>(clamp(round_shift(sa, n), -32768, 32767, v)); break;
      }
      break;
    }
  }
  wr_gpr(f_rd(in), r, v);
}

}  // namespace od_ref
