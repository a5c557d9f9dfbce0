// MAC and accumulator tests: every MAC operation in integer and fractional mode, 40-bit
// saturation, the three extraction roundings, extraction saturation, accumulator moves,
// illegal encodings. Expected values are worked out by hand from doc/isa.rst.
#include "od_ref_test.h"

using namespace odt;
using namespace odt::dsp;

namespace {

constexpr uint64_t M40 = (1ull << 40) - 1;
uint64_t a40(int64_t v) { return static_cast<uint64_t>(v) & M40; }

void set_acc(Rig& t, unsigned i, uint64_t v40) {
  t.m.set_csr(static_cast<uint16_t>(0x830 + 2 * i), static_cast<uint32_t>(v40));
  t.m.set_csr(static_cast<uint16_t>(0x831 + 2 * i), static_cast<uint32_t>(v40 >> 32) & 0xFFu);
}
bool acc_v(Rig& t, unsigned i) { return ((t.m.csr(0x800) >> (8 + i)) & 1u) != 0; }

}  // namespace

TEST_CASE(mac_dual_integer) {
  Rig t;
  set_acc(t, 0, a40(10));
  set_acc(t, 1, a40(-5));
  // rs1 = {hi 3, lo -2}, rs2 = {hi -4, lo 7}
  const od_ref::Retire& r = t.exec2(mac(MACD, 0, 1, 2, false), 0x0003FFFEu, 0xFFFC0007u);
  CHECK_EQ(r.acc_we, 0x3);
  CHECK_EQ(r.acc_wdata[0], a40(-4));
  CHECK_EQ(r.acc_wdata[1], a40(-17));
  CHECK_EQ(t.m.acc(0), a40(-4));
  CHECK_EQ(t.m.acc(1), a40(-17));
  CHECK(!r.gpr_we);
  CHECK_EQ(t.m.csr(0x800) & 0xF00u, 0u);
}

TEST_CASE(mac_dual_frac_minus_one_squared) {
  Rig t;
  // acc2 += 0.5 * 0.5 (Q15) = 0x20000000 (Q31); acc3 += -1 x -1 -> 2^31 - 1, V on acc3 only
  const od_ref::Retire& r = t.exec2(mac(MACD, 2, 1, 2, true), 0x80004000u, 0x80004000u);
  CHECK_EQ(r.acc_we, 0xC);
  CHECK_EQ(r.acc_wdata[0], 0x20000000u);
  CHECK_EQ(r.acc_wdata[1], 0x7FFFFFFFu);
  CHECK(!acc_v(t, 2));
  CHECK(acc_v(t, 3));
}

TEST_CASE(mac_msud_muld) {
  Rig t;
  set_acc(t, 0, 100);
  set_acc(t, 1, 100);
  t.exec2(mac(MSUD, 0, 1, 2, false), 0x00020003u, 0x00040005u);
  CHECK_EQ(t.m.acc(0), 85u);
  CHECK_EQ(t.m.acc(1), 92u);
  // MULD integer: (-32768)^2 = 2^30 in both, previous contents replaced
  t.m.set_gpr(1, 0x80008000u);
  t.m.set_gpr(2, 0x80008000u);
  t.op(mac(MULD, 0, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(0), 0x40000000u);
  CHECK_EQ(t.m.acc(1), 0x40000000u);
  CHECK(!acc_v(t, 0));
}

TEST_CASE(mac_summed_ops) {
  Rig t;
  set_acc(t, 1, 1000);
  t.exec2(mac(MACS, 1, 1, 2, false), 0x00020003u, 0x00040005u);
  CHECK_EQ(t.m.acc(1), 1023u);
  // MSUS from 0: -(15 + 8)
  set_acc(t, 1, 0);
  t.op(mac(MSUS, 1, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(1), a40(-23));
  // MULS fractional with two -1 x -1 products: 2 * (2^31 - 1), V set
  t.m.set_gpr(1, 0x80008000u);
  t.m.set_gpr(2, 0x80008000u);
  t.op(mac(MULS, 1, 1, 2, true));
  t.step();
  CHECK_EQ(t.m.acc(1), 0xFFFFFFFEu);
  CHECK(acc_v(t, 1));
  // MACXS: lo1*hi2 + hi1*lo2 = 3*4 + 2*5
  set_acc(t, 3, 0);
  t.m.set_gpr(1, 0x00020003u);
  t.m.set_gpr(2, 0x00040005u);
  t.op(mac(MACXS, 3, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(3), 22u);
  CHECK(acc_v(t, 1));  // acc1 untouched keeps its V
  // MACL ignores the high halves: 7 + (-1)(-1)
  set_acc(t, 2, 7);
  t.m.set_gpr(1, 0x1234FFFFu);
  t.m.set_gpr(2, 0x5678FFFFu);
  t.op(mac(MACL, 2, 1, 2, false));
  const od_ref::Retire& r = t.step();
  CHECK_EQ(t.m.acc(2), 8u);
  CHECK_EQ(r.acc_we, 0x4);
  CHECK_EQ(r.acc_wdata[0], 8u);
}

TEST_CASE(mac_frac_products) {
  Rig t;
  // MACL fractional: 0x4000 * 0xC000 = 0.5 * -0.5 = -0.25 -> -0x20000000 in Q31
  set_acc(t, 0, 0);
  t.exec2(mac(MACL, 0, 1, 2, true), 0x00004000u, 0x0000C000u);
  CHECK_EQ(t.m.acc(0), a40(-0x20000000ll));
  // Accumulating beyond Q31 uses the guard bits: 3 x (2^31 - 1)
  set_acc(t, 0, 0);
  t.m.set_gpr(1, 0x00008000u);
  t.m.set_gpr(2, 0x00008000u);
  for (int k = 0; k < 3; ++k) {
    t.op(mac(MACL, 0, 1, 2, true));
    t.step();
  }
  CHECK_EQ(t.m.acc(0), 3ull * 0x7FFFFFFFull);
  CHECK(acc_v(t, 0));
}

TEST_CASE(mac_dot_products) {
  Rig t;
  // bytes of rs1 [0..3] = 1, -1, 127, -128; rs2 = -1, 1, 127, -128 (as signed)
  t.exec2(mac(DOTSS, 0, 1, 2, false), 0x807FFF01u, 0x807F01FFu);
  CHECK_EQ(t.m.acc(0), 32511u);
  set_acc(t, 1, 0);
  t.op(mac(DOTUU, 1, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(1), 33023u);
  set_acc(t, 2, 0);
  t.op(mac(DOTSU, 2, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(2), a40(-1));
}

TEST_CASE(mac_saturation_40bit) {
  Rig t;
  set_acc(t, 0, 0x7FFFFFFFF0ull);  // 2^39 - 16
  const od_ref::Retire& r = t.exec2(mac(MACL, 0, 1, 2, false), 4u, 5u);
  CHECK_EQ(r.acc_wdata[0], 0x7FFFFFFFFFull);
  CHECK(acc_v(t, 0));
  // A non-saturating MAC clears V again
  t.m.set_gpr(1, 0xFFFFu);
  t.m.set_gpr(2, 1u);
  t.op(mac(MACL, 0, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(0), 0x7FFFFFFFFEull);
  CHECK(!acc_v(t, 0));
  // Reaching the largest value exactly does not saturate
  set_acc(t, 0, 0x7FFFFFFFEBull);  // 2^39 - 1 - 20
  t.m.set_gpr(1, 4u);
  t.m.set_gpr(2, 5u);
  t.op(mac(MACL, 0, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(0), 0x7FFFFFFFFFull);
  CHECK(!acc_v(t, 0));
  set_acc(t, 0, 0x8000000014ull);  // -2^39 + 20
  t.op(mac(MSUS, 0, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(0), 0x8000000000ull);
  CHECK(!acc_v(t, 0));
  // Negative saturation: -2^39 + 5 - (3*4 + 0)
  set_acc(t, 1, 0x8000000005ull);
  t.m.set_gpr(1, 0x00000003u);
  t.m.set_gpr(2, 0x00000004u);
  t.op(mac(MSUS, 1, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(1), 0x8000000000ull);
  CHECK(acc_v(t, 1));
  // Dual MSU saturating only the upper accumulator
  set_acc(t, 2, 0);
  set_acc(t, 3, 0x8000000000ull);
  t.m.set_gpr(1, 0x00010001u);
  t.m.set_gpr(2, 0x00010001u);
  t.op(mac(MSUD, 2, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(2), a40(-1));
  CHECK_EQ(t.m.acc(3), 0x8000000000ull);
  CHECK(!acc_v(t, 2));
  CHECK(acc_v(t, 3));
}

TEST_CASE(mac_extract_roundings) {
  struct E {
    int64_t t;
    unsigned sh;
    uint32_t r[3];  // truncate, two's-complement rounding, convergent
  };
  const E es[] = {
      {0x8000, 16, {0x0u, 0x1u, 0x0u}},                   // +0.5: half, q even
      {0x18000, 16, {0x1u, 0x2u, 0x2u}},                  // +1.5: half, q odd
      {-0x8000, 16, {0xFFFFFFFFu, 0x0u, 0x0u}},           // -0.5
      {-0x18000, 16, {0xFFFFFFFEu, 0xFFFFFFFFu, 0xFFFFFFFEu}},  // -1.5
      {0x4000, 16, {0x0u, 0x0u, 0x0u}},                   // 0.25
      {0xC000, 16, {0x0u, 0x1u, 0x1u}},                   // 0.75
      {0x7FFFFFFFFFll, 31, {255u, 256u, 256u}},           // needs the 41st bit
      {0x12345, 0, {0x12345u, 0x12345u, 0x12345u}},       // sh = 0
  };
  for (const E& e : es) {
    for (unsigned rnd = 0; rnd < 3; ++rnd) {
      Rig t;
      set_acc(t, 1, a40(e.t));
      t.op(extr(0, 9, 1, e.sh, rnd, false));
      const od_ref::Retire& r = t.step();
      CHECK(r.gpr_we);
      CHECK_EQ(r.gpr_waddr, 9);
      CHECK_EQ(t.m.gpr(9), e.r[rnd]);
      CHECK_EQ(t.m.csr(0x801), 0u);
    }
  }
}

TEST_CASE(mac_extract_saturation) {
  Rig t;
  set_acc(t, 0, 0x7FFFFFFFFFull);
  t.op(extr(0, 5, 0, 0, 0, true));   // EXTR sat
  t.op(extr(0, 6, 0, 0, 0, false));  // EXTR no sat: low 32 bits
  t.run(2);
  CHECK_EQ(t.m.gpr(5), 0x7FFFFFFFu);
  CHECK_EQ(t.m.gpr(6), 0xFFFFFFFFu);
  CHECK_EQ(t.m.csr(0x801), 1u << 5);
  set_acc(t, 0, 0x8000000000ull);
  t.op(extr(0, 5, 0, 0, 0, true));
  t.step();
  CHECK_EQ(t.m.gpr(5), 0x80000000u);
  // Q31 to Q15 with EXTRH, sh = 16, sat = 1
  set_acc(t, 2, 0x0040000000ull);  // 0.5
  t.op(extr(1, 7, 2, 16, 1, true));
  t.step();
  CHECK_EQ(t.m.gpr(7), 0x00004000u);
  set_acc(t, 2, 0x0080000000ull);  // 1.0 does not fit Q15
  t.op(extr(1, 7, 2, 16, 1, true));
  t.op(extr(1, 8, 2, 16, 1, false));
  t.run(2);
  CHECK_EQ(t.m.gpr(7), 0x00007FFFu);
  CHECK_EQ(t.m.gpr(8), 0xFFFF8000u);
  CHECK_EQ(t.m.csr(0x801), (1u << 7) | (1u << 5));  // x5 keeps V from the EXTR above
  // EXTRP: {ext16(acc1), ext16(acc0)}
  set_acc(t, 0, 0x0012340000ull);
  set_acc(t, 1, a40(-0x10000));
  t.op(extr(2, 10, 0, 16, 0, false));
  t.step();
  CHECK_EQ(t.m.gpr(10), 0xFFFF1234u);
  set_acc(t, 1, 0x0100000000ull);
  t.op(extr(2, 10, 0, 16, 0, true));
  t.step();
  CHECK_EQ(t.m.gpr(10), 0x7FFF1234u);
  CHECK_EQ((t.m.csr(0x801) >> 10) & 1u, 1u);
  // EXTRP on acc2/acc3 with convergent rounding, sh = 1: 3 -> 2, 5 -> 2 (half to even)
  set_acc(t, 2, 3);
  set_acc(t, 3, 5);
  t.op(extr(2, 11, 2, 1, 2, true));
  t.step();
  CHECK_EQ(t.m.gpr(11), 0x00020002u);
}

TEST_CASE(mac_accmov) {
  Rig t;
  set_acc(t, 2, 0x8012345678ull);
  t.op(accrd(ACCRL, 5, 2));
  t.op(accrd(ACCRH, 6, 2));
  t.run(2);
  CHECK_EQ(t.m.gpr(5), 0x12345678u);
  CHECK_EQ(t.m.gpr(6), 0xFFFFFF80u);
  // ACCWL sign-extends; ACCWH replaces [39:32] and keeps the low bits
  t.m.set_gpr(1, 0x80000000u);
  t.op(accwr(ACCWL, 1, 1));
  const od_ref::Retire& r1 = t.step();
  CHECK_EQ(r1.acc_we, 0x2);
  CHECK_EQ(r1.acc_wdata[0], 0xFF80000000ull);
  t.m.set_gpr(1, 0xABCDEF12u);
  t.op(accwr(ACCWH, 1, 1));
  t.step();
  CHECK_EQ(t.m.acc(1), 0x1280000000ull);
  // ACCMV acc3 <- acc1, ACCCLR acc1, V cleared by writes
  t.m.set_csr(0x800, 0xF00);  // all accumulator V flags set
  t.op(accwr(ACCMV, 3, 1));
  t.op(accwr(ACCCLR, 1, 0));
  t.run(2);
  CHECK_EQ(t.m.acc(3), 0x1280000000ull);
  CHECK_EQ(t.m.acc(1), 0u);
  CHECK_EQ(t.m.csr(0x800), 0x500u);  // acc0, acc2 keep V
}

TEST_CASE(mac_acc_csrs) {
  Rig t;
  t.m.set_gpr(1, 0x000000A5u);
  t.m.set_gpr(2, 0xCAFEF00Du);
  t.ops({rv::csrw(0x833, 1), rv::csrw(0x832, 2), rv::csrr(3, 0x833), rv::csrr(4, 0x832)});
  const od_ref::Retire& r = t.step();
  CHECK(r.csr_we);
  CHECK_EQ(r.csr_addr, 0x833);
  CHECK_EQ(r.csr_wdata, 0xFFFFFFA5u);  // read back sign-extended
  t.run(3);
  CHECK_EQ(t.m.acc(1), 0xA5CAFEF00Dull);
  CHECK_EQ(t.m.gpr(3), 0xFFFFFFA5u);
  CHECK_EQ(t.m.gpr(4), 0xCAFEF00Du);
}

TEST_CASE(mac_illegal_encodings) {
  const uint32_t bad[] = {
      mac(MACD, 1, 1, 2, false),   // odd accumulator for a dual operation
      mac(MULD, 3, 1, 2, true),
      mac(DOTSS, 0, 1, 2, true),   // dot product with frac
      mac(DOTSU, 2, 1, 2, true),
      mac(14, 0, 1, 2, false),     // reserved op4 (1011..1101 are the complex MAC)
      mac(15, 0, 1, 2, false),
      extr(0, 5, 0, 4, 3, false),  // rnd = 11
      extr(2, 5, 1, 0, 0, false),  // EXTRP odd source
      accrd(6, 5, 0),              // ACCMOV op 6..31 reserved
      accrd(31, 5, 0),
      accrd(ACCRL, 5, 0) | (1u << 17),  // reads need [19:17] = 0
      accrd(ACCRH, 5, 0) | (1u << 19),
      accwr(ACCCLR, 0, 0) | (1u << 9),  // writes need [11:9] = 0
      accwr(ACCWL, 2, 1) | (1u << 11),
      mac(MACS, 0, 1, 2, false, PD(DZ)) | 0,  // legal (control case, checked below)
  };
  for (unsigned k = 0; k + 1 < sizeof(bad) / sizeof(bad[0]); ++k) {
    Rig t;
    const od_ref::Retire& r = t.exec2(bad[k], 1, 2);
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, bad[k]);
    CHECK_EQ(r.acc_we, 0);
  }
  Rig t;
  CHECK(!t.exec2(bad[sizeof(bad) / sizeof(bad[0]) - 1], 1, 2).trap);
}

TEST_CASE(mac_accumulator_predicate) {
  Rig t;
  // acc0 = 0: Z true, so a MAC predicated on Z of its destination executes once; afterwards
  // acc0 = 6 and the same instruction is predicated off.
  t.exec2(mac(MACL, 0, 1, 2, false, PD(DZ)), 2u, 3u);
  CHECK_EQ(t.m.acc(0), 6u);
  t.op(mac(MACL, 0, 1, 2, false, PD(DZ)));
  const od_ref::Retire& r = t.step();
  CHECK(r.pred_off);
  CHECK_EQ(r.acc_we, 0);
  CHECK_EQ(t.m.acc(0), 6u);
  // P (positive) and S on accumulator 1 = -1
  set_acc(t, 1, a40(-1));
  t.op(mac(MACL, 1, 1, 2, false, PD(DS)));
  t.op(mac(MACL, 1, 1, 2, false, PD(DP)));
  t.step();
  CHECK_EQ(t.m.acc(1), 5u);
  CHECK(!t.step().pred_off);  // 5 is positive
  CHECK_EQ(t.m.acc(1), 11u);
  // V of the accumulator: saturate acc2, then a MAC predicated on not-V is off
  set_acc(t, 2, 0x7FFFFFFFFFull);
  t.op(mac(MACL, 2, 1, 2, false));
  t.op(accwr(ACCCLR, 2, 0, PD(DV, true)));
  t.op(accwr(ACCCLR, 2, 0, PD(DV)));
  t.step();
  CHECK(t.step().pred_off);
  CHECK(!t.step().pred_off);
  CHECK_EQ(t.m.acc(2), 0u);
}
