// MAC unit operations (custom-3, f3 = 110) and accumulator operations (f3 = 111): dual and
// summed 16x16 multiply-accumulate with Q15 fractional mode, 4x8 dot products, the complex MAC
// into an accumulator pair, 40-bit saturation, extraction with shift, rounding and saturation,
// and accumulator moves.
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

namespace {

int64_t lane16(uint32_t x, unsigned i) { return static_cast<int16_t>(x >> (16 * i)); }

// P(x, y): integer sext(x) * sext(y); fractional (x * y) << 1 with -1 x -1 saturated to
// 2^31 - 1 (sets sat).
int64_t product(int64_t x, int64_t y, bool frac, bool& sat) {
  if (!frac) return x * y;
  if (x == -32768 && y == -32768) {
    sat = true;
    return 0x7FFFFFFFll;
  }
  return (x * y) * 2;
}

int64_t sat40(int64_t v, bool& sat) {
  if (v > ACC_MAX) {
    sat = true;
    return ACC_MAX;
  }
  if (v < ACC_MIN) {
    sat = true;
    return ACC_MIN;
  }
  return v;
}

int64_t dot4(uint32_t a, uint32_t b, bool a_signed, bool b_signed) {
  int64_t s = 0;
  for (unsigned i = 0; i < 4; ++i) {
    const uint32_t ua = bits(a, 8 * i + 7, 8 * i);
    const uint32_t ub = bits(b, 8 * i + 7, 8 * i);
    const int64_t x = a_signed ? static_cast<int8_t>(ua) : static_cast<int64_t>(ua);
    const int64_t y = b_signed ? static_cast<int8_t>(ub) : static_cast<int64_t>(ub);
    s += x * y;
  }
  return s;
}

// r = t shifted right by sh with rounding rnd (0 truncate, 1 round half up, 2 half to even).
int64_t extract_round(int64_t t, unsigned sh, unsigned rnd) {
  if (sh == 0) return t;
  const int64_t q = t >> sh;
  if (rnd == 0) return q;
  if (rnd == 1) return (t + (1ll << (sh - 1))) >> sh;
  const int64_t f = t & ((1ll << sh) - 1);
  const int64_t half = 1ll << (sh - 1);
  if (f > half || (f == half && (q & 1))) return q + 1;
  return q;
}

uint32_t ext32(int64_t r, bool sat_en, bool& sat) {
  if (!sat_en) return static_cast<uint32_t>(r);
  if (r > 0x7FFFFFFFll) {
    sat = true;
    return 0x7FFFFFFFu;
  }
  if (r < -0x80000000ll) {
    sat = true;
    return 0x80000000u;
  }
  return static_cast<uint32_t>(r);
}

uint32_t ext16(int64_t r, bool sat_en, bool& sat) {
  if (sat_en) {
    if (r > 32767) {
      sat = true;
      return 0x7FFFu;
    }
    if (r < -32768) {
      sat = true;
      return 0x8000u;
    }
  }
  return static_cast<uint32_t>(r) & 0xFFFFu;
}

}  // namespace

void Model::exec_mac(uint32_t in) {
  const unsigned a = bits(in, 8, 7);
  const unsigned op4 = (bit(in, 25) << 3) | bits(in, 11, 9);
  const bool frac = bit(in, 26) != 0;
  const bool dual = op4 <= 2;
  if (op4 >= 11 && op4 <= 13) {
    exec_cmac(in);
    return;
  }
  if (op4 > 10 || (op4 >= 8 && frac) || (dual && (a & 1u))) {
    illegal();
    return;
  }
  if (!predicate(in, PRED_ACC, a)) return;
  const uint32_t x = x_[f_rs1(in)];
  const uint32_t y = x_[f_rs2(in)];
  const int64_t lo1 = lane16(x, 0);
  const int64_t hi1 = lane16(x, 1);
  const int64_t lo2 = lane16(y, 0);
  const int64_t hi2 = lane16(y, 1);
  if (dual) {
    bool v0 = false;
    bool v1 = false;
    int64_t p0 = product(lo1, lo2, frac, v0);
    int64_t p1 = product(hi1, hi2, frac, v1);
    int64_t r0;
    int64_t r1;
    if (op4 == 0) {
      r0 = sat40(acc_[a] + p0, v0);
      r1 = sat40(acc_[a + 1] + p1, v1);
    } else if (op4 == 1) {
      r0 = sat40(acc_[a] - p0, v0);
      r1 = sat40(acc_[a + 1] - p1, v1);
    } else {
      r0 = p0;
      r1 = p1;
    }
    wr_acc(a, r0, v0);
    wr_acc(a + 1, r1, v1);
    return;
  }
  bool v = false;
  int64_t r;
  switch (op4) {
    case 3: r = sat40(acc_[a] + (product(lo1, lo2, frac, v) + product(hi1, hi2, frac, v)), v);
      break;
    case 4: r = sat40(acc_[a] - (product(lo1, lo2, frac, v) + product(hi1, hi2, frac, v)), v);
      break;
    case 5: r = product(lo1, lo2, frac, v) + product(hi1, hi2, frac, v); break;
    case 6: r = sat40(acc_[a] + (product(lo1, hi2, frac, v) + product(hi1, lo2, frac, v)), v);
      break;
    case 7: r = sat40(acc_[a] + product(lo1, lo2, frac, v), v); break;
    case 8: r = sat40(acc_[a] + dot4(x, y, true, true), v); break;
    case 9: r = sat40(acc_[a] + dot4(x, y, false, false), v); break;
    default: r = sat40(acc_[a] + dot4(x, y, true, false), v); break;
  }
  wr_acc(a, r, v);
}

// Complex MAC (doc/isa.rst, Complex MAC): op4 1011 CMAC, 1100 CMSU, 1101 CMUL; p = [8] selects
// the pair re = acc[2p], im = acc[2p + 1]; c = [7] the conjugate form x * conj(y). Each of the
// four products is P() of the MAC table (its fractional -1 x -1 saturation sets V of the
// accumulator it feeds); R and I and the accumulates are exact (64-bit) and saturated to 40 bits
// once. CMUL writes R and I unsaturated (|R|, |I| <= 2^32 fit). The predicate register is re.
void Model::exec_cmac(uint32_t in) {
  const unsigned op4 = (bit(in, 25) << 3) | bits(in, 11, 9);
  const unsigned re = 2u * bit(in, 8);
  const bool conj = bit(in, 7) != 0;
  const bool frac = bit(in, 26) != 0;
  if (!cfg_.has_cmac) {
    illegal();
    return;
  }
  if (!predicate(in, PRED_ACC, re)) return;
  const uint32_t x = x_[f_rs1(in)];
  const uint32_t y = x_[f_rs2(in)];
  const int64_t lo1 = lane16(x, 0);
  const int64_t hi1 = lane16(x, 1);
  const int64_t lo2 = lane16(y, 0);
  const int64_t hi2 = lane16(y, 1);
  bool v_re = false;
  bool v_im = false;
  const int64_t ll = product(lo1, lo2, frac, v_re);
  const int64_t hh = product(hi1, hi2, frac, v_re);
  const int64_t lh = product(lo1, hi2, frac, v_im);
  const int64_t hl = product(hi1, lo2, frac, v_im);
  const int64_t r = conj ? ll + hh : ll - hh;
  const int64_t i = conj ? hl - lh : lh + hl;
  int64_t nre;
  int64_t nim;
  if (op4 == 11) {
    nre = sat40(acc_[re] + r, v_re);
    nim = sat40(acc_[re + 1] + i, v_im);
  } else if (op4 == 12) {
    nre = sat40(acc_[re] - r, v_re);
    nim = sat40(acc_[re + 1] - i, v_im);
  } else {
    nre = r;
    nim = i;
  }
  wr_acc(re, nre, v_re);      // acc_wdata[0]: the real part
  wr_acc(re + 1, nim, v_im);  // acc_wdata[1]: the imaginary part
}

void Model::exec_acc(uint32_t in) {
  const unsigned f2 = f_funct2(in);
  const unsigned s = bits(in, 16, 15);
  const unsigned d = bits(in, 8, 7);
  const unsigned sh = bits(in, 24, 20);
  const unsigned rnd = bits(in, 18, 17);
  const bool sat_en = bit(in, 19) != 0;
  const unsigned rd = f_rd(in);
  if (f2 != 3) {  // EXTR, EXTRH, EXTRP
    if (rnd == 3 || (f2 == 2 && (s & 1u))) {
      illegal();
      return;
    }
    if (!predicate(in, PRED_GPR, rd)) return;
    bool v = false;
    uint32_t r;
    if (f2 == 0) {
      r = ext32(extract_round(acc_[s], sh, rnd), sat_en, v);
    } else if (f2 == 1) {
      r = static_cast<uint32_t>(sext(ext16(extract_round(acc_[s], sh, rnd), sat_en, v), 16));
    } else {
      const uint32_t lo = ext16(extract_round(acc_[s], sh, rnd), sat_en, v);
      const uint32_t hi = ext16(extract_round(acc_[s + 1], sh, rnd), sat_en, v);
      r = (hi << 16) | lo;
    }
    wr_gpr(rd, r, v);
    return;
  }
  // ACCMOV: operation in [24:20]
  const unsigned op = sh;
  if (op > 5 || (op <= 1 && bits(in, 19, 17) != 0) || (op >= 2 && bits(in, 11, 9) != 0)) {
    illegal();
    return;
  }
  if (op <= 1) {
    if (!predicate(in, PRED_GPR, rd)) return;
    const uint64_t u = static_cast<uint64_t>(acc_[s]);
    const uint32_t r = (op == 0) ? static_cast<uint32_t>(u)
                                 : static_cast<uint32_t>(sext(bits(static_cast<uint32_t>(u >> 32),
                                                                   7, 0), 8));
    wr_gpr(rd, r, false);
    return;
  }
  if (!predicate(in, PRED_ACC, d)) return;
  const uint32_t src = x_[f_rs1(in)];
  int64_t nv;
  switch (op) {
    case 2: nv = static_cast<int32_t>(src); break;                                   // ACCWL
    case 3: nv = sext64((static_cast<uint64_t>(src & 0xFFu) << 32) |                  // ACCWH
                        (static_cast<uint64_t>(acc_[d]) & 0xFFFFFFFFull), 40);
      break;
    case 4: nv = 0; break;                                                           // ACCCLR
    default: nv = acc_[s]; break;                                                    // ACCMV
  }
  wr_acc(d, nv, false);
}

}  // namespace od_ref
