// SIMD ALU (custom-0) tests: hand-computed vectors for every operation, V flag behaviour,
// illegal encodings, and a random comparison against formulas written here from the
// specification text.
#include <random>

#include "od_ref_test.h"

using namespace odt;
using namespace odt::dsp;

namespace {

// One vector: f3, f2, rs2 field (register x2 or the selector/immediate), operands, result.
struct Vec {
  const char* what;
  unsigned f3;
  unsigned f2;
  unsigned rs2f;
  uint32_t a;
  uint32_t b;
  uint32_t exp;
  bool v;
};

const Vec kVecs[] = {
    {"ADD16 wrap", 0, 0, 2, 0x7FFF0001u, 0x00010002u, 0x80000003u, false},
    {"SUB16 borrow", 0, 1, 2, 0x00000001u, 0x00010002u, 0xFFFFFFFFu, false},
    {"ADDS16 both sat", 0, 2, 2, 0x7FFF8000u, 0x00018000u, 0x7FFF8000u, true},
    {"ADDS16 no sat", 0, 2, 2, 0x00100020u, 0x00010002u, 0x00110022u, false},
    {"SUBS16 both sat", 0, 3, 2, 0x80007FFFu, 0x0001FFFFu, 0x80007FFFu, true},
    {"ADD8 wrap", 1, 0, 2, 0x7F01FF80u, 0x01010180u, 0x80020000u, false},
    {"SUB8", 1, 1, 2, 0x00000000u, 0x01020304u, 0xFFFEFDFCu, false},
    {"ADDS8", 1, 2, 2, 0x7F80107Fu, 0x01800101u, 0x7F80117Fu, true},
    {"SUBS8", 1, 3, 2, 0x80057F00u, 0x01FFFF01u, 0x80067FFFu, true},
    {"MIN16", 2, 0, 2, 0x80000005u, 0x7FFFFFFBu, 0x8000FFFBu, false},
    {"MAX16", 2, 1, 2, 0x80000005u, 0x7FFFFFFBu, 0x7FFF0005u, false},
    {"MIN8", 2, 2, 2, 0x807F01FFu, 0x7F80FF01u, 0x8080FFFFu, false},
    {"MAX8", 2, 3, 2, 0x807F01FFu, 0x7F80FF01u, 0x7F7F0101u, false},
    {"PKLL16", 3, 0, 2, 0x11112222u, 0x33334444u, 0x44442222u, false},
    {"PKHH16", 3, 1, 2, 0x11112222u, 0x33334444u, 0x33331111u, false},
    {"SRAR16 sh1", 3, 2, 2, 0x0003FFFDu, 0x00000001u, 0x0002FFFFu, false},
    {"SRAR16 sh0 (rs2[3:0]=0)", 3, 2, 2, 0x12345678u, 0x00000010u, 0x12345678u, false},
    {"SRAR16 sh15", 3, 2, 2, 0x40007FFFu, 0x0000000Fu, 0x00010001u, false},
    {"SRAR16 sh15 neg", 3, 2, 2, 0x80000000u, 0x0000000Fu, 0xFFFF0000u, false},
    {"SRAR 5>>2", 3, 3, 2, 0x00000005u, 0xFFFFFFE2u, 0x00000001u, false},
    {"SRAR -6>>2", 3, 3, 2, 0xFFFFFFFAu, 0x00000002u, 0xFFFFFFFFu, false},
    {"SRAR max>>31", 3, 3, 2, 0x7FFFFFFFu, 0x0000001Fu, 0x00000001u, false},
    {"SRAR min>>31", 3, 3, 2, 0x80000000u, 0x0000001Fu, 0xFFFFFFFFu, false},
    {"BFEXTU pos4 len8", 4, 1, 2, 0xF0F0A5C3u, 0x00000408u, 0x0000005Cu, false},
    {"BFEXT pos4 len8", 4, 0, 2, 0xF0F0A5C3u, 0x00000408u, 0x0000005Cu, false},
    {"BFEXT pos8 len8 neg", 4, 0, 2, 0xF0F0A5C3u, 0x00000808u, 0xFFFFFFA5u, false},
    {"BFEXT len0", 4, 0, 2, 0xF0F0A5C3u, 0x00000800u, 0x00000000u, false},
    {"BFEXTU len0", 4, 1, 2, 0xF0F0A5C3u, 0x00001F00u, 0x00000000u, false},
    {"BFEXT pos28 len8", 4, 0, 2, 0xF0F0A5C3u, 0x00001C08u, 0x0000000Fu, false},
    {"BFINS pos4 len8", 4, 2, 2, 0xFFFFFFFFu, 0x00000408u, 0xFFFFF00Fu, false},
    {"BFINS pos12 len16", 4, 2, 2, 0x12345678u, 0xABCD0C10u, 0x1ABCD678u, false},
    {"BFINS len20 clamps to 16", 4, 2, 2, 0x12345678u, 0xABCD0C14u, 0x1ABCD678u, false},
    {"BFINS pos24 truncated", 4, 2, 2, 0x12345678u, 0xABCD1810u, 0xCD345678u, false},
    {"ABS16", 5, 0, 0, 0x8000FFFFu, 0, 0x7FFF0001u, true},
    {"ABS16 no sat", 5, 0, 0, 0x0005FFFDu, 0, 0x00050003u, false},
    {"ABS8", 5, 0, 1, 0x80FF7F01u, 0, 0x7F017F01u, true},
    {"ABS min", 5, 0, 2, 0x80000000u, 0, 0x7FFFFFFFu, true},
    {"ABS -2", 5, 0, 2, 0xFFFFFFFEu, 0, 0x00000002u, false},
    {"CLS 0", 5, 0, 3, 0x00000000u, 0, 31u, false},
    {"CLS -1", 5, 0, 3, 0xFFFFFFFFu, 0, 31u, false},
    {"CLS 0x00010000", 5, 0, 3, 0x00010000u, 0, 14u, false},
    {"CLS 0x80000000", 5, 0, 3, 0x80000000u, 0, 0u, false},
    {"CLS 0xC0000000", 5, 0, 3, 0xC0000000u, 0, 1u, false},
    {"CLS16", 5, 0, 4, 0x0000FFFFu, 0, 0x000F000Fu, false},
    {"CLS16 b", 5, 0, 4, 0x0001C000u, 0, 0x000E0001u, false},
    {"UNPKL8", 5, 0, 5, 0x1234807Fu, 0, 0xFF80007Fu, false},
    {"UNPKH8", 5, 0, 6, 0x807F1234u, 0, 0xFF80007Fu, false},
    {"UNPKL8U", 5, 0, 7, 0x1234807Fu, 0, 0x0080007Fu, false},
    {"UNPKH8U", 5, 0, 8, 0x807F1234u, 0, 0x0080007Fu, false},
    {"SWAP16", 5, 0, 9, 0x12345678u, 0, 0x56781234u, false},
    {"SLLI16 1", 6, 0, 1, 0x80014003u, 0, 0x00028006u, false},
    {"SRAI16 15", 6, 1, 15, 0x80007FFFu, 0, 0xFFFF0000u, false},
    {"SRAI16 4", 6, 1, 4, 0xF0000100u, 0, 0xFF000010u, false},
    {"SRARI16 1", 6, 2, 1, 0x0003FFFDu, 0, 0x0002FFFFu, false},
    {"SRARI 2", 6, 3, 2, 0xFFFFFFFAu, 0, 0xFFFFFFFFu, false},
    {"SRARI 2 pos", 6, 3, 2, 0x00000006u, 0, 0x00000002u, false},
    {"SRARI 0", 6, 3, 0, 0x87654321u, 0, 0x87654321u, false},
    {"SRARI 16", 6, 3, 16, 0x00018000u, 0, 0x00000002u, false},
    {"CLIPI 7 hi", 7, 0, 7, 1000u, 0, 127u, true},
    {"CLIPI 7 lo", 7, 0, 7, static_cast<uint32_t>(-1000), 0, 0xFFFFFF80u, true},
    {"CLIPI 7 in", 7, 0, 7, 100u, 0, 100u, false},
    {"CLIPI 0", 7, 0, 0, 5u, 0, 0u, true},
    {"CLIPI 31", 7, 0, 31, 0x80000000u, 0, 0x80000000u, false},
    {"CLIPUI 8 neg", 7, 1, 8, static_cast<uint32_t>(-5), 0, 0u, true},
    {"CLIPUI 8 hi", 7, 1, 8, 300u, 0, 255u, true},
    {"CLIPUI 8 in", 7, 1, 8, 200u, 0, 200u, false},
    {"CLIPUI 31 min", 7, 1, 31, 0x80000000u, 0, 0u, true},
    {"CLIPUI 31 max", 7, 1, 31, 0x7FFFFFFFu, 0, 0x7FFFFFFFu, false},
    {"QNT8 sat", 7, 2, 4, 0x00001234u, 0, 0x0000007Fu, true},
    {"QNT8 max exact", 7, 2, 4, 0x000007F7u, 0, 0x0000007Fu, false},
    {"QNT8 min exact", 7, 2, 4, 0xFFFFF7F8u, 0, 0xFFFFFF80u, false},
    {"QNT8 below min", 7, 2, 4, 0xFFFFF7F7u, 0, 0xFFFFFF80u, true},
    {"QNT8 33-bit round", 7, 2, 1, 0x7FFFFFFFu, 0, 0x0000007Fu, true},
    {"QNT8 n0", 7, 2, 0, 100u, 0, 100u, false},
    {"QNT16 sat", 7, 3, 16, 0x7FFFFFFFu, 0, 0x00007FFFu, true},
    {"QNT16 Q31 to Q15", 7, 3, 16, 0x12345678u, 0, 0x00001234u, false},
    {"QNT16 n0 min", 7, 3, 0, 0xFFFF8000u, 0, 0xFFFF8000u, false},
};

}  // namespace

TEST_CASE(simd_hand_vectors) {
  for (const Vec& v : kVecs) {
    const Res r = run_alu(simd(v.f3, v.f2, 3, 1, v.rs2f), v.a, v.b);
    if (r.v != v.exp || r.sat != v.v) {
      char buf[200];
      std::snprintf(buf, sizeof(buf), "%s: got 0x%08x V=%d, expected 0x%08x V=%d", v.what, r.v,
                    r.sat, v.exp, v.v);
      fail_check(__FILE__, __LINE__, buf);
    }
  }
}

TEST_CASE(simd_retire_record) {
  Rig t;
  const od_ref::Retire& r = t.exec2(simd(0, 2, 7, 1, 2), 0x7FFF0000u, 0x00010000u);
  CHECK(r.valid);
  CHECK(!r.trap);
  CHECK(!r.pred_off);
  CHECK(!r.rvc);
  CHECK_EQ(r.raw, simd(0, 2, 7, 1, 2));
  CHECK(r.gpr_we);
  CHECK_EQ(r.gpr_waddr, 7);
  CHECK_EQ(r.gpr_wdata, 0x7FFF0000u);
  CHECK_EQ(r.next_pc, 4);
  CHECK_EQ(t.m.csr(0x801), 1u << 7);  // V of x7
  // A following non-saturating write clears V
  t.op(simd(0, 0, 7, 1, 2));
  t.step();
  CHECK_EQ(t.m.csr(0x801), 0u);
}

TEST_CASE(simd_rd_x0_discards) {
  Rig t;
  const od_ref::Retire& r = t.exec2(simd(0, 2, 0, 1, 2), 0x7FFF0000u, 0x00010000u);
  CHECK(!r.gpr_we);
  CHECK_EQ(t.m.gpr(0), 0);
  CHECK_EQ(t.m.csr(0x801), 0u);
}

TEST_CASE(simd_illegal_encodings) {
  const uint32_t bad[] = {
      simd(4, 3, 3, 1, 2),   // bit-field group f2 = 11 reserved
      simd(5, 1, 3, 1, 0),   // f2 != 0: BF16 (BFDOT), illegal without the FPU (this rig)
      simd(5, 0, 3, 1, 10),  // unary selector 10
      simd(5, 0, 3, 1, 31),
      simd(6, 0, 3, 1, 16),  // SLLI16 imm[4] = 1
      simd(6, 1, 3, 1, 17),
      simd(6, 2, 3, 1, 31),
      simd(0, 0, 3, 1, 2, PD(0, true)),  // pred 01000 reserved
      simd(0, 0, 3, 1, 2, PD(5)),        // dynamic conditions 5..7 reserved
      simd(0, 0, 3, 1, 2, PD(6, true)),
      simd(0, 0, 3, 1, 2, PD(7)),
  };
  for (uint32_t insn : bad) {
    Rig t;
    const od_ref::Retire& r = t.exec2(insn, 1, 2);
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, insn);
    CHECK(!r.gpr_we);
    CHECK_EQ(t.m.gpr(3), 0);
    CHECK_EQ(t.m.csr(0x341), 0);  // mepc
    CHECK_EQ(t.m.csr(0x343), insn);
  }
  // SRARI with imm[4] = 1 is legal (shift 16..31)
  Rig t;
  CHECK(!t.exec2(simd(6, 3, 3, 1, 31), 0x40000000u, 0).trap);
  CHECK_EQ(t.m.gpr(3), 1u);
}

// ---------------------------------------------------------------------------------------------
// Random comparison against independent formulas written from the specification text.
// ---------------------------------------------------------------------------------------------
namespace {

int64_t sx(uint64_t v, unsigned w) {  // value of a w-bit two's-complement field
  const uint64_t m = (w == 64) ? ~0ull : ((1ull << w) - 1);
  v &= m;
  return (v >> (w - 1)) ? static_cast<int64_t>(v) - static_cast<int64_t>(1ull << w)
                        : static_cast<int64_t>(v);
}
int64_t floordiv_pow2(int64_t x, unsigned sh) {  // floor(x / 2^sh)
  const int64_t d = 1ll << sh;
  int64_t q = x / d;
  if ((x % d) != 0 && x < 0) q -= 1;
  return q;
}
int64_t rshift_round(int64_t x, unsigned sh) {
  return sh == 0 ? x : floordiv_pow2(x + (1ll << (sh - 1)), sh);
}
int64_t satw(int64_t x, unsigned w, bool& v) {
  const int64_t hi = (1ll << (w - 1)) - 1;
  const int64_t lo = -(1ll << (w - 1));
  if (x > hi || x < lo) v = true;
  return x > hi ? hi : (x < lo ? lo : x);
}

// Lane-wise reference for the two-operand groups f3 = 0..2 and the shifts of f3 = 3, 6.
uint32_t ref(unsigned f3, unsigned f2, unsigned rs2f, uint32_t a, uint32_t b, bool& v) {
  const unsigned w = (f3 == 1 || (f3 == 2 && f2 >= 2)) ? 8 : 16;
  if (f3 == 3 && f2 == 3) return static_cast<uint32_t>(rshift_round(sx(a, 32), b % 32));
  if (f3 == 6 && f2 == 3) return static_cast<uint32_t>(rshift_round(sx(a, 32), rs2f));
  uint32_t out = 0;
  for (unsigned lane = 0; lane < 32 / w; ++lane) {
    const int64_t x = sx(a >> (lane * w), w);
    const int64_t y = sx(b >> (lane * w), w);
    int64_t z = 0;
    if (f3 == 0 || f3 == 1) {
      z = (f2 % 2 == 0) ? x + y : x - y;
      if (f2 >= 2) z = satw(z, w, v);
    } else if (f3 == 2) {
      const bool is_min = (f2 % 2 == 0);
      z = is_min ? (x <= y ? x : y) : (x >= y ? x : y);
    } else if (f3 == 3) {  // SRAR16
      z = rshift_round(x, b % 16);
    } else if (f2 == 0) {  // SLLI16
      z = x * (1ll << rs2f);
    } else if (f2 == 1) {  // SRAI16
      z = floordiv_pow2(x, rs2f);
    } else {  // SRARI16
      z = rshift_round(x, rs2f);
    }
    out |= (static_cast<uint32_t>(z) & ((1u << w) - 1u)) << (lane * w);
  }
  return out;
}

}  // namespace

TEST_CASE(simd_random_vs_formula) {
  std::mt19937 rng(12345);
  struct Op {
    unsigned f3, f2;
    bool imm;
  };
  const Op ops[] = {{0, 0, false}, {0, 1, false}, {0, 2, false}, {0, 3, false}, {1, 0, false},
                    {1, 1, false}, {1, 2, false}, {1, 3, false}, {2, 0, false}, {2, 1, false},
                    {2, 2, false}, {2, 3, false}, {3, 2, false}, {3, 3, false}, {6, 0, true},
                    {6, 1, true},  {6, 2, true},  {6, 3, true}};
  // A few values that stress lane boundaries, plus random words.
  const uint32_t edge[] = {0, 0xFFFFFFFFu, 0x80008000u, 0x7FFF7FFFu, 0x80808080u, 0x7F7F7F7Fu,
                           0x00010001u, 0x01010101u};
  Rig t;
  for (int iter = 0; iter < 3000; ++iter) {
    const Op& o = ops[iter % (sizeof(ops) / sizeof(ops[0]))];
    const uint32_t a = (iter % 7 == 0) ? edge[(iter / 7) % 8] : rng();
    const uint32_t b = (iter % 5 == 0) ? edge[(iter / 5) % 8] : rng();
    const unsigned rs2f = o.imm ? ((o.f2 == 3) ? (rng() % 32) : (rng() % 16)) : 2u;
    bool v = false;
    const uint32_t exp = ref(o.f3, o.f2, rs2f, a, b, v);
    t.m.set_gpr(1, a);
    t.m.set_gpr(2, b);
    t.put32(t.m.pc(), simd(o.f3, o.f2, 3, 1, rs2f));
    t.step();
    const bool got_v = ((t.m.csr(0x801) >> 3) & 1u) != 0;
    if (t.m.gpr(3) != exp || got_v != v) {
      char buf[200];
      std::snprintf(buf, sizeof(buf), "f3=%u f2=%u rs2f=%u a=%08x b=%08x: got %08x/%d exp %08x/%d",
                    o.f3, o.f2, rs2f, a, b, t.m.gpr(3), got_v, exp, v);
      fail_check(__FILE__, __LINE__, buf);
      break;
    }
  }
}
