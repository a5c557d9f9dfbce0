// Hardware loop, predicate, compare, flag logic and BRF tests (doc/isa.rst: loop semantics,
// predicates, branch file). Expected PCs and counts are traced by hand.
#include "od_ref_test.h"

using namespace odt;
using namespace odt::dsp;

namespace {

constexpr uint16_t LP0CNT = 0x804;
constexpr uint16_t LP1CNT = 0x807;

// Steps n instructions and returns the sequence of their PCs.
std::vector<uint32_t> trace(Rig& t, unsigned n) {
  std::vector<uint32_t> pcs;
  for (unsigned k = 0; k < n; ++k) pcs.push_back(t.step().pc);
  return pcs;
}

}  // namespace

TEST_CASE(loop_simple_count3) {
  Rig t;
  t.ops({lpsetupi(0, 3, 12),  // start 4, end 12
         rv::addi(1, 1, 1), rv::addi(2, 2, 2), rv::addi(3, 0, 7)});
  const od_ref::Retire& s = t.step();
  CHECK_EQ(s.next_pc, 4u);
  CHECK_EQ(t.m.csr(0x802), 4u);
  CHECK_EQ(t.m.csr(0x803), 12u);
  CHECK_EQ(t.m.csr(LP0CNT), 3u);
  const std::vector<uint32_t> exp = {4, 8, 4, 8, 4, 8, 12};
  CHECK(trace(t, 7) == exp);
  CHECK_EQ(t.m.gpr(1), 3u);
  CHECK_EQ(t.m.gpr(2), 6u);
  CHECK_EQ(t.m.gpr(3), 7u);
  CHECK_EQ(t.m.csr(LP0CNT), 0u);
  CHECK_EQ(t.m.csr(0xB02), 8u);  // instret
}

TEST_CASE(loop_back_edge_next_pc_and_count) {
  Rig t;
  t.ops({lpsetupi(1, 2, 8), rv::addi(1, 1, 1), rv::NOP});
  t.step();
  const od_ref::Retire& r1 = t.step();
  CHECK_EQ(r1.next_pc, 4u);
  CHECK_EQ(t.m.csr(LP1CNT), 1u);
  const od_ref::Retire& r2 = t.step();
  CHECK_EQ(r2.next_pc, 8u);
  CHECK_EQ(t.m.csr(LP1CNT), 0u);
}

TEST_CASE(loop_count_zero_skips) {
  Rig t;
  t.m.set_gpr(4, 0);
  t.ops({lpsetup(0, 4, 12), rv::addi(1, 1, 1), rv::addi(2, 2, 1), rv::addi(3, 0, 5)});
  const od_ref::Retire& r = t.step();
  CHECK(!r.trap);
  CHECK_EQ(r.next_pc, 12u);
  CHECK_EQ(t.step().pc, 12u);
  CHECK_EQ(t.m.gpr(1), 0u);
  CHECK_EQ(t.m.gpr(3), 5u);
  // the immediate form with count 0 as well
  Rig u;
  u.ops({lpsetupi(1, 0, 8), rv::addi(1, 1, 1), rv::addi(3, 0, 5)});
  CHECK_EQ(u.step().next_pc, 8u);
}

TEST_CASE(loop_count_one_and_register_count) {
  Rig t;
  t.m.set_gpr(4, 1);
  t.ops({lpsetup(0, 4, 8), rv::addi(1, 1, 1), rv::addi(3, 0, 5)});
  const std::vector<uint32_t> exp = {0, 4, 8};
  CHECK(trace(t, 3) == exp);
  // large count from a register, one-instruction body
  Rig u;
  u.m.set_gpr(4, 1000);
  u.ops({lpsetup(0, 4, 8), rv::addi(1, 1, 3), rv::addi(3, 0, 5)});
  u.run(1002);
  CHECK_EQ(u.m.gpr(1), 3000u);
  CHECK_EQ(u.m.gpr(3), 5u);
  CHECK_EQ(u.m.pc(), 12u);
}

TEST_CASE(loop_nested) {
  Rig t;
  t.ops({lpsetupi(1, 2, 24),  // 0: outer, start 4, end 24
         lpsetupi(0, 3, 12),  // 4: inner, start 8, end 16
         rv::addi(1, 1, 1),   // 8
         rv::addi(2, 2, 1),   // 12: end of inner body
         rv::addi(3, 3, 1),   // 16
         rv::addi(4, 4, 1),   // 20: end of outer body
         rv::addi(5, 0, 1)}); // 24
  const std::vector<uint32_t> exp = {0, 4, 8, 12, 8, 12, 8, 12, 16, 20,
                                     4, 8, 12, 8, 12, 8, 12, 16, 20, 24};
  CHECK(trace(t, 20) == exp);
  CHECK_EQ(t.m.gpr(1), 6u);
  CHECK_EQ(t.m.gpr(3), 2u);
  CHECK_EQ(t.m.gpr(4), 2u);
  CHECK_EQ(t.m.gpr(5), 1u);
}

TEST_CASE(loop_shared_end_address) {
  Rig t;
  t.ops({lpsetupi(1, 2, 16),  // 0: loop 1, start 4, end 16
         lpsetupi(0, 3, 12),  // 4: loop 0, start 8, end 16
         rv::addi(1, 1, 1),   // 8
         rv::addi(2, 2, 1),   // 12: last of both bodies
         rv::addi(5, 0, 1)}); // 16
  // loop 0 falls through at its last pass and loop 1 takes its back edge in the same commit
  const std::vector<uint32_t> exp = {0, 4, 8, 12, 8, 12, 8, 12, 4, 8, 12, 8, 12, 8, 12, 16};
  CHECK(trace(t, 16) == exp);
  CHECK_EQ(t.m.gpr(1), 6u);
  CHECK_EQ(t.m.csr(LP0CNT), 0u);
  CHECK_EQ(t.m.csr(LP1CNT), 0u);
}

TEST_CASE(loop_loop0_checked_first) {
  // Loop 0 and loop 1 end at the same address and both are active; loop 0's back edge wins
  // and loop 1 keeps its count.
  Rig t;
  t.m.set_csr(0x805, 4);   // lp1start
  t.m.set_csr(0x806, 8);   // lp1end
  t.m.set_csr(0x807, 5);   // lp1cnt
  t.ops({lpsetupi(0, 2, 8), rv::addi(1, 1, 1), rv::NOP});
  // passes: loop 0 2 -> 1 back; loop 0 falls and loop 1 5 -> 4 back; loop 1 4 -> 1 back
  // three times; loop 1 falls
  const std::vector<uint32_t> exp = {0, 4, 4, 4, 4, 4, 4, 8};
  CHECK(trace(t, 8) == exp);
  CHECK_EQ(t.m.gpr(1), 6u);
}

TEST_CASE(loop_taken_branch_last_keeps_count) {
  Rig t;
  t.ops({lpsetupi(0, 3, 12),      // start 4, end 12
         rv::addi(1, 1, 1),       // 4
         rv::b(8, 0, 0, 0),       // 8: beq x0, x0, +8 -> 16 (taken, last of body)
         rv::addi(9, 0, 9),       // 12
         rv::addi(3, 0, 3)});     // 16
  const std::vector<uint32_t> exp = {0, 4, 8, 16};
  CHECK(trace(t, 4) == exp);
  CHECK_EQ(t.m.csr(LP0CNT), 3u);
  // a not-taken branch as the last instruction loops normally
  Rig u;
  u.ops({lpsetupi(0, 2, 12), rv::addi(1, 1, 1), rv::b(8, 0, 0, 1), rv::addi(3, 0, 3)});
  const std::vector<uint32_t> exp2 = {0, 4, 8, 4, 8, 12};
  CHECK(trace(u, 6) == exp2);
  // a taken BRF as the last instruction also leaves the count
  Rig w;
  w.ops({lpsetupi(0, 2, 12), rv::addi(1, 1, 1), brf(0, 8, 0), rv::addi(9, 0, 9),
         rv::addi(3, 0, 3)});
  w.run(3);
  CHECK_EQ(w.m.pc(), 16u);
  CHECK_EQ(w.m.csr(LP0CNT), 2u);
}

TEST_CASE(loop_count_zero_skip_is_a_transfer) {
  // An LPSETUP with count 0 as the last instruction of an outer body redirects to its own end:
  // a taken transfer, so the outer count is left unchanged.
  Rig t;
  t.ops({lpsetupi(1, 2, 12),  // 0: loop 1, start 4, end 12
         rv::addi(1, 1, 1),   // 4
         lpsetupi(0, 0, 16),  // 8: last of loop 1's body; count 0 -> next 24
         rv::NOP, rv::NOP, rv::NOP,
         rv::addi(3, 0, 1)}); // 24
  const std::vector<uint32_t> exp = {0, 4, 8, 24};
  CHECK(trace(t, 4) == exp);
  CHECK_EQ(t.m.csr(LP1CNT), 2u);
  // with a nonzero count the same instruction is no transfer: loop 1 takes its back edge
  Rig u;
  u.ops({lpsetupi(1, 2, 12), rv::addi(1, 1, 1), lpsetupi(0, 1, 16), rv::NOP});
  const std::vector<uint32_t> exp2 = {0, 4, 8, 4, 8, 12};
  CHECK(trace(u, 6) == exp2);
}

TEST_CASE(loop_predicated_off_last_counts) {
  Rig t;
  t.ops({lpsetupi(0, 2, 12), rv::addi(1, 1, 1), simd(0, 0, 3, 1, 1, PS(4)),  // f4 = 0: off
         rv::addi(5, 0, 1)});
  t.step();
  t.step();
  const od_ref::Retire& r = t.step();
  CHECK(r.pred_off);
  CHECK_EQ(r.next_pc, 4u);
  t.run(2);
  CHECK_EQ(t.m.pc(), 12u);
  CHECK_EQ(t.m.gpr(1), 2u);
  CHECK_EQ(t.m.gpr(3), 0u);
}

TEST_CASE(loop_rvc_last_instruction) {
  Rig t;
  t.op(lpsetupi(0, 2, 10));  // start 4, end 10
  t.op(rv::addi(1, 1, 1));   // 4
  t.c(0x0285);               // 8: c.addi x5, 1 (ends at 10)
  t.c(0x0001);               // 10: c.nop
  const std::vector<uint32_t> exp = {0, 4, 8, 4, 8, 10};
  CHECK(trace(t, 6) == exp);
  CHECK_EQ(t.m.gpr(5), 2u);
}

TEST_CASE(loop_trapping_last_keeps_count) {
  Rig t;
  t.m.set_csr(0x305, 0x40);
  t.ops({lpsetupi(0, 3, 8), rv::ECALL});
  t.step();
  const od_ref::Retire& r = t.step();
  CHECK(r.trap);
  CHECK_EQ(r.trap_cause, 11);
  CHECK_EQ(r.next_pc, 0x40u);
  CHECK_EQ(t.m.csr(LP0CNT), 3u);
  CHECK_EQ(t.m.csr(0x341), 4u);  // mepc
}

TEST_CASE(loop_setup_illegal_and_predicated) {
  const uint32_t bad[] = {lpsetupi(0, 3, 4), lpsetupi(0, 3, 2), lpsetupi(1, 3, 0),
                          lpsetup(0, 1, 4), lpsetup(0, 1, 0),
                          lpsetupi(0, 3, 12, PD(DZ)),  // dynamic predicate not allowed
                          lpsetup(0, 1, 12, PD(DP, true))};
  for (uint32_t b : bad) {
    Rig t;
    t.op(b);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, b);
    CHECK_EQ(t.m.csr(0x803), 0u);
  }
  // predicated off: no loop register written and no skip even with count 0
  Rig t;
  t.ops({lpsetupi(0, 0, 12, PS(1)), rv::NOP});
  const od_ref::Retire& r = t.step();
  CHECK(r.pred_off);
  CHECK_EQ(r.next_pc, 4u);
  CHECK_EQ(t.m.csr(0x803), 0u);
  // LPSETUPI: largest body offset 126, count 1023
  Rig u;
  u.op(lpsetupi(1, 1023, 126));
  u.step();
  CHECK_EQ(u.m.csr(0x806), 126u);
  CHECK_EQ(u.m.csr(LP1CNT), 1023u);
  // LPSETUP: offset 4094
  Rig w;
  w.m.set_gpr(2, 7);
  w.op(lpsetup(0, 2, 4094));
  w.step();
  CHECK_EQ(w.m.csr(0x803), 4094u);
  CHECK_EQ(w.m.csr(LP0CNT), 7u);
}

TEST_CASE(loop_csr_programmed) {
  Rig t;
  t.m.set_gpr(1, 13);  // odd: bit 0 reads 0
  t.m.set_gpr(2, 21);
  t.m.set_gpr(3, 2);
  t.ops({rv::csrw(0x802, 1), rv::csrw(0x803, 2), rv::csrw(0x804, 3),
         rv::addi(5, 5, 1),   // 12: body [12, 20)
         rv::addi(6, 6, 1),   // 16: last of the body
         rv::addi(7, 0, 1)}); // 20
  const od_ref::Retire& r = t.step();
  CHECK(r.csr_we);
  CHECK_EQ(r.csr_addr, 0x802);
  CHECK_EQ(r.csr_wdata, 12u);
  t.run(2);
  CHECK_EQ(t.m.csr(0x803), 20u);
  const std::vector<uint32_t> exp = {12, 16, 12, 16, 20};
  CHECK(trace(t, 5) == exp);
  CHECK_EQ(t.m.gpr(6), 2u);
}

// ---------------------------------------------------------------------------------------------
// Predicates
// ---------------------------------------------------------------------------------------------
TEST_CASE(pred_static_flags) {
  for (unsigned f = 0; f < 8; ++f) {
    Rig t;
    t.m.set_csr(0x800, 1u << f);
    t.m.set_gpr(1, 0x00010001u);
    t.ops({simd(0, 0, 3, 1, 1, PS(f)), simd(0, 0, 4, 1, 1, PS(f, true)),
           simd(0, 0, 5, 1, 1, PS((f + 1) % 8)), simd(0, 0, 6, 1, 1, PS((f + 1) % 8, true))});
    CHECK(!t.step().pred_off);
    const od_ref::Retire& r = t.step();
    CHECK(r.pred_off);
    CHECK(!r.gpr_we);
    CHECK(!r.trap);
    CHECK_EQ(r.next_pc, 8u);
    CHECK(t.step().pred_off);
    CHECK(!t.step().pred_off);
    CHECK_EQ(t.m.gpr(3), 0x00020002u);
    CHECK_EQ(t.m.gpr(4), 0u);
    CHECK_EQ(t.m.gpr(5), 0u);
    CHECK_EQ(t.m.gpr(6), 0x00020002u);
    CHECK_EQ(t.m.csr(0xB02), 4u);  // predicated-off instructions count as retired
  }
}

TEST_CASE(pred_dynamic_gpr) {
  struct D {
    uint32_t val;  // current value of the predicate register x3
    bool sat;      // its V flag
    unsigned cond;
    bool expect;   // condition true
  };
  const D ds[] = {
      {0, false, DZ, true},           {5, false, DZ, false},
      {0x80000000u, false, DS, true}, {0x7FFFFFFFu, false, DS, false},
      {5, true, DV, true},            {5, false, DV, false},
      {5, false, DP, true},           {0, false, DP, false},
      {0xFFFFFFFFu, false, DP, false},
  };
  for (const D& d : ds) {
    for (unsigned inv = 0; inv < 2; ++inv) {
      Rig t;
      t.m.set_gpr(3, d.val);
      t.m.set_csr(0x801, d.sat ? (1u << 3) : 0u);
      t.m.set_gpr(1, 0x00010001u);
      t.op(simd(0, 0, 3, 1, 1, PD(d.cond, inv != 0)));
      const od_ref::Retire& r = t.step();
      const bool run = d.expect != (inv != 0);
      CHECK_EQ(r.pred_off, !run);
      CHECK_EQ(t.m.gpr(3), run ? 0x00020002u : d.val);
      CHECK_EQ((t.m.csr(0x801) >> 3) & 1u, run ? 0u : (d.sat ? 1u : 0u));
    }
  }
  // x0 as predicate register: zero, never saturated
  Rig t;
  t.op(simd(0, 0, 0, 1, 1, PD(DZ)));
  CHECK(!t.step().pred_off);
}

TEST_CASE(pred_dynamic_not_allowed) {
  const uint32_t bad[] = {cmp(0, 0, 1, 2, PD(DZ)), flog(0, 1, 0, 1, PD(DS)),
                          cmp(0, 8, 1, 2, PD(DV, true)), arst(SW, 1, 0, POSTI, 1, PD(DP))};
  for (uint32_t b : bad) {
    Rig t;
    t.op(b);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, b);
    CHECK_EQ(t.m.csr(0xB02), 0u);  // trapping instructions do not count
  }
}

TEST_CASE(cmp_all_ops) {
  struct C {
    unsigned op4;
    uint32_t a;
    uint32_t b;  // register value, or the 5-bit immediate field for op4 >= 8
    bool r;
  };
  const C cs[] = {
      {0, 5, 5, true},     {0, 5, 6, false},   {1, 5, 6, true},    {1, 5, 5, false},
      {2, 0xFFFFFFFFu, 1, true}, {2, 1, 0xFFFFFFFFu, false},
      {3, 1, 0xFFFFFFFFu, true}, {3, 0xFFFFFFFFu, 1, false}, {3, 4, 4, true},
      {4, 1, 0xFFFFFFFFu, true}, {4, 0xFFFFFFFFu, 1, false},
      {5, 0xFFFFFFFFu, 1, true}, {5, 1, 0xFFFFFFFFu, false},
      {8, 0xFFFFFFF0u, 0x10, true},   // imm -16
      {8, 16, 0x10, false},
      {9, 3, 3, false},    {9, 3, 4, true},
      {10, 0xFFFFFFFEu, 0x1F, true},  // -2 < -1
      {10, 0, 0x1F, false},
      {11, 15, 0x0F, true}, {11, 14, 0x0F, false},
      {12, 0x7FFFFFFFu, 0x1F, true},  // unsigned compare with sext(-1) = 0xFFFFFFFF
      {12, 0xFFFFFFFFu, 0x1F, false},
      {13, 0xFFFFFFFFu, 0x1F, true},  {13, 3, 0x04, false},
  };
  for (const C& c : cs) {
    Rig t;
    t.m.set_csr(0x800, 0xFF);
    t.m.set_gpr(1, c.a);
    t.m.set_gpr(2, c.b);
    const unsigned rs2 = (c.op4 & 8u) ? c.b : 2u;
    t.op(cmp(6, c.op4, 1, rs2));
    const od_ref::Retire& r = t.step();
    CHECK(r.sflag_we);
    const uint8_t exp = static_cast<uint8_t>(c.r ? 0xFF : 0xBF);
    CHECK_EQ(r.sflag_wdata, exp);
    CHECK_EQ(t.m.csr(0x800) & 0xFFu, exp);
    CHECK(!r.gpr_we);
  }
  const uint32_t bad[] = {cmp(0, 6, 1, 2), cmp(0, 7, 1, 2), cmp(0, 14, 1, 2), cmp(0, 15, 1, 2)};
  for (uint32_t b : bad) {
    Rig t;
    t.op(b);
    CHECK(t.step().trap);
  }
}

TEST_CASE(flag_logic_all_ops) {
  // f1 = 1, f2 = 0; each op writes f7
  const bool exp11[] = {false, true, true, true, true, true, false, true};  // fs1=f1, fs2=f2
  for (unsigned op = 0; op < 8; ++op) {
    Rig t;
    t.m.set_csr(0x800, 0x02);
    t.op(flog(7, op, 1, 2));
    const od_ref::Retire& r = t.step();
    CHECK(r.sflag_we);
    CHECK_EQ(r.sflag_wdata, exp11[op] ? 0x82u : 0x02u);
  }
  // fs1 = f2 (0), fs2 = f1 (1)
  const bool exp01[] = {false, true, true, false, false, true, false, false};
  for (unsigned op = 0; op < 8; ++op) {
    Rig t;
    t.m.set_csr(0x800, 0x82);
    t.op(flog(7, op, 2, 1));
    CHECK_EQ(t.step().sflag_wdata, exp01[op] ? 0x82u : 0x02u);
  }
  const uint32_t bad[] = {flog(0, 0, 1, 2) | (1u << 26), flog(0, 0, 1, 2) | (1u << 18),
                          flog(0, 0, 1, 2) | (1u << 23), flog(0, 0, 1, 2) | (1u << 24)};
  for (uint32_t b : bad) {
    Rig t;
    t.op(b);
    CHECK(t.step().trap);
  }
}

TEST_CASE(brf_branches) {
  Rig t;
  t.m.set_csr(0x800, 0x08);  // f3 = 1
  t.m.set_gpr(5, 0);
  t.ops({brf(0, 12, PS(3)),         // 0: taken -> 12
         rv::NOP, rv::NOP,
         brf(0, 8, PS(3, true)),    // 12: not taken -> 16
         brf(5, -16, PD(DZ)),       // 16: x5 == 0: taken -> 0
         });
  const od_ref::Retire& r = t.step();
  CHECK_EQ(r.next_pc, 12u);
  CHECK(!r.pred_off);
  CHECK(!r.gpr_we);
  const od_ref::Retire& r2 = t.step();
  CHECK_EQ(r2.next_pc, 16u);
  CHECK(!r2.pred_off);  // BRF is never reported predicated off
  CHECK_EQ(t.step().next_pc, 0u);
  // unconditional with "always", largest offsets
  Rig u;
  u.op(brf(0, 4094, 0));
  CHECK_EQ(u.step().next_pc, 4094u);
  Rig w;
  w.m.set_csr(0x305, 0);
  w.put32(0x1000, brf(0, -4096, 0));
  w.ops({rv::jal(0, 0x1000)});
  w.step();
  CHECK_EQ(w.step().next_pc, 0u);
  // reserved predicate is illegal
  Rig x;
  x.op(brf(0, 8, PD(0, true)));
  CHECK(x.step().trap);
}

// Extension-state entries of a loop setup: [0] start (pc + 4), [1] end, [2] count, by CSR
// number, also for count zero (doc/interfaces.rst, Retire interface).
TEST_CASE(loop_setup_xs_record) {
  Rig t;
  t.m.set_gpr(4, 0);
  t.ops({rv::NOP, lpsetupi(0, 3, 12), rv::addi(1, 1, 1), rv::addi(2, 2, 2), rv::NOP});
  t.step();
  const od_ref::Retire& s = t.step();
  CHECK_EQ(s.xs_we, 7);
  CHECK_EQ(s.xs_idx[0], 0x802);
  CHECK_EQ(s.xs_idx[1], 0x803);
  CHECK_EQ(s.xs_idx[2], 0x804);
  CHECK_EQ(s.xs_wdata[0], 8u);
  CHECK_EQ(s.xs_wdata[1], 16u);
  CHECK_EQ(s.xs_wdata[2], 3u);
  const od_ref::Retire& b = t.step();  // body instructions write no loop register
  CHECK_EQ(b.xs_we, 0);
  Rig u;
  u.m.set_gpr(4, 0);
  u.ops({lpsetup(1, 4, 12), rv::NOP, rv::NOP, rv::NOP});
  const od_ref::Retire& z = u.step();
  CHECK_EQ(z.xs_we, 7);
  CHECK_EQ(z.xs_idx[0], 0x805);
  CHECK_EQ(z.xs_idx[1], 0x806);
  CHECK_EQ(z.xs_idx[2], 0x807);
  CHECK_EQ(z.xs_wdata[0], 4u);
  CHECK_EQ(z.xs_wdata[1], 12u);
  CHECK_EQ(z.xs_wdata[2], 0u);
  CHECK_EQ(z.next_pc, 12u);
}
