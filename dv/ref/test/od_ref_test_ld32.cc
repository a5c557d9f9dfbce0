// 32-bit loads at halfword-aligned DTCM addresses (doc/isa.rst, 32-bit loads in the DTCMs):
// every load kind at both word parities in X and Y DTCM, the upper-halfword address of each
// address-register mode with the modulo wrap inside the access, odd buffer ends, the dual load
// with each half at every alignment, the faults that remain (ITCM, AXI, core-local region,
// crossing a DTCM end, odd addresses, stores, sub-word loads) and predicated-off forms. Every
// expected word is assembled by hand from the halfwords the test wrote.
#include "od_ref_test.h"
#include "od_ref_test_fp.h"

using namespace odt;
using namespace odt::dsp;
using odt::fpt::fpu_cfg;

namespace {

constexpr uint32_t XD = 0x00020000u;  // X DTCM base (npu-control, 64 KB)
constexpr uint32_t YD = 0x00030000u;  // Y DTCM base (64 KB)
constexpr uint32_t PERIPH = 0x00040000u;
constexpr uint32_t AXI = 0x80000000u;
constexpr uint8_t MIS = 4;  // load address misaligned
constexpr uint8_t SMIS = 6;

void set_ar(Rig& t, unsigned i, uint32_t a, uint32_t m = 0, uint32_t b = 0, uint32_t l = 0) {
  t.m.set_csr(static_cast<uint16_t>(0x810 + i), a);
  t.m.set_csr(static_cast<uint16_t>(0x818 + i), m);
  t.m.set_csr(static_cast<uint16_t>(0x820 + i), b);
  t.m.set_csr(static_cast<uint16_t>(0x828 + i), l);
}
uint32_t ar(Rig& t, unsigned i) { return t.m.csr(static_cast<uint16_t>(0x810 + i)); }

// Halfword k of a numbered pattern: 0xH0kk with H the region digit, so that every halfword of
// a buffer is distinct and the expected words can be written down directly.
void fill16(Rig& t, uint32_t base, unsigned n, uint32_t tag) {
  for (unsigned k = 0; k < n; ++k) t.put16(base + 2 * k, tag | k);
}

void check_load(const od_ref::Retire& r, uint32_t addr, uint32_t rd, uint32_t v) {
  CHECK(!r.trap);
  CHECK_EQ(r.mem[0].kind, od_ref::MEMK_LOAD);
  CHECK_EQ(r.mem[0].addr, addr);
  CHECK_EQ(r.mem[0].size, 2);
  CHECK_EQ(r.mem[0].rdata, v);
  CHECK(r.gpr_we);
  CHECK_EQ(r.gpr_waddr, rd);
  CHECK_EQ(r.gpr_wdata, v);
}

void check_fault(const od_ref::Retire& r, uint8_t cause, uint32_t tval) {
  CHECK(r.trap);
  CHECK_EQ(r.trap_cause, cause);
  CHECK_EQ(r.trap_tval, tval);
  CHECK(!r.gpr_we);
  CHECK(!r.gpr2_we);
  CHECK_EQ(r.ar_we, 0);
  CHECK_EQ(r.mem[0].kind, od_ref::MEMK_NONE);
}

}  // namespace

TEST_CASE(ld32_rv_lw_both_parities) {
  // halfwords 0xA000.. from X + 0x100, 0xB000.. from Y + 0x200; LW at A[2:1] = 00, 01, 10, 11
  Rig t;
  fill16(t, XD + 0x100, 8, 0xA000u);
  fill16(t, YD + 0x200, 8, 0xB000u);
  t.m.set_gpr(1, XD + 0x100);
  t.m.set_gpr(2, YD + 0x200);
  t.ops({rv::lw(5, 1, 0), rv::lw(6, 1, 2), rv::lw(7, 1, 4), rv::lw(8, 1, 6),
         rv::lw(9, 2, 2), rv::lw(10, 2, 6), rv::lw(11, 2, 10)});
  check_load(t.step(), XD + 0x100, 5, 0xA001A000u);
  check_load(t.step(), XD + 0x102, 6, 0xA002A001u);  // words 0x100 (bank 0) and 0x104 (bank 1)
  check_load(t.step(), XD + 0x104, 7, 0xA003A002u);
  check_load(t.step(), XD + 0x106, 8, 0xA004A003u);  // words 0x104 (bank 1) and 0x108 (bank 0)
  check_load(t.step(), YD + 0x202, 9, 0xB002B001u);
  check_load(t.step(), YD + 0x206, 10, 0xB004B003u);
  check_load(t.step(), YD + 0x20A, 11, 0xB006B005u);
}

TEST_CASE(ld32_rvc_and_f_forms) {
  // C.LW, C.LWSP, FLW, C.FLW and C.FLWSP at halfword-aligned X and Y addresses (encodings
  // from the GNU assembler: c.lw a0,4(a1) 41c8; c.lwsp a2,8(sp) 4622; c.flw fa0,4(a1) 61c8;
  // c.flwsp fa1,8(sp) 65a2)
  Rig t(fpu_cfg());
  fill16(t, XD + 0x300, 16, 0xC000u);
  fill16(t, YD + 0x400, 16, 0xD000u);
  t.m.set_gpr(11, XD + 0x302);  // a1
  t.m.set_gpr(2, YD + 0x40A);   // sp
  t.c(0x41C8).c(0x4622);
  t.op(rv::i(6, 11, 2, 5, 0x07));  // flw f5, 6(a1): X + 0x308
  t.c(0x61C8).c(0x65A2);
  check_load(t.step(), XD + 0x306, 10, 0xC004C003u);
  check_load(t.step(), YD + 0x412, 12, 0xD00AD009u);
  const od_ref::Retire& f = t.step();
  CHECK(!f.trap);
  CHECK_EQ(f.mem[0].addr, XD + 0x308);
  CHECK(f.fpr_we);
  CHECK_EQ(f.fpr_wdata, 0xC005C004u);
  const od_ref::Retire& cf = t.step();
  CHECK(!cf.trap);
  CHECK_EQ(cf.mem[0].addr, XD + 0x306);
  CHECK_EQ(t.m.fpr(10), 0xC004C003u);
  const od_ref::Retire& cs = t.step();
  CHECK(!cs.trap);
  CHECK_EQ(cs.mem[0].addr, YD + 0x412);
  CHECK_EQ(t.m.fpr(11), 0xD00AD009u);
}

TEST_CASE(ld32_remaining_faults) {
  // misaligned where the rule keeps it: ITCM, AXI, core-local region, crossing the end of X
  // DTCM (into Y) and of Y DTCM (into the core-local region), odd addresses, stores, sub-word
  // loads; the destination is not written
  od_ref::Config c = fpu_cfg();
  c.axi_data = true;
  struct F {
    uint32_t insn;
    uint32_t base;
    uint8_t cause;
    uint32_t tval;
  };
  const F fs[] = {
      {rv::lw(5, 1, 2), 0x00000100u, MIS, 0x00000102u},          // ITCM data side
      {rv::lw(5, 1, 2), AXI, MIS, AXI + 2},                      // AXI space
      {rv::lw(5, 1, 2), PERIPH + 0x10, MIS, PERIPH + 0x12},      // core-local region
      {rv::lw(5, 1, 0), XD + 0xFFFEu, MIS, XD + 0xFFFEu},        // X DTCM end, upper in Y
      {rv::lw(5, 1, 0), YD + 0xFFFEu, MIS, YD + 0xFFFEu},        // Y DTCM end
      {rv::lw(5, 1, 1), XD + 0x40, MIS, XD + 0x41},              // odd
      {rv::lw(5, 1, 3), YD + 0x40, MIS, YD + 0x43},
      {rv::i(1, 1, 1, 5, 0x03), XD + 0x40, MIS, XD + 0x41},      // LH odd
      {rv::i(3, 1, 5, 5, 0x03), YD + 0x40, MIS, YD + 0x43},      // LHU odd
      {rv::i(2, 1, 2, 5, 0x07), XD + 0xFFFCu, MIS, XD + 0xFFFEu},  // FLW at the X end
      {rv::i(2, 1, 2, 5, 0x07), 0x00000200u, MIS, 0x00000202u},  // FLW in the ITCM
      {rv::i(1, 1, 2, 5, 0x07), XD + 0x40, MIS, XD + 0x41},      // FLW odd
  };
  for (const F& f : fs) {
    Rig t(c);
    t.m.set_csr(0x305, 0x200);
    t.m.set_gpr(1, f.base);
    t.m.set_gpr(5, 0x5A5A5A5Au);
    t.op(f.insn);
    const od_ref::Retire& r = t.step();
    check_fault(r, f.cause, f.tval);
    CHECK(!r.fpr_we);
    CHECK_EQ(t.m.gpr(5), 0x5A5A5A5Au);
  }
  // stores at halfword-aligned DTCM addresses stay misaligned; memory is unchanged
  const uint32_t st[] = {rv::sw(5, 1, 2), rv::s(6, 5, 1, 2, 0x27)};  // SW, FSW
  for (uint32_t s : st) {
    Rig t(c);
    t.m.set_csr(0x305, 0x200);
    t.m.set_gpr(1, XD + 0x80);
    t.m.set_gpr(5, 0x12345678u);
    t.op(s);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, SMIS);
    CHECK_EQ(r.trap_tval, XD + 0x80 + (s == st[0] ? 2u : 6u));
    CHECK_EQ(t.get32(XD + 0x80), 0u);
    CHECK_EQ(t.get32(XD + 0x84), 0u);
  }
  // the words on either side of the X DTCM end are still loadable
  Rig t(c);
  t.put32(XD + 0xFFFCu, 0x11112222u);
  t.put32(YD, 0x33334444u);
  t.m.set_gpr(1, XD + 0xFFFCu);
  t.ops({rv::lw(5, 1, 0), rv::lw(6, 1, 4)});
  check_load(t.step(), XD + 0xFFFCu, 5, 0x11112222u);
  check_load(t.step(), YD, 6, 0x33334444u);
}

TEST_CASE(ld32_ar_modes_modulo_wrap) {
  // Buffer at X + 0x106, length 10 (five halfwords, base and length not powers of two):
  // halfwords 0xE000..0xE004, the halfword after the buffer 0xEEEE, the one before 0xEFFF
  Rig t;
  const uint32_t b = XD + 0x106;
  fill16(t, b, 5, 0xE000u);
  t.put16(b + 10, 0xEEEEu);
  t.put16(b - 2, 0xEFFFu);
  // POSTM at the last halfword: upper halfword wraps to b; a <- b + 10 - 10 = b
  set_ar(t, 0, b + 8, 2, b, 10);
  // POSTI +1 word at the last halfword: A2 = b, a <- b + 12 - 10 = b + 2
  set_ar(t, 1, b + 8, 0, b, 10);
  // PREM m = 2 from b + 6: A = b + 8, A2 = upd(b + 6, 4) = b; a <- b + 8
  set_ar(t, 2, b + 6, 2, b, 10);
  // PREI -1 word from b + 2: A = upd(b + 2, -4) = b + 8, A2 = upd(b + 2, -2) = b; a <- b + 8
  set_ar(t, 3, b + 2, 0, b, 10);
  // IDXI +1 word from b + 4: A = b + 8, A2 = A + 2 (no wrap: reads past the buffer)
  set_ar(t, 4, b + 4, 0, b, 10);
  // IDXR x9 = 6 from b + 2: A = b + 8, A2 = b + 10
  set_ar(t, 5, b + 2, 0, b, 10);
  // POSTM inside the buffer, no wrap: b + 2 -> halfwords 1 and 2; a <- b + 4
  set_ar(t, 6, b + 2, 2, b, 10);
  t.m.set_gpr(9, 6);
  t.ops({arld(LW, 5, 0, POSTM, 0), arld(LW, 6, 1, POSTI, 1), arld(LW, 7, 2, PREM, 0),
         arld(LW, 8, 3, PREI, -1), arld(LW, 10, 4, IDXI, 1), arld(LW, 11, 5, IDXR, 9),
         arld(LW, 12, 6, POSTM, 0)});
  const od_ref::Retire& r0 = t.step();
  check_load(r0, b + 8, 5, 0xE000E004u);
  CHECK_EQ(r0.ar_we, 1);
  CHECK_EQ(r0.ar_wdata[0], b);
  check_load(t.step(), b + 8, 6, 0xE000E004u);
  CHECK_EQ(ar(t, 1), b + 2);
  check_load(t.step(), b + 8, 7, 0xE000E004u);
  CHECK_EQ(ar(t, 2), b + 8);
  check_load(t.step(), b + 8, 8, 0xE000E004u);
  CHECK_EQ(ar(t, 3), b + 8);
  const od_ref::Retire& r4 = t.step();
  check_load(r4, b + 8, 10, 0xEEEEE004u);
  CHECK_EQ(r4.ar_we, 0);
  check_load(t.step(), b + 8, 11, 0xEEEEE004u);
  check_load(t.step(), b + 2, 12, 0xE002E001u);
  CHECK_EQ(ar(t, 6), b + 4);
  // sub-word loads in modulo mode do not wrap inside the access and need natural alignment
  Rig u;
  fill16(u, b, 5, 0xE000u);
  set_ar(u, 0, b + 8, 2, b, 10);
  u.ops({arld(LHU, 5, 0, POSTM, 0), arld(LHU, 6, 0, POSTM, 0)});
  const od_ref::Retire& h0 = u.step();
  CHECK_EQ(h0.mem[0].size, 1);
  CHECK_EQ(h0.gpr_wdata, 0xE004u);
  CHECK_EQ(u.step().gpr_wdata, 0xE000u);
}

TEST_CASE(ld32_ar_wrap_at_dtcm_end) {
  // a modulo buffer that ends at the end of X DTCM: the wrapped upper halfword stays in X, so
  // the load at the last halfword is performed where the linear one crosses into Y DTCM
  Rig t;
  const uint32_t b = XD + 0xFFF0u;
  fill16(t, b, 8, 0xF000u);
  t.put16(YD, 0x9999u);
  set_ar(t, 0, XD + 0xFFFEu, 2, b, 16);
  set_ar(t, 1, XD + 0xFFFEu, 2);  // linear
  t.m.set_csr(0x305, 0x200);
  t.ops({arld(LW, 5, 0, POSTM, 0), arld(LW, 6, 1, POSTM, 0)});
  check_load(t.step(), XD + 0xFFFEu, 5, 0xF000F007u);
  CHECK_EQ(ar(t, 0), b);
  check_fault(t.step(), MIS, XD + 0xFFFEu);
  CHECK_EQ(ar(t, 1), XD + 0xFFFEu);
}

TEST_CASE(ld32_ar_odd_buffer_end) {
  // buffer end b + l odd (b = X + 0x200, l = 7): the wrap gives an odd upper-halfword address
  // (misaligned, mtval = A, no pointer update); without a wrap the upper halfword is read at
  // A + 2 even though its second byte lies past the buffer
  Rig t;
  const uint32_t b = XD + 0x200;
  fill16(t, b, 5, 0x7000u);
  t.m.set_csr(0x305, 0x200);
  set_ar(t, 0, b + 6, 2, b, 7);
  set_ar(t, 1, b + 4, 2, b, 7);
  t.ops({arld(LW, 5, 0, POSTM, 0), arld(LW, 6, 1, POSTM, 0)});
  check_fault(t.step(), MIS, b + 6);
  CHECK_EQ(ar(t, 0), b + 6);
  t.put32(0x200, rv::jal(0, 4 - 0x200));
  t.step();
  check_load(t.step(), b + 4, 6, 0x70037002u);
  CHECK_EQ(ar(t, 1), b + 6);
}

TEST_CASE(ld32_ar_bitrev_and_linear) {
  // bit-reversed registers use A + 2 in every mode; a linear register's PREM/PREI use A + 2
  Rig t;
  fill16(t, XD + 0x400, 16, 0x6000u);
  set_ar(t, 0, XD + 0x402, 16, XD + 0x400, 4);  // b and l ignored with bit-reverse
  t.m.set_csr(0x808, 1);
  set_ar(t, 1, XD + 0x40A, 6);
  t.ops({arld(LW, 5, 0, POSTM, 0), arld(LW, 6, 1, PREM, 0), arld(LW, 7, 1, PREI, -3)});
  check_load(t.step(), XD + 0x402, 5, 0x60026001u);
  CHECK_EQ(ar(t, 0), XD + 0x412);  // 0x402 +r 0x10
  check_load(t.step(), XD + 0x410, 6, 0x60096008u);
  check_load(t.step(), XD + 0x404, 7, 0x60036002u);
}

TEST_CASE(ld32_dual_load_alignments) {
  // each half at A[2:1] = 00, 01, 10, 11 in every combination; linear, m = 4
  for (unsigned px = 0; px < 4; ++px) {
    for (unsigned py = 0; py < 4; ++py) {
      Rig t;
      fill16(t, XD + 0x500, 16, 0x1000u);
      fill16(t, YD + 0x600, 16, 0x2000u);
      set_ar(t, 2, XD + 0x500 + 2 * px, 4);
      set_ar(t, 5, YD + 0x600 + 2 * py, 4);
      t.ops({dload(8, 9, 2, 5), dload(10, 11, 2, 5)});
      for (unsigned k = 0; k < 2; ++k) {
        const od_ref::Retire& r = t.step();
        const uint32_t hx = px + 2 * k;
        const uint32_t hy = py + 2 * k;
        CHECK(!r.trap);
        CHECK_EQ(r.mem[0].addr, XD + 0x500 + 2 * hx);
        CHECK_EQ(r.mem[1].addr, YD + 0x600 + 2 * hy);
        CHECK_EQ(r.mem[0].size, 2);
        CHECK_EQ(r.mem[1].size, 2);
        CHECK_EQ(r.gpr_wdata, ((0x1000u | (hx + 1)) << 16) | 0x1000u | hx);
        CHECK_EQ(r.gpr2_wdata, ((0x2000u | (hy + 1)) << 16) | 0x2000u | hy);
        CHECK_EQ(r.ar_wdata[0], XD + 0x500 + 2 * hx + 4);
        CHECK_EQ(r.ar_wdata[1], YD + 0x600 + 2 * hy + 4);
      }
    }
  }
}

TEST_CASE(ld32_dual_load_modulo) {
  // X: buffer X + 0x706, length 14 (seven halfwords), m = 2, from its last halfword: the upper
  // halfword wraps to b. Y: buffer Y + 0x80A, length 6, m = -2 (backwards), at b + 4: upper
  // halfword wraps to b (upd(b + 4, 2) = b + 6 - 6), then a <- b + 2.
  Rig t;
  const uint32_t bx = XD + 0x706;
  const uint32_t by = YD + 0x80A;
  fill16(t, bx, 7, 0x3000u);
  fill16(t, by, 3, 0x4000u);
  set_ar(t, 0, bx + 12, 2, bx, 14);
  set_ar(t, 1, by + 4, static_cast<uint32_t>(-2), by, 6);
  t.ops({dload(5, 6, 0, 1), dload(7, 8, 0, 1), dload(9, 10, 0, 1)});
  const od_ref::Retire& r0 = t.step();
  CHECK(!r0.trap);
  CHECK_EQ(r0.gpr_wdata, 0x30003006u);
  CHECK_EQ(r0.gpr2_wdata, 0x40004002u);
  CHECK_EQ(r0.ar_wdata[0], bx);
  CHECK_EQ(r0.ar_wdata[1], by + 2);
  const od_ref::Retire& r1 = t.step();
  CHECK_EQ(r1.gpr_wdata, 0x30013000u);
  CHECK_EQ(r1.gpr2_wdata, 0x40024001u);
  CHECK_EQ(r1.ar_wdata[1], by);
  const od_ref::Retire& r2 = t.step();
  CHECK_EQ(r2.gpr_wdata, 0x30023001u);
  CHECK_EQ(r2.gpr2_wdata, 0x40014000u);
  CHECK_EQ(r2.ar_wdata[1], by + 4);  // b - 2 + 6
}

TEST_CASE(ld32_dual_load_faults) {
  // the 32-bit load rule per half (X first): a wrap to an odd address, the end of a DTCM,
  // a halfword-aligned pointer outside the DTCMs; mtval is the half's access address
  struct F {
    uint32_t ax, bx, lx;
    uint32_t ay, by, ly;
    uint8_t cause;
    uint32_t tval;
  };
  const F fs[] = {
      {XD + 0x106, XD + 0x100, 7, YD, 0, 0, MIS, XD + 0x106},       // X wraps to an odd A2
      {XD, 0, 0, YD + 0x208, YD + 0x200, 9, MIS, YD + 0x208},       // Y wraps to an odd A2
      {XD + 0xFFFEu, 0, 0, YD + 0xFFFEu, 0, 0, MIS, XD + 0xFFFEu},  // X first
      {XD + 0x2, 0, 0, YD + 0xFFFEu, 0, 0, MIS, YD + 0xFFFEu},
      {0x00000102u, 0, 0, YD, 0, 0, MIS, 0x00000102u},              // ITCM, halfword aligned
      {XD + 2, 0, 0, XD + 6, 0, 0, 5, XD + 6},                      // Y pointer in X DTCM
  };
  for (const F& f : fs) {
    Rig t;
    t.m.set_csr(0x305, 0x200);
    set_ar(t, 0, f.ax, 2, f.bx, f.lx);
    set_ar(t, 1, f.ay, 2, f.by, f.ly);
    t.op(dload(5, 6, 0, 1));
    check_fault(t.step(), f.cause, f.tval);
    CHECK_EQ(ar(t, 0), f.ax);
    CHECK_EQ(ar(t, 1), f.ay);
  }
}

TEST_CASE(ld32_predicated_off) {
  // a predicated-off halfword-aligned load (AR word load, dual load) accesses nothing, writes
  // nothing and updates no pointer, also where it would fault
  Rig t;
  t.m.set_csr(0x305, 0x200);
  set_ar(t, 0, XD + 0x10A, 2, XD + 0x100, 12);
  set_ar(t, 1, YD + 0xFFFEu, 4);
  t.m.set_gpr(5, 1);  // Z(x5) = 0
  t.ops({arld(LW, 5, 0, POSTM, 0, PD(DZ)), dload(5, 6, 0, 1, PD(DZ)),
         arld(LW, 5, 0, POSTM, 0, PS(3))});
  for (unsigned k = 0; k < 3; ++k) {
    const od_ref::Retire& r = t.step();
    CHECK(r.pred_off);
    CHECK(!r.trap);
    CHECK(!r.gpr_we);
    CHECK_EQ(r.ar_we, 0);
    CHECK_EQ(r.mem[0].kind, od_ref::MEMK_NONE);
    CHECK_EQ(r.mem[1].kind, od_ref::MEMK_NONE);
  }
  CHECK_EQ(ar(t, 0), XD + 0x10A);
  CHECK_EQ(ar(t, 1), YD + 0xFFFEu);
}
