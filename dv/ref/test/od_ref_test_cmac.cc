// Complex MAC tests (doc/isa.rst, Complex MAC): CMAC, CMSU, CMUL and their conjugate forms on
// both accumulator pairs, integer and Q15 fractional mode, the fractional -1 x -1 products and
// the V flag of the accumulator each feeds, 40-bit saturation at both signs, the retire record
// (acc_we with both bits, acc_wdata[0] the real part), predication on the real accumulator,
// EXTRP of a pair, reserved op4 and the configuration without the complex MAC. Expected values
// are worked out by hand from the page.
#include "od_ref_test.h"

using namespace odt;
using namespace odt::dsp;

namespace {

constexpr uint64_t M40 = (1ull << 40) - 1;
uint64_t a40(int64_t v) { return static_cast<uint64_t>(v) & M40; }

// op4 and the [8:7] field {p, c}
enum : unsigned { CMAC = 11, CMSU = 12, CMUL = 13 };
constexpr uint32_t cmac(unsigned op4, unsigned p, bool conj, unsigned rs1, unsigned rs2,
                        bool frac, unsigned pred = 0) {
  return mac(op4, (p << 1) | (conj ? 1u : 0u), rs1, rs2, frac, pred);
}

void set_acc(Rig& t, unsigned i, uint64_t v40) {
  t.m.set_csr(static_cast<uint16_t>(0x830 + 2 * i), static_cast<uint32_t>(v40));
  t.m.set_csr(static_cast<uint16_t>(0x831 + 2 * i), static_cast<uint32_t>(v40 >> 32) & 0xFFu);
}
unsigned acc_vbits(Rig& t) { return (t.m.csr(0x800) >> 8) & 0xFu; }

constexpr uint32_t X34 = 0x00040003u;  // 3 + 4j
constexpr uint32_t Y56 = 0x00060005u;  // 5 + 6j

}  // namespace

TEST_CASE(cmac_cmul_integer_record) {
  Rig t;
  set_acc(t, 0, 77);
  set_acc(t, 1, 77);
  // (3 + 4j)(5 + 6j) = (15 - 24) + (18 + 20)j = -9 + 38j
  const od_ref::Retire& r = t.exec2(cmac(CMUL, 0, false, 1, 2, false), X34, Y56);
  CHECK(!r.trap);
  CHECK_EQ(r.acc_we, 0x3);
  CHECK_EQ(r.acc_wdata[0], a40(-9));
  CHECK_EQ(r.acc_wdata[1], 38u);
  CHECK(!r.gpr_we);
  CHECK_EQ(t.m.acc(0), a40(-9));
  CHECK_EQ(t.m.acc(1), 38u);
  CHECK_EQ(acc_vbits(t), 0u);
}

TEST_CASE(cmac_conjugate_and_pair1) {
  Rig t;
  set_acc(t, 2, 100);
  set_acc(t, 3, a40(-200));
  // (3 + 4j) conj(5 + 6j) = (15 + 24) + (20 - 18)j = 39 + 2j, accumulated into a2/a3
  const od_ref::Retire& r = t.exec2(cmac(CMAC, 1, true, 1, 2, false), X34, Y56);
  CHECK_EQ(r.acc_we, 0xC);
  CHECK_EQ(r.acc_wdata[0], 139u);
  CHECK_EQ(r.acc_wdata[1], a40(-198));
  // CMSU: a2/a3 -= (-9 + 38j)
  t.op(cmac(CMSU, 1, false, 1, 2, false));
  const od_ref::Retire& r2 = t.step();
  CHECK_EQ(r2.acc_we, 0xC);
  CHECK_EQ(t.m.acc(2), 148u);
  CHECK_EQ(t.m.acc(3), a40(-236));
  // CMSUJ: a2/a3 -= (39 + 2j); CMULJ into a0/a1
  t.op(cmac(CMSU, 1, true, 1, 2, false));
  t.op(cmac(CMUL, 0, true, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(2), 109u);
  CHECK_EQ(t.m.acc(3), a40(-238));
  t.step();
  CHECK_EQ(t.m.acc(0), 39u);
  CHECK_EQ(t.m.acc(1), 2u);
  // CMAC without conjugate on a0/a1: (39 + 2j) + (-9 + 38j) = 30 + 40j
  t.op(cmac(CMAC, 0, false, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(0), 30u);
  CHECK_EQ(t.m.acc(1), 40u);
  CHECK_EQ(acc_vbits(t), 0u);
}

TEST_CASE(cmac_negative_lanes_integer) {
  Rig t;
  // x = -2 - 3j, y = 7 - 32768j: R = -14 - (-3)(-32768) = -98318, I = (-2)(-32768) + (-3)(7)
  // = 65515; conjugate: R = -14 + 98304 = 98290, I = (-3)(7) - (-2)(-32768) = -65557
  const uint32_t x = 0xFFFDFFFEu;
  const uint32_t y = 0x80000007u;
  t.exec2(cmac(CMUL, 0, false, 1, 2, false), x, y);
  CHECK_EQ(t.m.acc(0), a40(-98318));
  CHECK_EQ(t.m.acc(1), 65515u);
  t.op(cmac(CMUL, 1, true, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(2), 98290u);
  CHECK_EQ(t.m.acc(3), a40(-65557));
  // integer -32768 x -32768 = 2^30, no saturation: x = y = -32768 - 32768j
  t.m.set_gpr(1, 0x80008000u);
  t.m.set_gpr(2, 0x80008000u);
  t.op(cmac(CMUL, 0, false, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(0), 0u);
  CHECK_EQ(t.m.acc(1), 0x80000000u);
  CHECK_EQ(acc_vbits(t), 0u);
}

TEST_CASE(cmac_fractional) {
  Rig t;
  // x = 0.5 + 0.25j, y = 0.5 - 0.5j (Q15): x y = (0.25 + 0.125) + (-0.25 + 0.125)j
  // = 0.375 - 0.125j (Q31 0x30000000, -0x10000000)
  t.exec2(cmac(CMUL, 0, false, 1, 2, true), 0x20004000u, 0xC0004000u);
  CHECK_EQ(t.m.acc(0), 0x30000000u);
  CHECK_EQ(t.m.acc(1), a40(-0x10000000));
  // x conj(y) = (0.25 - 0.125) + (0.125 + 0.25)j = 0.125 + 0.375j, accumulated
  t.op(cmac(CMAC, 0, true, 1, 2, true));
  t.step();
  CHECK_EQ(t.m.acc(0), 0x40000000u);
  CHECK_EQ(t.m.acc(1), 0x20000000u);
  CHECK_EQ(acc_vbits(t), 0u);
}

TEST_CASE(cmac_fractional_minus_one) {
  Rig t;
  // x = y = -1 - 1j: every product is -1 x -1 = 2^31 - 1 (saturated): R = 0 and I = 2^32 - 2,
  // V on both accumulators (each is fed by saturated products)
  const od_ref::Retire& r = t.exec2(cmac(CMUL, 0, false, 1, 2, true), 0x80008000u, 0x80008000u);
  CHECK_EQ(r.acc_wdata[0], 0u);
  CHECK_EQ(r.acc_wdata[1], 0xFFFFFFFEu);
  CHECK_EQ(acc_vbits(t), 0x3u);
  // conjugate on a2/a3: R = 2^32 - 2, I = 0
  t.op(cmac(CMUL, 1, true, 1, 2, true));
  t.step();
  CHECK_EQ(t.m.acc(2), 0xFFFFFFFEu);
  CHECK_EQ(t.m.acc(3), 0u);
  CHECK_EQ(acc_vbits(t), 0xFu);
  // x = y = -1 + 0j: only P(lo1, lo2) saturates; it feeds re: R = 2^31 - 1 (V), I = 0 (no V)
  t.m.set_gpr(1, 0x00008000u);
  t.m.set_gpr(2, 0x00008000u);
  t.op(cmac(CMUL, 0, false, 1, 2, true));
  t.step();
  CHECK_EQ(t.m.acc(0), 0x7FFFFFFFu);
  CHECK_EQ(t.m.acc(1), 0u);
  CHECK_EQ(acc_vbits(t) & 0x3u, 0x1u);
  // x = -1 + 0j, y = 0 - 1j: P(lo1, hi2) = -1 x -1 saturates and feeds im: R = 0 (no V),
  // I = 2^31 - 1 (V)
  t.m.set_gpr(2, 0x80000000u);
  t.op(cmac(CMAC, 0, false, 1, 2, true));
  t.step();
  CHECK_EQ(t.m.acc(0), 0x7FFFFFFFu);
  CHECK_EQ(t.m.acc(1), 0x7FFFFFFFu);
  CHECK_EQ(acc_vbits(t) & 0x3u, 0x2u);
  // the same in integer mode: 2^30, no V
  t.op(cmac(CMUL, 0, false, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(0), 0u);
  CHECK_EQ(t.m.acc(1), 0x40000000u);
  CHECK_EQ(acc_vbits(t) & 0x3u, 0u);
}

TEST_CASE(cmac_saturation_both_signs) {
  Rig t;
  // a0 at the positive bound, a1 at the negative bound; (3 + 4j)(5 + 6j) = -9 + 38j:
  // CMAC: a0 + (-9) stays (no V), a1 + 38 stays; CMSU: a0 - (-9) saturates high (V),
  // a1 - 38 saturates low (V)
  set_acc(t, 0, 0x7FFFFFFFFFull);
  set_acc(t, 1, 0x8000000000ull);
  t.exec2(cmac(CMAC, 0, false, 1, 2, false), X34, Y56);
  CHECK_EQ(t.m.acc(0), 0x7FFFFFFFF6ull);
  CHECK_EQ(t.m.acc(1), 0x8000000026ull);
  CHECK_EQ(acc_vbits(t), 0u);
  set_acc(t, 0, 0x7FFFFFFFFFull);
  set_acc(t, 1, 0x8000000000ull);
  t.op(cmac(CMSU, 0, false, 1, 2, false));
  const od_ref::Retire& r = t.step();
  CHECK_EQ(r.acc_wdata[0], 0x7FFFFFFFFFull);
  CHECK_EQ(r.acc_wdata[1], 0x8000000000ull);
  CHECK_EQ(acc_vbits(t), 0x3u);
  // only the imaginary part saturates: a2 = 0, a3 near the top, CMAC with I = 38
  set_acc(t, 2, 0);
  set_acc(t, 3, 0x7FFFFFFFF0ull);
  t.op(cmac(CMAC, 1, false, 1, 2, false));
  t.step();
  CHECK_EQ(t.m.acc(2), a40(-9));
  CHECK_EQ(t.m.acc(3), 0x7FFFFFFFFFull);
  CHECK_EQ(acc_vbits(t), 0x8u | 0x3u);
  // a following write without saturation clears V of the pair it writes
  t.op(cmac(CMUL, 0, false, 1, 2, false));
  t.step();
  CHECK_EQ(acc_vbits(t), 0x8u);
}

TEST_CASE(cmac_predication) {
  Rig t;
  // static predicate false: nothing written, retired as predicated off
  const od_ref::Retire& r = t.exec2(cmac(CMUL, 0, false, 1, 2, false, PS(3)), X34, Y56);
  CHECK(r.pred_off);
  CHECK_EQ(r.acc_we, 0);
  CHECK_EQ(t.m.acc(0), 0u);
  // dynamic Z tests re = a0 (zero): executes; afterwards a0 = -9 and the same is off
  t.op(cmac(CMAC, 0, false, 1, 2, false, PD(DZ)));
  t.op(cmac(CMAC, 0, false, 1, 2, false, PD(DZ)));
  CHECK(!t.step().pred_off);
  CHECK_EQ(t.m.acc(0), a40(-9));
  const od_ref::Retire& r2 = t.step();
  CHECK(r2.pred_off);
  CHECK_EQ(r2.acc_we, 0);
  // the predicate register is re, not im: a2 = 5, a3 = 0; Z is false (a2), S false, P true
  set_acc(t, 2, 5);
  set_acc(t, 3, 0);
  t.op(cmac(CMAC, 1, false, 1, 2, false, PD(DZ)));
  t.op(cmac(CMAC, 1, false, 1, 2, false, PD(DP)));
  CHECK(t.step().pred_off);
  CHECK(!t.step().pred_off);
  CHECK_EQ(t.m.acc(2), a40(-4));
  CHECK_EQ(t.m.acc(3), 38u);
  // S of a2 (now negative): executes
  t.op(cmac(CMSU, 1, true, 1, 2, false, PD(DS)));
  CHECK(!t.step().pred_off);
  CHECK_EQ(t.m.acc(2), a40(-43));
}

TEST_CASE(cmac_extrp) {
  Rig t;
  // Q15 (0.5 + 0.25j)(0.5 - 0.5j) = 0.375 - 0.125j in Q31; EXTRP sh 16 sat: 0x3000, 0xF000
  t.exec2(cmac(CMUL, 1, false, 1, 2, true), 0x20004000u, 0xC0004000u);
  t.op(extr(2, 3, 2, 16, 0, true));
  t.step();
  CHECK_EQ(t.m.gpr(3), 0xF0003000u);
  // a2 = 0x18000 (1.5 ulp), a3 = -0x18000: truncation 1 / -2, round half up 2 / -1,
  // convergent 2 / -2 (ties to even)
  set_acc(t, 2, 0x18000);
  set_acc(t, 3, a40(-0x18000));
  t.op(extr(2, 4, 2, 16, 0, false));
  t.op(extr(2, 5, 2, 16, 1, false));
  t.op(extr(2, 6, 2, 16, 2, false));
  t.run(3);
  CHECK_EQ(t.m.gpr(4), 0xFFFE0001u);
  CHECK_EQ(t.m.gpr(5), 0xFFFF0002u);
  CHECK_EQ(t.m.gpr(6), 0xFFFE0002u);
  // saturation of either half sets V of rd: a2 over, a3 in range
  set_acc(t, 2, 0x7FFFFFFFull);
  set_acc(t, 3, 0x1000);
  t.op(extr(2, 7, 2, 8, 0, true));
  const od_ref::Retire& r = t.step();
  CHECK_EQ(r.gpr_wdata, 0x00107FFFu);
  CHECK_EQ((t.m.csr(0x801) >> 7) & 1u, 1u);
  set_acc(t, 2, 0);
  set_acc(t, 3, a40(-0x7FFFFFFF));
  t.op(extr(2, 7, 2, 8, 0, true));
  t.step();
  CHECK_EQ(t.m.gpr(7), 0x80000000u);
  CHECK_EQ((t.m.csr(0x801) >> 7) & 1u, 1u);
}

TEST_CASE(cmac_illegal) {
  const uint32_t bad[] = {
      mac(14, 0, 1, 2, false),  // reserved op4 1110, 1111
      mac(14, 3, 1, 2, true),
      mac(15, 0, 1, 2, false),
      mac(15, 2, 1, 2, true),
      cmac(CMAC, 0, false, 1, 2, false, PD(0, true)),  // reserved predicates
      cmac(CMUL, 1, true, 1, 2, true, PD(5)),
  };
  for (uint32_t insn : bad) {
    Rig t;
    const od_ref::Retire& r = t.exec2(insn, X34, Y56);
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, insn);
    CHECK_EQ(r.acc_we, 0);
  }
  // every complex MAC form is illegal without the feature
  od_ref::Config c = npu_cfg();
  c.has_cmac = false;
  for (unsigned op4 = CMAC; op4 <= CMUL; ++op4) {
    for (unsigned pc = 0; pc < 4; ++pc) {
      Rig t(c);
      const uint32_t insn = mac(op4, pc, 1, 2, (pc & 1u) != 0);
      const od_ref::Retire& r = t.exec2(insn, X34, Y56);
      CHECK(r.trap);
      CHECK_EQ(r.trap_cause, 2);
      CHECK_EQ(r.acc_we, 0);
    }
  }
  // legal controls: all twelve forms (3 ops x pair x conjugate) with frac and a dynamic
  // predicate of the accumulator
  for (unsigned op4 = CMAC; op4 <= CMUL; ++op4) {
    for (unsigned pc = 0; pc < 4; ++pc) {
      Rig t;
      const od_ref::Retire& r = t.exec2(mac(op4, pc, 1, 2, true, PD(DZ)), X34, Y56);
      CHECK(!r.trap);
      CHECK_EQ(r.acc_we, (pc & 2u) ? 0xCu : 0x3u);
    }
  }
}
