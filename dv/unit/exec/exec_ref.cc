// Reference model of the integer execute operations (see exec_ref.h). Every formula is the one
// of doc/isa.rst, evaluated on int64_t so nothing overflows before the stated clamp or
// truncation.
#include "exec_ref.h"

namespace exec_ref {

namespace {

// Signed value of the w-bit lane at bit position lsb
int64_t lane_s(uint32_t x, int lsb, int w) {
  uint64_t v = (x >> lsb) & ((1ull << w) - 1);
  if (v & (1ull << (w - 1))) return static_cast<int64_t>(v) - (1ll << w);
  return static_cast<int64_t>(v);
}

uint32_t lane_u(uint32_t x, int lsb, int w) {
  return static_cast<uint32_t>((x >> lsb) & ((1ull << w) - 1));
}

uint32_t put_lane(uint32_t x, int lsb, int w, int64_t v) {
  uint64_t mask = ((1ull << w) - 1) << lsb;
  uint64_t bits = (static_cast<uint64_t>(v) << lsb) & mask;
  return static_cast<uint32_t>((x & ~mask) | bits);
}

int64_t clamp(int64_t v, int64_t lo, int64_t hi, bool *sat) {
  if (v < lo) {
    *sat = true;
    return lo;
  }
  if (v > hi) {
    *sat = true;
    return hi;
  }
  return v;
}

// Arithmetic shift right of an exact value (floor division by 2^sh)
int64_t asr(int64_t v, int sh) {
  if (sh == 0) return v;
  int64_t d = 1ll << sh;
  int64_t q = v / d;
  if ((v % d) != 0 && v < 0) q -= 1;
  return q;
}

// Rounding shift right: (x + (sh ? 2^(sh-1) : 0)) >>> sh, exact
int64_t round_shift(int64_t x, int sh) {
  if (sh == 0) return x;
  return asr(x + (1ll << (sh - 1)), sh);
}

int64_t sext32(uint32_t x) { return static_cast<int64_t>(static_cast<int32_t>(x)); }

// Per-lane binary operation over lanes of width w; op returns the exact lane result
template <typename F>
uint32_t lanewise(uint32_t a, uint32_t b, int w, bool saturate, bool *sat, F f) {
  uint32_t r = 0;
  int64_t lo = -(1ll << (w - 1));
  int64_t hi = (1ll << (w - 1)) - 1;
  for (int lsb = 0; lsb < 32; lsb += w) {
    int64_t v = f(lane_s(a, lsb, w), lane_s(b, lsb, w));
    if (saturate) v = clamp(v, lo, hi, sat);
    r = put_lane(r, lsb, w, v);
  }
  return r;
}

// Number of leading bits below the sign bit that equal it, over w bits
uint32_t cls(uint32_t x, int w) {
  int sign = (x >> (w - 1)) & 1;
  uint32_t n = 0;
  for (int i = w - 2; i >= 0; --i) {
    if (static_cast<int>((x >> i) & 1) != sign) break;
    ++n;
  }
  return n;
}

const char *const kNames[NUM_ALU_OPS] = {
    "ADD",    "SUB",    "SLL",    "SLT",     "SLTU",    "XOR",    "SRL",   "SRA",    "OR",
    "AND",    "PASSB",  "ADD16",  "SUB16",   "ADDS16",  "SUBS16", "ADD8",  "SUB8",   "ADDS8",
    "SUBS8",  "MIN16",  "MAX16",  "MIN8",    "MAX8",    "PKLL16", "PKHH16", "SRAR16", "SRAR",
    "BFEXT",  "BFEXTU", "BFINS",  "ABS16",   "ABS8",    "ABS",    "CLS",   "CLS16",  "UNPKL8",
    "UNPKH8", "UNPKL8U", "UNPKH8U", "SWAP16", "SLL16",  "SRA16",  "CLIP",  "CLIPU",  "QNT8",
    "QNT16",  "CMPEQ",  "CMPNE",  "CMPLT",   "CMPGE",   "CMPLTU", "CMPGEU"};

}  // namespace

const char *alu_op_name(int op) {
  if (op < 0 || op >= NUM_ALU_OPS) return "?";
  return kNames[op];
}

AluResult alu(int op, uint32_t a, uint32_t b) {
  AluResult r{0, false, false};
  bool sat = false;
  int sh5 = b & 31;
  int sh4 = b & 15;
  switch (op) {
    case ADD: r.value = a + b; break;
    case SUB: r.value = a - b; break;
    case SLL: r.value = a << sh5; break;
    case SLT: r.value = sext32(a) < sext32(b); break;
    case SLTU: r.value = a < b; break;
    case XOR: r.value = a ^ b; break;
    case SRL: r.value = a >> sh5; break;
    case SRA: r.value = static_cast<uint32_t>(asr(sext32(a), sh5)); break;
    case OR: r.value = a | b; break;
    case AND: r.value = a & b; break;
    case PASSB: r.value = b; break;
    case ADD16:
      r.value = lanewise(a, b, 16, false, &sat, [](int64_t x, int64_t y) { return x + y; });
      break;
    case SUB16:
      r.value = lanewise(a, b, 16, false, &sat, [](int64_t x, int64_t y) { return x - y; });
      break;
    case ADDS16:
      r.value = lanewise(a, b, 16, true, &sat, [](int64_t x, int64_t y) { return x + y; });
      break;
    case SUBS16:
      r.value = lanewise(a, b, 16, true, &sat, [](int64_t x, int64_t y) { return x - y; });
      break;
    case ADD8:
      r.value = lanewise(a, b, 8, false, &sat, [](int64_t x, int64_t y) { return x + y; });
      break;
    case SUB8:
      r.value = lanewise(a, b, 8, false, &sat, [](int64_t x, int64_t y) { return x - y; });
      break;
    case ADDS8:
      r.value = lanewise(a, b, 8, true, &sat, [](int64_t x, int64_t y) { return x + y; });
      break;
    case SUBS8:
      r.value = lanewise(a, b, 8, true, &sat, [](int64_t x, int64_t y) { return x - y; });
      break;
    case MIN16:
      r.value = lanewise(a, b, 16, false, &sat, [](int64_t x, int64_t y) { return x < y ? x : y; });
      break;
    case MAX16:
      r.value = lanewise(a, b, 16, false, &sat, [](int64_t x, int64_t y) { return x > y ? x : y; });
      break;
    case MIN8:
      r.value = lanewise(a, b, 8, false, &sat, [](int64_t x, int64_t y) { return x < y ? x : y; });
      break;
    case MAX8:
      r.value = lanewise(a, b, 8, false, &sat, [](int64_t x, int64_t y) { return x > y ? x : y; });
      break;
    case PKLL16: r.value = (lane_u(b, 0, 16) << 16) | lane_u(a, 0, 16); break;
    case PKHH16: r.value = (lane_u(b, 16, 16) << 16) | lane_u(a, 16, 16); break;
    case SRAR16:
      for (int lsb = 0; lsb < 32; lsb += 16) {
        r.value = put_lane(r.value, lsb, 16, round_shift(lane_s(a, lsb, 16), sh4));
      }
      break;
    case SRAR: r.value = static_cast<uint32_t>(round_shift(sext32(a), sh5)); break;
    case BFEXT:
    case BFEXTU:
    case BFINS: {
      int pos = (b >> 8) & 31;
      int len = b & 31;
      if (op == BFINS) {
        int l = len < 16 ? len : 16;
        uint64_t mask = (((1ull << l) - 1) << pos) & 0xFFFFFFFFull;
        uint64_t val = (static_cast<uint64_t>(b >> 16) << pos) & mask;
        r.value = static_cast<uint32_t>((a & ~mask) | val);
      } else {
        uint32_t t = a >> pos;
        uint32_t f = static_cast<uint32_t>(t & ((1ull << len) - 1));
        if (op == BFEXT && len != 0 && ((f >> (len - 1)) & 1)) {
          f |= static_cast<uint32_t>(~((1ull << len) - 1));
        }
        r.value = f;
      }
      break;
    }
    case ABS16:
    case ABS8: {
      int w = op == ABS16 ? 16 : 8;
      for (int lsb = 0; lsb < 32; lsb += w) {
        int64_t v = lane_s(a, lsb, w);
        v = clamp(v < 0 ? -v : v, 0, (1ll << (w - 1)) - 1, &sat);
        r.value = put_lane(r.value, lsb, w, v);
      }
      break;
    }
    case ABS: {
      int64_t v = sext32(a);
      r.value = static_cast<uint32_t>(clamp(v < 0 ? -v : v, 0, 0x7FFFFFFFll, &sat));
      break;
    }
    case CLS: r.value = cls(a, 32); break;
    case CLS16: r.value = cls(a & 0xFFFF, 16) | (cls(a >> 16, 16) << 16); break;
    case UNPKL8:
      r.value = put_lane(put_lane(0, 0, 16, lane_s(a, 0, 8)), 16, 16, lane_s(a, 8, 8));
      break;
    case UNPKH8:
      r.value = put_lane(put_lane(0, 0, 16, lane_s(a, 16, 8)), 16, 16, lane_s(a, 24, 8));
      break;
    case UNPKL8U: r.value = lane_u(a, 0, 8) | (lane_u(a, 8, 8) << 16); break;
    case UNPKH8U: r.value = lane_u(a, 16, 8) | (lane_u(a, 24, 8) << 16); break;
    case SWAP16: r.value = (a << 16) | (a >> 16); break;
    case SLL16:
      for (int lsb = 0; lsb < 32; lsb += 16) {
        r.value = put_lane(r.value, lsb, 16, static_cast<int64_t>(lane_u(a, lsb, 16)) << sh4);
      }
      break;
    case SRA16:
      for (int lsb = 0; lsb < 32; lsb += 16) {
        r.value = put_lane(r.value, lsb, 16, asr(lane_s(a, lsb, 16), sh4));
      }
      break;
    case CLIP:
      r.value = static_cast<uint32_t>(
          clamp(sext32(a), -(1ll << sh5), (1ll << sh5) - 1, &sat));
      break;
    case CLIPU:
      r.value = static_cast<uint32_t>(clamp(sext32(a), 0, (1ll << sh5) - 1, &sat));
      break;
    case QNT8:
    case QNT16: {
      int w = op == QNT8 ? 8 : 16;
      int64_t t = round_shift(sext32(a), sh5);
      r.value = static_cast<uint32_t>(clamp(t, -(1ll << (w - 1)), (1ll << (w - 1)) - 1, &sat));
      break;
    }
    case CMPEQ: r.cmp = a == b; break;
    case CMPNE: r.cmp = a != b; break;
    case CMPLT: r.cmp = sext32(a) < sext32(b); break;
    case CMPGE: r.cmp = sext32(a) >= sext32(b); break;
    case CMPLTU: r.cmp = a < b; break;
    case CMPGEU: r.cmp = a >= b; break;
    default: break;
  }
  if (op >= CMPEQ && op <= CMPGEU) r.value = r.cmp;
  r.sat = sat;
  return r;
}

uint32_t mul(int op, uint32_t a, uint32_t b) {
  __int128 sa = sext32(a);
  __int128 ua = a;
  __int128 sb = sext32(b);
  __int128 ub = b;
  __int128 p = 0;
  switch (op) {
    case MUL: p = sa * sb; return static_cast<uint32_t>(p);
    case MULH: p = sa * sb; break;
    case MULHSU: p = sa * ub; break;
    default: p = ua * ub; break;
  }
  return static_cast<uint32_t>(static_cast<uint64_t>(p >> 32));
}

uint32_t div(int op, uint32_t a, uint32_t b) {
  int64_t sa = sext32(a);
  int64_t sb = sext32(b);
  switch (op) {
    case DIV:
      if (b == 0) return 0xFFFFFFFFu;
      if (sa == -2147483648ll && sb == -1) return 0x80000000u;
      return static_cast<uint32_t>(sa / sb);     // C++ truncates toward zero, as RV32M
    case DIVU:
      if (b == 0) return 0xFFFFFFFFu;
      return a / b;
    case REM:
      if (b == 0) return a;
      if (sa == -2147483648ll && sb == -1) return 0;
      return static_cast<uint32_t>(sa % sb);     // sign of the dividend, as RV32M
    default:
      if (b == 0) return a;
      return a % b;
  }
}

}  // namespace exec_ref
