// Address generation tests: every AR load/store mode, modulo wrap forward and backward with
// odd lengths and unaligned bases (and the single-correction rule outside its limits),
// bit-reversed order for N = 8 and N = 16, the dual X/Y load with its exceptions, AR control.
#include "od_ref_test.h"

using namespace odt;
using namespace odt::dsp;

namespace {

constexpr uint32_t XD = 0x00020000u;  // X DTCM base (npu-control)
constexpr uint32_t YD = 0x00030000u;  // Y DTCM base

void set_ar(Rig& t, unsigned i, uint32_t a, uint32_t m = 0, uint32_t b = 0, uint32_t l = 0) {
  t.m.set_csr(static_cast<uint16_t>(0x810 + i), a);
  t.m.set_csr(static_cast<uint16_t>(0x818 + i), m);
  t.m.set_csr(static_cast<uint16_t>(0x820 + i), b);
  t.m.set_csr(static_cast<uint16_t>(0x828 + i), l);
}
uint32_t ar(Rig& t, unsigned i) { return t.m.csr(static_cast<uint16_t>(0x810 + i)); }

}  // namespace

TEST_CASE(agu_load_modes_linear) {
  Rig t;
  for (uint32_t k = 0; k < 16; ++k) t.put32(XD + 0x100 + 4 * k, 0x1000u + k);
  set_ar(t, 2, XD + 0x120, 8);
  t.m.set_gpr(9, 12);
  t.ops({arld(LW, 5, 2, POSTI, 1),     // 0x120, a = 0x124
         arld(LW, 6, 2, POSTI, -3),    // 0x124, a = 0x118
         arld(LW, 7, 2, POSTM, 0),     // 0x118, a = 0x120
         arld(LW, 8, 2, PREM, 0),      // a = 0x128, 0x128
         arld(LW, 10, 2, PREI, -2),    // a = 0x120, 0x120
         arld(LW, 11, 2, IDXR, 9),     // 0x120 + 12, no update
         arld(LW, 12, 2, IDXI, -8),    // 0x120 - 32, no update
         arld(LW, 13, 2, IDXI, 31)});  // 0x120 + 124 (outside the filled words: 0)
  const od_ref::Retire& r = t.step();
  CHECK_EQ(r.mem[0].kind, od_ref::MEMK_LOAD);
  CHECK_EQ(r.mem[0].addr, XD + 0x120);
  CHECK_EQ(r.mem[0].size, 2);
  CHECK_EQ(r.mem[0].rdata, 0x1008u);
  CHECK_EQ(r.ar_we, 1);
  CHECK_EQ(r.ar_idx[0], 2);
  CHECK_EQ(r.ar_wdata[0], XD + 0x124);
  CHECK_EQ(t.m.gpr(5), 0x1008u);
  t.step();
  CHECK_EQ(t.m.gpr(6), 0x1009u);
  CHECK_EQ(ar(t, 2), XD + 0x118);
  t.step();
  CHECK_EQ(t.m.gpr(7), 0x1006u);
  CHECK_EQ(ar(t, 2), XD + 0x120);
  t.step();
  CHECK_EQ(t.m.gpr(8), 0x100Au);
  CHECK_EQ(ar(t, 2), XD + 0x128);
  t.step();
  CHECK_EQ(t.m.gpr(10), 0x1008u);
  CHECK_EQ(ar(t, 2), XD + 0x120);
  const od_ref::Retire& r2 = t.step();
  CHECK_EQ(t.m.gpr(11), 0x100Bu);
  CHECK_EQ(r2.ar_we, 0);
  t.step();
  CHECK_EQ(t.m.gpr(12), 0x1000u);
  t.step();
  CHECK_EQ(t.m.gpr(13), 0u);
  CHECK_EQ(ar(t, 2), XD + 0x120);
}

TEST_CASE(agu_subword_loads_stores) {
  Rig t;
  t.put32(XD + 0x40, 0x8081F2F3u);
  set_ar(t, 0, XD + 0x40);
  t.m.set_gpr(4, 0xDEADBEEFu);
  t.ops({arld(LB, 5, 0, IDXI, 1),     // byte 0x41 = 0xF2 sign-extended
         arld(LBU, 6, 0, IDXI, 1),
         arld(LH, 7, 0, IDXI, 1),     // halfword at 0x42 = 0x8081
         arld(LHU, 8, 0, POSTI, 1),   // halfword at 0x40, a += 2
         arst(SB, 4, 0, POSTI, 1),    // byte at 0x42, a += 1
         arst(SH, 4, 0, PREI, 1),     // a = 0x45 misaligned halfword: fault, a unchanged
         arst(SW, 4, 0, IDXI, 1)});   // word at 0x43 + 4 misaligned too
  t.run(4);
  CHECK_EQ(t.m.gpr(5), 0xFFFFFFF2u);
  CHECK_EQ(t.m.gpr(6), 0x000000F2u);
  CHECK_EQ(t.m.gpr(7), 0xFFFF8081u);
  CHECK_EQ(t.m.gpr(8), 0x0000F2F3u);
  CHECK_EQ(ar(t, 0), XD + 0x42);
  const od_ref::Retire& s = t.step();
  CHECK_EQ(s.mem[0].kind, od_ref::MEMK_STORE);
  CHECK_EQ(s.mem[0].addr, XD + 0x42);
  CHECK_EQ(s.mem[0].size, 0);
  CHECK_EQ(s.mem[0].wdata, 0xEFu);
  CHECK_EQ(t.get32(XD + 0x40), 0x80EFF2F3u);
  CHECK_EQ(ar(t, 0), XD + 0x43);
  t.m.set_csr(0x305, 0x100);  // mtvec
  const od_ref::Retire& f = t.step();
  CHECK(f.trap);
  CHECK_EQ(f.trap_cause, 6);
  CHECK_EQ(f.trap_tval, XD + 0x45);
  CHECK_EQ(f.ar_we, 0);
  CHECK_EQ(f.next_pc, 0x100u);
  CHECK_EQ(ar(t, 0), XD + 0x43);  // a faulting access updates no pointer
}

TEST_CASE(agu_store_modes) {
  Rig t;
  set_ar(t, 7, XD + 0x200, 0xFFFFFFF8u);  // m = -8
  t.m.set_gpr(1, 0x11111111u);
  t.m.set_gpr(2, 0x22222222u);
  t.m.set_gpr(3, 16);
  t.ops({arst(SW, 1, 7, POSTM, 0),   // 0x200, a = 0x1F8
         arst(SW, 2, 7, PREM, 0),    // a = 0x1F0, store there
         arst(SW, 1, 7, IDXR, 3),    // 0x1F0 + 16
         arst(SH, 2, 7, PREI, -1)}); // a = 0x1EE
  t.run(4);
  CHECK_EQ(t.get32(XD + 0x200), 0x11111111u);
  CHECK_EQ(t.get32(XD + 0x1F0), 0x22222222u);
  CHECK_EQ(t.get32(XD + 0x1EC), 0x22220000u);
  CHECK_EQ(ar(t, 7), XD + 0x1EE);
}

TEST_CASE(agu_modulo_wrap) {
  // b = 0x20100, l = 12 (three words)
  struct M {
    uint32_t a;
    uint32_t step;  // byte step as applied (m register)
    uint32_t exp;
  };
  const uint32_t B = XD + 0x100;
  const M ms[] = {
      {B + 8, 4, B},                            // forward wrap at the end
      {B + 4, 4, B + 8},                        // no wrap
      {B + 8, 8, B + 4},                        // step larger than the remaining distance
      {B, 0xFFFFFFFCu, B + 8},                  // backward wrap at the start
      {B + 4, 0xFFFFFFF4u, B + 4},              // |s| = l backwards
      {B + 4, 12, B + 4},                       // |s| = l forwards
      {B, 30, B + 18},                          // outside the limits: one correction only
      {B - 16, 4, B - 12},                      // a below the buffer, forward: no correction
      {B + 0x100, 0xFFFFFFFCu, B + 0xFC},       // a above the buffer, backward: none
  };
  for (const M& x : ms) {
    Rig t;
    set_ar(t, 3, x.a, x.step, B, 12);
    t.op(arld(LW, 5, 3, POSTM, 0));
    t.step();
    CHECK_EQ(ar(t, 3), x.exp);
  }
}

TEST_CASE(agu_modulo_odd_length_unaligned_base) {
  // b = 0x20203, l = 7 bytes: elements 0x20203..0x20209, byte accesses by POSTI
  const uint32_t B = XD + 0x203;
  Rig t;
  for (uint32_t k = 0; k < 7; ++k) t.m.write_byte(B + k, static_cast<uint8_t>(0xA0 + k));
  set_ar(t, 1, B + 5, 0, B, 7);
  for (int k = 0; k < 9; ++k) t.op(arld(LBU, 5, 1, POSTI, 1));
  // a walks 5, 6, 0, 1, ... (indices); loaded bytes follow
  const unsigned order[] = {5, 6, 0, 1, 2, 3, 4, 5, 6};
  for (unsigned k = 0; k < 9; ++k) {
    const od_ref::Retire& r = t.step();
    CHECK_EQ(r.mem[0].addr, B + order[k]);
    CHECK_EQ(t.m.gpr(5), 0xA0u + order[k]);
  }
  CHECK_EQ(ar(t, 1), B + 0);
  // backwards by 3 from index 0: -3 -> index 4; then 4 + 3 = 7 -> index 0; 0 - 1 -> 6; 5
  t.op(arld(LBU, 5, 1, PREI, -3));
  t.op(araddi(1, 3));
  t.op(araddi(1, -1));
  t.op(araddi(1, -1));
  t.step();
  CHECK_EQ(ar(t, 1), B + 4);  // 0 - 3 = -3 -> index 4
  const od_ref::Retire& r = t.step();
  CHECK_EQ(r.ar_we, 1);
  CHECK_EQ(r.ar_wdata[0], B + 0);
  t.step();
  CHECK_EQ(ar(t, 1), B + 6);
  t.step();
  CHECK_EQ(ar(t, 1), B + 5);
}

TEST_CASE(agu_modulo_halfword_unaligned_base) {
  // b = 0x20306 (not a multiple of the 10-byte length), five halfwords
  const uint32_t B = XD + 0x306;
  Rig t;
  set_ar(t, 4, B + 6, 4, B, 10);  // m = +4 (two halfwords)
  for (int k = 0; k < 5; ++k) t.op(arld(LH, 5, 4, POSTM, 0));
  const uint32_t addrs[] = {B + 6, B + 0, B + 4, B + 8, B + 2};
  for (uint32_t a : addrs) CHECK_EQ(t.step().mem[0].addr, a);
  CHECK_EQ(ar(t, 4), B + 6);
}

namespace {

// Bit reversal of an index over n bits, written independently of the model's adder.
unsigned rev_bits(unsigned v, unsigned n) {
  unsigned r = 0;
  for (unsigned k = 0; k < n; ++k) {
    if (v & (1u << k)) r |= 1u << (n - 1 - k);
  }
  return r;
}

void check_bitrev(unsigned n_log2, unsigned size, unsigned f3) {
  const unsigned N = 1u << n_log2;
  const uint32_t base = XD + 0x400;  // aligned to N * size
  Rig t;
  set_ar(t, 5, base, (N / 2) * size);
  t.m.set_csr(0x808, 1u << 5);  // bit-reversed update for a5
  for (unsigned k = 0; k < N; ++k) t.op(arld(f3, 6, 5, POSTM, 0));
  for (unsigned k = 0; k < N; ++k) {
    const od_ref::Retire& r = t.step();
    CHECK_EQ(r.mem[0].addr, base + rev_bits(k, n_log2) * size);
  }
}

}  // namespace

TEST_CASE(agu_bit_reverse_n8_words) { check_bitrev(3, 4, LW); }
TEST_CASE(agu_bit_reverse_n16_halfwords) { check_bitrev(4, 2, LH); }

TEST_CASE(agu_bit_reverse_literal_order) {
  // N = 8 words from 0x20400: indices 0 4 2 6 1 5 3 7, then the carry leaves the buffer
  Rig t;
  set_ar(t, 0, XD + 0x400, 16, XD + 0x400, 32);  // b and l are ignored in this mode
  t.m.set_csr(0x808, 1);
  for (int k = 0; k < 9; ++k) t.op(arld(LW, 6, 0, POSTM, 0));
  const uint32_t offs[] = {0x00, 0x10, 0x08, 0x18, 0x04, 0x14, 0x0C, 0x1C, 0x02};
  for (uint32_t o : offs) {
    const od_ref::Retire& r = t.step();
    // 0x20402 is halfword aligned in X DTCM: a 32-bit load, upper halfword at 0x20404
    CHECK(!r.trap);
    CHECK_EQ(r.mem[0].addr, XD + 0x400 + o);
  }
  // ARADDI also uses the reverse-carry update: 0x20400 +r 0x10
  Rig u;
  set_ar(u, 0, XD + 0x418);
  u.m.set_csr(0x808, 1);
  u.op(araddi(0, 0x10));
  u.step();
  CHECK_EQ(ar(u, 0), XD + 0x404);
}

TEST_CASE(agu_dual_load) {
  Rig t;
  t.put32(XD + 0x10, 0x11223344u);
  t.put32(YD + 0x20, 0x55667788u);
  set_ar(t, 1, XD + 0x10, 4);
  set_ar(t, 6, YD + 0x20, 0xFFFFFFFCu, YD + 0x20, 8);  // modulo: wraps backwards
  t.op(dload(10, 11, 1, 6));
  const od_ref::Retire& r = t.step();
  CHECK(!r.trap);
  CHECK(r.gpr_we);
  CHECK_EQ(r.gpr_waddr, 10);
  CHECK_EQ(r.gpr_wdata, 0x11223344u);
  CHECK(r.gpr2_we);
  CHECK_EQ(r.gpr2_waddr, 11);
  CHECK_EQ(r.gpr2_wdata, 0x55667788u);
  CHECK_EQ(r.mem[0].kind, od_ref::MEMK_LOAD);
  CHECK_EQ(r.mem[0].addr, XD + 0x10);
  CHECK_EQ(r.mem[1].kind, od_ref::MEMK_LOAD);
  CHECK_EQ(r.mem[1].addr, YD + 0x20);
  CHECK_EQ(r.mem[1].size, 2);
  CHECK_EQ(r.ar_we, 3);
  CHECK_EQ(r.ar_idx[0], 1);
  CHECK_EQ(r.ar_wdata[0], XD + 0x14);
  CHECK_EQ(r.ar_idx[1], 6);
  CHECK_EQ(r.ar_wdata[1], YD + 0x24);
  // both destinations x0: loads happen, nothing written
  t.op(dload(0, 0, 1, 6));
  const od_ref::Retire& z = t.step();
  CHECK(!z.gpr_we);
  CHECK(!z.gpr2_we);
  CHECK_EQ(z.ar_we, 3);
}

TEST_CASE(agu_dual_load_faults) {
  struct F {
    uint32_t ax;
    uint32_t ay;
    uint8_t cause;
    uint32_t tval;
  };
  const F fs[] = {
      {XD + 1, YD + 4, 4, XD + 1},  // X misaligned (odd)
      {XD + 3, YD + 4, 4, XD + 3},
      {YD + 0, YD + 4, 5, YD + 0},  // X pointer in Y DTCM
      {YD + 2, YD + 4, 5, YD + 2},  // halfword aligned in a DTCM: not misaligned, wrong DTCM
      {XD + 0, YD + 7, 4, YD + 7},  // Y misaligned (odd)
      {XD + 0, XD + 8, 5, XD + 8},  // Y pointer in X DTCM
      {XD + 1, XD + 9, 4, XD + 1},  // X half first
      {0x00000100u, YD, 5, 0x00000100u},  // ITCM is not X DTCM
      {0x00000102u, YD, 4, 0x00000102u},  // halfword aligned outside the DTCMs: misaligned
      {XD + 0xFFFEu, YD, 4, XD + 0xFFFEu},  // X upper halfword past the X DTCM end (in Y)
      {XD, YD + 0xFFFEu, 4, YD + 0xFFFEu},  // Y upper halfword past the Y DTCM end
      {XD + 0xFFFEu, YD + 1, 4, XD + 0xFFFEu},  // X half first
  };
  for (const F& f : fs) {
    Rig t;
    set_ar(t, 0, f.ax, 4);
    set_ar(t, 1, f.ay, 4);
    t.op(dload(5, 6, 0, 1));
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, f.cause);
    CHECK_EQ(r.trap_tval, f.tval);
    CHECK(!r.gpr_we);
    CHECK(!r.gpr2_we);
    CHECK_EQ(r.ar_we, 0);
    CHECK_EQ(r.mem[0].kind, od_ref::MEMK_NONE);
    CHECK_EQ(ar(t, 0), f.ax);
    CHECK_EQ(ar(t, 1), f.ay);
  }
  // illegal: same AR, same nonzero destination, nonzero reserved fields
  const uint32_t bad[] = {dload(5, 6, 2, 2), dload(5, 5, 0, 1), dload(5, 6, 0, 1) | (1u << 18),
                          dload(5, 6, 0, 1) | (1u << 25), dload(5, 6, 0, 1) | (1u << 26)};
  for (uint32_t b : bad) {
    Rig t;
    t.op(b);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, b);
  }
}

TEST_CASE(agu_region_faults) {
  Rig t;
  set_ar(t, 0, 0x00040F00u);  // core-local region, an offset outside the register map
  set_ar(t, 1, 0x10000000u);  // AXI space
  set_ar(t, 2, 0x00000400u);  // ITCM: data accesses allowed
  t.ops({arld(LW, 5, 0, POSTI, 1), arst(SW, 5, 0, POSTI, 1), arld(LW, 5, 1, POSTI, 1),
         arst(SB, 5, 1, IDXI, 0), arld(LW, 5, 2, POSTI, 1)});
  const uint8_t causes[] = {5, 7, 5, 7};
  const uint32_t tvals[] = {0x00040F00u, 0x00040F00u, 0x10000000u, 0x10000000u};
  for (unsigned k = 0; k < 4; ++k) {
    t.m.set_csr(0x305, 4 * (k + 1));  // handler = next instruction
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, causes[k]);
    CHECK_EQ(r.trap_tval, tvals[k]);
  }
  CHECK(!t.step().trap);
  CHECK_EQ(ar(t, 0), 0x00040F00u);
  CHECK_EQ(ar(t, 2), 0x00000404u);
  // With AXI data access enabled the AXI address works
  od_ref::Config c = npu_cfg();
  c.axi_data = true;
  Rig u(c);
  u.put32(0x10000000u, 0x5A5A1234u);
  set_ar(u, 1, 0x10000000u);
  u.op(arld(LW, 5, 1, POSTI, 1));
  CHECK(!u.step().trap);
  CHECK_EQ(u.m.gpr(5), 0x5A5A1234u);
}

TEST_CASE(agu_illegal_encodings) {
  const uint32_t bad[] = {
      arld(LW, 5, 0, 6, 0), arld(LW, 5, 0, 7, 0),  // reserved modes
      arld(LW, 5, 0, POSTM, 1),                     // offset must be 0
      arld(LW, 5, 0, PREM, -32),
      arst(SW, 5, 0, POSTM, 2),
      arld(LW, 5, 0, IDXR, 32),                     // idx with [26] = 1
      arst(SW, 5, 0, 0, 0, PD(DZ)),                 // stores take static predicates only
      arwr(0, SEL_A, 1) | (1u << 20),               // ARWR [24:20] = 0
      arrd(5, 0, SEL_M) | (1u << 24),               // ARRD [24:20] = 0
      araddi(0, 1) | (1u << 10),                    // ARADDI [11:10] = 0
      lbctl(1) | (1u << 22),                        // LBCTL other fields 0
      lbctl(1) | (1u << 15),
      lbctl(1) | (1u << 7),
      arwr(0, SEL_A, 1, PD(DZ)),                    // AR control: static predicates only
      araddi(0, 1, PD(DS, true)),
      lbctl(0, PD(DP)),
  };
  for (uint32_t b : bad) {
    Rig t;
    t.op(b);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, b);
  }
}

TEST_CASE(agu_ar_control) {
  Rig t;
  t.m.set_gpr(1, 0x00020010u);
  t.m.set_gpr(2, 0x00000008u);
  t.m.set_gpr(3, 0x00020000u);
  t.m.set_gpr(4, 0x00000018u);
  t.ops({arwr(3, SEL_A, 1), arwr(3, SEL_M, 2), arwr(3, SEL_B, 3), arwr(3, SEL_L, 4),
         arrd(5, 3, SEL_A), arrd(6, 3, SEL_M), arrd(7, 3, SEL_B), arrd(8, 3, SEL_L),
         araddi(3, 12),      // 0x20010 + 12 = 0x2001C >= 0x20018: wraps to 0x20004
         araddi(3, -8),      // 0x1FFFC < b: wraps to 0x20014
         lbctl(1), rv::csrr(9, 0x809), lbctl(2), rv::csrr(10, 0x809), lbctl(0),
         rv::csrr(11, 0x809)});
  const od_ref::Retire& w = t.step();
  CHECK_EQ(w.ar_we, 1);
  CHECK_EQ(w.ar_idx[0], 3);
  CHECK_EQ(w.ar_wdata[0], 0x00020010u);
  for (int k = 0; k < 3; ++k) CHECK_EQ(t.step().ar_we, 0);  // m, b, l: no pointer write
  t.run(4);
  CHECK_EQ(t.m.gpr(5), 0x00020010u);
  CHECK_EQ(t.m.gpr(6), 0x00000008u);
  CHECK_EQ(t.m.gpr(7), 0x00020000u);
  CHECK_EQ(t.m.gpr(8), 0x00000018u);
  const od_ref::Retire& a1 = t.step();
  CHECK_EQ(a1.ar_wdata[0], 0x00020004u);
  t.step();
  CHECK_EQ(ar(t, 3), 0x00020014u);
  t.run(6);
  CHECK_EQ(t.m.gpr(9), 1u);
  CHECK_EQ(t.m.gpr(10), 1u);  // unlock all does not change the lock mode
  CHECK_EQ(t.m.gpr(11), 0u);
  // odlbctl write: bit 0 is the lock mode, bits 2:1 read 0
  Rig u;
  u.m.set_gpr(1, 7);
  u.op(rv::csrrw(2, 0x809, 1));
  const od_ref::Retire& c = u.step();
  CHECK(c.csr_we);
  CHECK_EQ(c.csr_wdata, 1u);
  CHECK_EQ(u.m.csr(0x809), 1u);
}

TEST_CASE(agu_predicated_off_access) {
  Rig t;
  set_ar(t, 0, XD + 0x10, 4);
  t.m.set_gpr(5, 0);  // predicate register rd = x5 is zero
  t.ops({arld(LW, 5, 0, POSTM, 0, PD(DZ, true)),  // not Z: off
         arst(SW, 5, 0, POSTM, 0, PS(2)),         // f2 = 0: off
         dload(5, 6, 0, 1, PD(DZ, true))});
  for (int k = 0; k < 3; ++k) {
    const od_ref::Retire& r = t.step();
    CHECK(r.pred_off);
    CHECK(!r.trap);
    CHECK_EQ(r.mem[0].kind, od_ref::MEMK_NONE);
    CHECK_EQ(r.ar_we, 0);
    CHECK(!r.gpr_we);
    CHECK_EQ(r.next_pc, 4u * (k + 1));
  }
  CHECK_EQ(ar(t, 0), XD + 0x10);
  // a predicated-off access raises no access fault either
  Rig u;
  set_ar(u, 0, 0x00040000u);
  u.op(arld(LW, 5, 0, POSTI, 1, PS(0)));
  const od_ref::Retire& r = u.step();
  CHECK(r.pred_off);
  CHECK(!r.trap);
}

// Extension-state entries of the retire record (doc/interfaces.rst, Retire interface): ARWR of
// m, b, l names m/b/l{ar} by CSR number, ARWR of a is a pointer write; LBCTL reports odlbctl as
// the CSR write of the same effect (lock mode after, unlock bit 1, invalidate bit 2).
TEST_CASE(agu_xs_record) {
  Rig t;
  t.m.set_gpr(1, 0x00020010u);
  t.m.set_gpr(2, 0x00000008u);
  t.m.set_gpr(3, 0x00020000u);
  t.m.set_gpr(4, 0x00000018u);
  t.ops({arwr(3, SEL_A, 1), arwr(3, SEL_M, 2), arwr(5, SEL_B, 3), arwr(7, SEL_L, 4),
         lbctl(1), lbctl(2), lbctl(3), lbctl(0), lbctl(3), arwr(2, SEL_M, 2, PS(0))});
  const od_ref::Retire& a = t.step();
  CHECK_EQ(a.xs_we, 0);
  CHECK_EQ(a.ar_we, 1);
  const uint16_t idx[3] = {0x81B, 0x825, 0x82F};
  const uint32_t val[3] = {0x00000008u, 0x00020000u, 0x00000018u};
  for (int k = 0; k < 3; ++k) {
    const od_ref::Retire& w = t.step();
    CHECK_EQ(w.xs_we, 1);
    CHECK_EQ(w.xs_idx[0], idx[k]);
    CHECK_EQ(w.xs_wdata[0], val[k]);
    CHECK_EQ(w.ar_we, 0);
  }
  const uint32_t lb[5] = {1u, 3u, 5u, 0u, 4u};  // on, unlock, inval, off, inval
  for (int k = 0; k < 5; ++k) {
    const od_ref::Retire& w = t.step();
    CHECK_EQ(w.xs_we, 1);
    CHECK_EQ(w.xs_idx[0], 0x809);
    CHECK_EQ(w.xs_wdata[0], lb[k]);
  }
  const od_ref::Retire& p = t.step();  // f0 is 0: predicated off, no write
  CHECK(p.pred_off);
  CHECK_EQ(p.xs_we, 0);
  CHECK_EQ(t.m.csr(0x81A), 0u);
}
