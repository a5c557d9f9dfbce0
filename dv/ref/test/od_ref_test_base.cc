// Base ISA tests: RV32IM results, loads and stores with their retire records, RVC forms
// (encodings from the GNU assembler), illegal encodings, traps and privilege, CSRs and
// counters, the F option, fetch faults.
#include "od_ref_test.h"

using namespace odt;

TEST_CASE(base_alu_and_m) {
  struct A {
    uint32_t insn;
    uint32_t a;
    uint32_t b;
    uint32_t r;
  };
  const A as[] = {
      {rv::r(0x20, 2, 1, 0, 3, 0x33), 5, 7, 0xFFFFFFFEu},              // SUB
      {rv::r(0x20, 2, 1, 5, 3, 0x33), 0x80000000u, 35, 0xF0000000u},   // SRA by 3
      {rv::r(0, 2, 1, 5, 3, 0x33), 0x80000000u, 3, 0x10000000u},       // SRL
      {rv::r(0, 2, 1, 1, 3, 0x33), 1, 33, 2},                          // SLL by 1
      {rv::r(0, 2, 1, 2, 3, 0x33), 0xFFFFFFFFu, 0, 1},                 // SLT
      {rv::r(0, 2, 1, 3, 3, 0x33), 0xFFFFFFFFu, 0, 0},                 // SLTU
      {rv::i(-1, 1, 3, 3, 0x13), 5, 0, 1},                             // SLTIU 5 < max
      {rv::i(0x405, 1, 5, 3, 0x13), 0x80000000u, 0, 0xFC000000u},      // SRAI 5
      {rv::r(1, 2, 1, 0, 3, 0x33), 0x12345678u, 0x10, 0x23456780u},    // MUL
      {rv::r(1, 2, 1, 1, 3, 0x33), 0x80000000u, 0x80000000u, 0x40000000u},  // MULH
      {rv::r(1, 2, 1, 2, 3, 0x33), 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu},  // MULHSU
      {rv::r(1, 2, 1, 3, 3, 0x33), 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFEu},  // MULHU
      {rv::r(1, 2, 1, 4, 3, 0x33), static_cast<uint32_t>(-7), 2, static_cast<uint32_t>(-3)},
      {rv::r(1, 2, 1, 4, 3, 0x33), 7, 0, 0xFFFFFFFFu},                 // DIV by 0
      {rv::r(1, 2, 1, 4, 3, 0x33), 0x80000000u, 0xFFFFFFFFu, 0x80000000u},  // overflow
      {rv::r(1, 2, 1, 5, 3, 0x33), 0xFFFFFFFFu, 2, 0x7FFFFFFFu},       // DIVU
      {rv::r(1, 2, 1, 5, 3, 0x33), 5, 0, 0xFFFFFFFFu},
      {rv::r(1, 2, 1, 6, 3, 0x33), static_cast<uint32_t>(-7), 2, 0xFFFFFFFFu},  // REM
      {rv::r(1, 2, 1, 6, 3, 0x33), 7, 0, 7},
      {rv::r(1, 2, 1, 6, 3, 0x33), 0x80000000u, 0xFFFFFFFFu, 0},
      {rv::r(1, 2, 1, 7, 3, 0x33), 7, 0, 7},                           // REMU
      {rv::r(1, 2, 1, 7, 3, 0x33), 0xFFFFFFFFu, 10, 5},
  };
  for (const A& x : as) {
    const Res r = run_alu(x.insn, x.a, x.b);
    CHECK_EQ(r.v, x.r);
  }
  Rig t;
  t.m.set_gpr(1, 0);
  t.ops({rv::lui(5, 0xFEDCB), (0x12345u << 12) | (6u << 7) | 0x17u});  // AUIPC x6
  t.run(2);
  CHECK_EQ(t.m.gpr(5), 0xFEDCB000u);
  CHECK_EQ(t.m.gpr(6), 0x12345004u);  // AUIPC at pc 4
}

TEST_CASE(base_loads_stores) {
  Rig t;
  const uint32_t D = 0x00030000u;  // Y DTCM
  t.put32(D + 8, 0x8899AABBu);
  t.m.set_gpr(1, D);
  t.m.set_gpr(2, 0x12345678u);
  t.ops({rv::i(9, 1, 0, 3, 0x03),   // LB  x3, 9(x1)   = 0xAA
         rv::i(10, 1, 4, 4, 0x03),  // LBU x4, 10(x1)  = 0x99
         rv::i(10, 1, 1, 5, 0x03),  // LH  x5, 10(x1)  = 0x8899
         rv::i(8, 1, 5, 6, 0x03),   // LHU x6, 8(x1)   = 0xAABB
         rv::lw(7, 1, 8),
         rv::s(13, 2, 1, 0, 0x23),  // SB at 13
         rv::s(14, 2, 1, 1, 0x23),  // SH at 14
         rv::sw(2, 1, 16)});
  const od_ref::Retire& r = t.step();
  CHECK_EQ(r.mem[0].kind, od_ref::MEMK_LOAD);
  CHECK_EQ(r.mem[0].addr, D + 9);
  CHECK_EQ(r.mem[0].size, 0);
  CHECK_EQ(r.mem[0].rdata, 0xFFFFFFAAu);
  CHECK_EQ(r.mem[1].kind, od_ref::MEMK_NONE);
  t.run(4);
  CHECK_EQ(t.m.gpr(3), 0xFFFFFFAAu);
  CHECK_EQ(t.m.gpr(4), 0x99u);
  CHECK_EQ(t.m.gpr(5), 0xFFFF8899u);
  CHECK_EQ(t.m.gpr(6), 0xAABBu);
  CHECK_EQ(t.m.gpr(7), 0x8899AABBu);
  const od_ref::Retire& s = t.step();
  CHECK_EQ(s.mem[0].kind, od_ref::MEMK_STORE);
  CHECK_EQ(s.mem[0].wdata, 0x78u);
  CHECK_EQ(s.mem[0].size, 0);
  CHECK(!s.gpr_we);
  const od_ref::Retire& h = t.step();
  CHECK_EQ(h.mem[0].wdata, 0x5678u);
  CHECK_EQ(h.mem[0].size, 1);
  t.step();
  CHECK_EQ(t.get32(D + 12), 0x56787800u);
  CHECK_EQ(t.get32(D + 16), 0x12345678u);
}

TEST_CASE(base_jumps_branches) {
  Rig t;
  t.m.set_gpr(1, 0x21);
  t.ops({rv::jal(5, 8),               // 0 -> 8, x5 = 4
         rv::NOP,
         rv::jalr(6, 1, 3),           // 8: (0x21 + 3) & ~1 = 0x24, x6 = 12
         });
  t.put32(0x24, rv::b(-0x24, 0, 0, 0));  // beq x0, x0, -0x24 -> 0
  const od_ref::Retire& j = t.step();
  CHECK_EQ(j.next_pc, 8u);
  CHECK_EQ(j.gpr_wdata, 4u);
  const od_ref::Retire& k = t.step();
  CHECK_EQ(k.next_pc, 0x24u);
  CHECK_EQ(t.m.gpr(6), 12u);
  CHECK_EQ(t.step().next_pc, 0u);
  // JALR with rd = rs1 uses the old value
  Rig u;
  u.m.set_gpr(1, 0x40);
  u.op(rv::jalr(1, 1, 0));
  CHECK_EQ(u.step().next_pc, 0x40u);
  CHECK_EQ(u.m.gpr(1), 4u);
}

TEST_CASE(base_rvc_forms) {
  Rig t;
  t.m.set_gpr(2, 0x00020100u);  // sp in X DTCM
  t.m.set_gpr(10, 0x00020200u);
  t.put32(0x00020208u, 0xCAFEBABEu);
  t.put32(0x00020114u, 0x0BADF00Du);
  const uint16_t cs[] = {
      0x52F5,  // c.li x5, -3
      0x029D,  // c.addi x5, 7        -> 4
      0x637D,  // c.lui x6, 0x1f      -> 0x1f000
      0x7139,  // c.addi16sp sp, -64  -> 0x200C0
      0x0800,  // c.addi4spn x8, sp, 16 -> 0x200D0
      0x4504,  // c.lw x9, 8(x10)
      0xC544,  // c.sw x9, 12(x10)
      0x45D2,  // c.lwsp x11, 20(sp)  (0x200D4: 0)
      0x8616,  // c.mv x12, x5        -> 4
      0x9616,  // c.add x12, x5       -> 8
      0x8C05,  // c.sub x8, x9
      0x0612,  // c.slli x12, 4       -> 0x80
      0x0001,  // c.nop
  };
  for (uint16_t c : cs) t.c(c);
  const od_ref::Retire& r = t.step();
  CHECK(r.rvc);
  CHECK_EQ(r.raw, 0x52F5u);
  CHECK_EQ(r.next_pc, 2u);
  CHECK_EQ(t.m.gpr(5), 0xFFFFFFFDu);
  t.step();
  CHECK_EQ(t.m.gpr(5), 4u);
  t.step();
  CHECK_EQ(t.m.gpr(6), 0x1F000u);
  t.step();
  CHECK_EQ(t.m.gpr(2), 0x000200C0u);
  t.step();
  CHECK_EQ(t.m.gpr(8), 0x000200D0u);
  const od_ref::Retire& l = t.step();
  CHECK_EQ(l.mem[0].addr, 0x00020208u);
  CHECK_EQ(t.m.gpr(9), 0xCAFEBABEu);
  t.step();
  CHECK_EQ(t.get32(0x0002020Cu), 0xCAFEBABEu);
  t.step();
  CHECK_EQ(t.m.gpr(11), 0u);
  t.run(2);
  CHECK_EQ(t.m.gpr(12), 8u);
  t.step();
  CHECK_EQ(t.m.gpr(8), 0x000200D0u - 0xCAFEBABEu);
  t.step();
  CHECK_EQ(t.m.gpr(12), 0x80u);
  CHECK_EQ(t.step().next_pc, 26u);
  // logic and shifts
  struct L {
    uint16_t c;
    uint32_t x8;
    uint32_t x9;
    uint32_t r;
  };
  const L ls[] = {{0x8C25, 0xF0F0u, 0x0FF0u, 0xFF00u},         // c.xor
                  {0x8C45, 0xF000u, 0x000Fu, 0xF00Fu},         // c.or
                  {0x8C65, 0xF0F0u, 0x0FF0u, 0x00F0u},         // c.and
                  {0x800D, 0x80000000u, 0, 0x10000000u},       // c.srli 3
                  {0x840D, 0x80000000u, 0, 0xF0000000u},       // c.srai 3
                  {0x9879, 0xFFFFFFFFu, 0, 0xFFFFFFFEu}};      // c.andi -2
  for (const L& x : ls) {
    Rig u;
    u.m.set_gpr(8, x.x8);
    u.m.set_gpr(9, x.x9);
    u.c(x.c);
    u.step();
    CHECK_EQ(u.m.gpr(8), x.r);
  }
}

TEST_CASE(base_rvc_control) {
  Rig t;
  t.m.set_gpr(8, 0);
  t.m.set_gpr(12, 0x31);
  t.c(0x2801);  // 0: c.jal +16 -> 16, x1 = 2
  t.put16(16, 0xE411);  // c.bnez x8, +12 (not taken) -> 18
  t.put16(18, 0xDC65);  // c.beqz x8, -8 (taken) -> 10
  t.put16(10, 0x9602);  // c.jalr x12 -> 0x30, x1 = 12
  t.put16(0x30, 0x8082);  // c.jr x1 -> 12
  t.put16(12, 0xA801);  // c.j +16 -> 28
  t.put16(28, 0x9002);  // c.ebreak
  const od_ref::Retire& j = t.step();
  CHECK_EQ(j.next_pc, 16u);
  CHECK_EQ(j.gpr_wdata, 2u);
  CHECK_EQ(t.step().next_pc, 18u);
  CHECK_EQ(t.step().next_pc, 10u);
  const od_ref::Retire& jr = t.step();
  CHECK_EQ(jr.next_pc, 0x30u);
  CHECK_EQ(t.m.gpr(1), 12u);
  CHECK_EQ(t.step().next_pc, 12u);
  CHECK_EQ(t.step().next_pc, 28u);
  t.m.set_csr(0x305, 0x200);
  const od_ref::Retire& e = t.step();
  CHECK(e.trap);
  CHECK(e.rvc);
  CHECK_EQ(e.raw, 0x9002u);
  CHECK_EQ(e.trap_cause, 3);
  CHECK_EQ(e.trap_tval, 28u);
  CHECK_EQ(e.next_pc, 0x200u);
  CHECK_EQ(t.m.csr(0x341), 28u);
  CHECK_EQ(t.m.csr(0xB02), 6u);  // EBREAK does not retire
}

TEST_CASE(base_rvc_illegal) {
  const uint16_t bad[] = {
      0x0000,  // all zero
      0x4002,  // c.lwsp x0 (reserved)
      0x8002,  // c.jr x0 (reserved)
      0x6101,  // c.addi16sp 0 (reserved)
      0x6281,  // c.lui x5, 0 (reserved)
      0x9005,  // c.srli shamt[5] = 1 (RV32)
      0x1602,  // c.slli shamt[5] = 1 (RV32)
      0x9C01,  // c.subw (RV64)
      0x8000,  // quadrant 0 funct3 100 reserved
      0x2480,  // c.fld (no D)
      0x60C0,  // c.flw without the FPU
      0xE480,  // c.fsw without the FPU
      0x61B2,  // c.flwsp without the FPU
      0xE80E,  // c.fswsp without the FPU
  };
  for (uint16_t c : bad) {
    Rig t;
    t.m.set_csr(0x305, 0x100);
    t.c(c);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK(r.rvc);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, c);  // zero-extended 16 instruction bits
    CHECK_EQ(t.m.csr(0x343), c);
    CHECK_EQ(r.next_pc, 0x100u);
  }
}

TEST_CASE(base_fpu_option) {
  od_ref::Config c = npu_cfg();
  c.has_fpu = true;
  Rig t(c);
  t.m.set_gpr(9, 0x00020000u);
  t.m.set_gpr(2, 0x00020100u);
  t.put32(0x00020004u, 0x3F800000u);
  t.c(0x60C0);  // c.flw f8, 4(x9)
  t.c(0xE480);  // c.fsw f8, 8(x9)
  t.c(0xE80E);  // c.fswsp f3, 16(sp)
  t.op(rv::i(0x004, 2, 2, 5, 0x07));  // flw f5, 4(x2)
  t.op(rv::csrr(3, 0x003));           // fcsr exists
  const od_ref::Retire& l = t.step();
  CHECK(l.fpr_we);
  CHECK_EQ(l.fpr_waddr, 8);
  CHECK_EQ(l.fpr_wdata, 0x3F800000u);
  CHECK(!l.gpr_we);
  t.step();
  CHECK_EQ(t.get32(0x00020008u), 0x3F800000u);
  t.step();
  t.step();
  CHECK(!t.step().trap);
  CHECK((t.m.csr(0x301) & (1u << 5)) != 0);
  // without the FPU: misa.F clear, fcsr and FLW illegal
  Rig u;
  CHECK_EQ(u.m.csr(0x301) & (1u << 5), 0u);
  u.op(rv::csrr(3, 0x003));
  CHECK(u.step().trap);
  Rig w;
  w.op(rv::i(0, 0, 2, 5, 0x07));
  CHECK(w.step().trap);
}

TEST_CASE(base_illegal_encodings) {
  const uint32_t bad[] = {
      rv::r(0x20, 2, 1, 1, 3, 0x13),  // SLLI with funct7 != 0
      rv::r(0x01, 2, 1, 5, 3, 0x13),  // SRLI shamt[5]
      rv::r(0x10, 2, 1, 0, 3, 0x33),  // OP funct7 0x10
      rv::r(0x20, 2, 1, 1, 3, 0x33),  // SLL with 0x20
      rv::i(0, 1, 3, 3, 0x03),        // LD
      rv::i(0, 1, 6, 3, 0x03),        // LWU
      rv::s(0, 2, 1, 3, 0x23),        // SD
      rv::b(8, 2, 1, 2),              // branch funct3 010
      rv::i(0, 1, 1, 3, 0x67),        // JALR funct3 001
      0x10200073u,                    // SRET
      0x00200073u,                    // URET
      0x12000073u,                    // SFENCE.VMA
      0x00004073u,                    // SYSTEM funct3 100
      0x00000173u,                    // ECALL with rd != 0
      0x0000200Fu,                    // MISC-MEM funct3 010
      0x00000053u,                    // OP-FP (no F arithmetic)
      0x0000001Fu,                    // 48-bit-class opcode
      0xFFFFFFFFu,
      0x00000057u,                    // OP-V
      0x0000002Fu,                    // AMO
  };
  for (uint32_t b : bad) {
    Rig t;
    t.m.set_csr(0x305, 0x80);
    t.op(b);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, b);
    CHECK(!r.rvc);
  }
  // FENCE with nonzero reserved fields, FENCE.I with nonzero imm: executed
  Rig t;
  t.ops({0x8330000Fu, 0x0FF5100Fu | (3u << 7), rv::WFI});
  CHECK(!t.step().trap);
  CHECK(!t.step().trap);
  CHECK_EQ(t.step().next_pc, 12u);
}

TEST_CASE(trap_ecall_mret_user_mode) {
  Rig t;
  t.m.set_csr(0x305, 0x103);  // mtvec: MODE bits read 0
  CHECK_EQ(t.m.csr(0x305), 0x100u);
  t.m.set_csr(0x300, 0x8);    // MIE = 1, MPP = U
  pmp_allow_all(t.m);
  t.m.set_csr(0x341, 0x20);   // mepc
  t.ops({rv::MRET});          // 0: to user mode at 0x20
  t.put32(0x20, rv::ECALL);
  t.put32(0x100, rv::csrr(5, 0x342));
  const od_ref::Retire& m = t.step();
  CHECK_EQ(m.next_pc, 0x20u);
  CHECK(!m.csr_we);
  CHECK_EQ(t.m.priv(), od_ref::Model::PRIV_U);
  CHECK_EQ(t.m.csr(0x300), 0x80u);  // MIE <- MPIE (0), MPIE <- 1, MPP <- U
  const od_ref::Retire& e = t.step();
  CHECK(e.trap);
  CHECK_EQ(e.trap_cause, 8);
  CHECK_EQ(e.trap_tval, 0u);
  CHECK_EQ(e.next_pc, 0x100u);
  CHECK_EQ(t.m.priv(), od_ref::Model::PRIV_M);
  CHECK_EQ(t.m.csr(0x341), 0x20u);
  CHECK_EQ(t.m.csr(0x342), 8u);
  // MPIE <- MIE (0 after the MRET above), MIE <- 0, MPP <- U
  CHECK_EQ(t.m.csr(0x300), 0x00u);
  t.step();
  CHECK_EQ(t.m.gpr(5), 8u);
  // ECALL from M: cause 11, MPP = M, MPIE <- MIE
  Rig u;
  u.m.set_csr(0x300, 0x8);
  u.op(rv::ECALL);
  const od_ref::Retire& em = u.step();
  CHECK_EQ(em.trap_cause, 11);
  CHECK_EQ(u.m.csr(0x300), 0x1880u);
}

TEST_CASE(trap_user_mode_restrictions) {
  Rig t;
  t.m.set_csr(0x305, 0x100);
  t.m.set_csr(0x341, 0x0);
  CHECK_EQ(t.m.csr(0x300), 0x1800u);  // reset: MPP = M, MIE = MPIE = 0
  t.m.set_csr(0x300, 0);              // MPP = U
  pmp_allow_all(t.m);
  t.ops({rv::MRET});                  // enter user mode at 0
  t.step();
  CHECK_EQ(t.m.priv(), od_ref::Model::PRIV_U);
  const uint32_t bad[] = {rv::MRET, rv::csrr(5, 0x300), rv::csrr(5, 0xC00), rv::csrr(5, 0xC02),
                          rv::csrr(5, 0xC83), rv::csrr(5, 0x7C0), rv::csrr(5, 0xB00),
                          rv::csrr(5, 0xC0A)};
  for (uint32_t b : bad) {
    Rig u;
    u.m.set_csr(0x305, 0x100);
    u.m.set_csr(0x300, 0);
    pmp_allow_all(u.m);
    u.put32(0x0, rv::MRET);
    u.put32(0x4, b);
    u.m.set_csr(0x341, 0x4);
    u.step();
    const od_ref::Retire& r = u.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, b);
    CHECK_EQ(u.m.csr(0x300) & 0x1800u, 0u);  // MPP = U
  }
  // allowed in user mode: DSP CSRs, WFI, cycle/instret once mcounteren permits
  Rig w;
  w.m.set_csr(0x300, 0);
  pmp_allow_all(w.m);
  w.m.set_csr(0x306, 0x5);  // CY, IR
  w.m.set_csr(0x341, 0x4);
  w.ops({rv::MRET, rv::csrr(5, 0xC00), rv::csrr(6, 0xC02), rv::csrr(7, 0x800), rv::WFI,
         rv::csrr(8, 0xC03)});
  w.step();
  CHECK(!w.step(0x1234).trap);
  CHECK_EQ(w.m.gpr(5), 0x1234u);
  CHECK(!w.step().trap);
  CHECK_EQ(w.m.gpr(6), 2u);
  CHECK(!w.step().trap);
  CHECK(!w.step().trap);
  CHECK(w.step().trap);  // HPM3 not enabled
}

TEST_CASE(csr_access_rules) {
  const uint32_t bad[] = {
      rv::csrw(0xF14, 1),     // mhartid is read-only
      rv::csrrs(0, 0xC00, 1), // cycle is read-only (write attempted)
      rv::csrr(5, 0xC01),     // time: illegal
      rv::csrr(5, 0xC81),
      rv::csrr(5, 0x7C7),     // reserved custom machine CSRs
      rv::csrr(5, 0x7CF),
      rv::csrr(5, 0x80A),     // reserved custom user CSRs
      rv::csrr(5, 0x838),
      rv::csrr(5, 0x8FF),
      rv::csrr(5, 0x302),     // medeleg: no S mode
      rv::csrr(5, 0x180),     // satp
      rv::csrr(5, 0xB01),
      rv::csrr(5, 0x7A0),     // trigger CSRs
      rv::csrr(5, 0x001),     // fflags without the FPU
  };
  for (uint32_t b : bad) {
    Rig t;
    t.op(b);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, b);
  }
  // reads of read-only CSRs with rs1 = x0 are fine
  Rig t;
  t.ops({rv::csrrs(5, 0xF14, 0), rv::csrrc(6, 0x301, 0), rv::csrrwi(0, 0x344, 3)});
  CHECK(!t.step().trap);
  CHECK(!t.step().trap);
  CHECK_EQ(t.m.gpr(6), 0x40901104u);  // MXL=1, X, U, M, I, C
  const od_ref::Retire& w = t.step();   // mip writes are ignored
  CHECK(!w.trap);
  CHECK(w.csr_we);
  CHECK_EQ(w.csr_wdata, 0u);
}

TEST_CASE(csr_write_semantics) {
  Rig t;
  t.m.set_gpr(1, 0xFFFFFFFFu);
  t.m.set_gpr(2, 0x00001000u);  // MPP = 10 (S): becomes U
  t.ops({rv::csrw(0x300, 1), rv::csrw(0x300, 2), rv::csrw(0x341, 1), rv::csrw(0x342, 1),
         rv::csrw(0x304, 1), rv::csrw(0x306, 1), rv::csrw(0x320, 0), rv::csrw(0x301, 0),
         rv::csrr(3, 0x323), rv::csrr(4, 0x329), rv::csrr(5, 0x32A), rv::csrw(0x323, 1),
         rv::csrw(0x801, 1), rv::csrw(0x800, 1), rv::csrw(0x808, 1), rv::csrw(0x7C0, 1),
         rv::csrr(6, 0xF14), rv::csrw(0x310, 1)});
  const uint32_t expect_wdata[] = {0x1888u, 0x0u, 0xFFFFFFFEu, 0x8000007Fu, 0x888u, 0x3FDu,
                                   0u, 0x40901104u};
  for (uint32_t e : expect_wdata) {
    const od_ref::Retire& r = t.step();
    CHECK(r.csr_we);
    CHECK_EQ(r.csr_wdata, e);
  }
  t.run(3);
  CHECK_EQ(t.m.gpr(3), 3u);
  CHECK_EQ(t.m.gpr(4), 9u);
  CHECK_EQ(t.m.gpr(5), 0u);
  CHECK_EQ(t.step().csr_wdata, 3u);  // mhpmevent3 ignores writes
  CHECK_EQ(t.step().csr_wdata, 0xFFFFFFFEu);
  CHECK_EQ(t.step().csr_wdata, 0xFFFu);
  CHECK_EQ(t.step().csr_wdata, 0xFFu);
  CHECK_EQ(t.step().csr_wdata, 1u);
  t.step();
  CHECK_EQ(t.m.gpr(6), 0u);  // hart ID of the default configuration
  CHECK_EQ(t.step().csr_wdata, 0u);
  // CSRRS/CSRRC with rs1 = x0 and CSRRSI with 0 do not write; with a zero register they do
  Rig u;
  u.ops({rv::csrrs(5, 0x340, 0), rv::csrrs(5, 0x340, 3), 0x34006373u /* csrrsi x6, 0x340, 0 */});
  CHECK(!u.step().csr_we);
  CHECK(u.step().csr_we);
  CHECK(!u.step().csr_we);
  // hart ID from the configuration
  od_ref::Config c = npu_cfg();
  c.hart_id = 0x55;
  Rig h(c);
  CHECK_EQ(h.m.csr(0xF14), 0x55u);
}

TEST_CASE(csr_gprsat_explicit_write_wins) {
  Rig t;
  t.m.set_csr(0x801, 0x0);
  t.m.set_gpr(6, 0xFFFFFFFFu);
  t.op(rv::csrrw(5, 0x801, 6));
  const od_ref::Retire& r = t.step();
  CHECK(r.gpr_we);
  CHECK_EQ(r.gpr_wdata, 0u);
  CHECK_EQ(r.csr_wdata, 0xFFFFFFFEu);
  CHECK_EQ(t.m.csr(0x801), 0xFFFFFFFEu);  // includes bit 5 (the destination)
}

TEST_CASE(csr_counters) {
  Rig t;
  t.m.set_gpr(1, 100);
  t.ops({rv::csrr(5, 0xB00),   // mcycle: value the design read
         rv::csrr(6, 0xC80),   // cycleh
         rv::csrr(7, 0xB03),   // mhpmcounter3
         rv::csrr(8, 0xB0A),   // mhpmcounter10: reads 0, not the design's value
         rv::csrr(9, 0xB02),   // minstret = 4
         rv::csrw(0xB02, 1),   // minstret = 100; the write takes precedence
         rv::csrr(10, 0xC02),  // 100
         rv::csrr(11, 0xB02),  // 101
         rv::csrrwi(0, 0x320, 4),  // inhibit IR: this instruction still counts
         rv::NOP, rv::NOP,
         rv::csrr(12, 0xB02),  // 103
         rv::csrw(0xB82, 1),   // minstreth = 100
         rv::csrr(13, 0xB82)});
  t.step(0xAAAA0001u);
  t.step(0xBBBB0002u);
  t.step(0xCCCC0003u);
  t.step(0xDDDD0004u);
  CHECK_EQ(t.m.gpr(5), 0xAAAA0001u);
  CHECK_EQ(t.m.gpr(6), 0xBBBB0002u);
  CHECK_EQ(t.m.gpr(7), 0xCCCC0003u);
  CHECK_EQ(t.m.gpr(8), 0u);
  t.step(0xEEEE0005u);
  CHECK_EQ(t.m.gpr(9), 4u);
  const od_ref::Retire& w = t.step();
  CHECK(w.csr_we);
  CHECK_EQ(w.csr_addr, 0xB02);
  CHECK_EQ(w.csr_wdata, 100u);
  t.run(2);
  CHECK_EQ(t.m.gpr(10), 100u);
  CHECK_EQ(t.m.gpr(11), 101u);
  t.run(4);
  CHECK_EQ(t.m.gpr(12), 103u);
  t.run(2);
  CHECK_EQ(t.m.gpr(13), 100u);
  CHECK_EQ(t.m.csr(0xB02), 103u);
  // mcycle writes are kept as the model's own value
  Rig u;
  u.m.set_gpr(1, 77);
  u.op(rv::csrrw(2, 0xB00, 1));
  const od_ref::Retire& c = u.step(0x999u);
  CHECK_EQ(u.m.gpr(2), 0x999u);
  CHECK_EQ(c.csr_wdata, 77u);
  CHECK_EQ(u.m.csr(0xB00), 77u);
}

TEST_CASE(trap_memory_faults) {
  Rig t;
  t.m.set_csr(0x305, 0x200);
  t.m.set_gpr(1, 0x00020002u);  // LW at 0x20002 is performed (X DTCM): LW at 0x20003 faults
  t.m.set_gpr(2, 0x00040F10u);  // core-local region outside the register map
  t.m.set_gpr(3, 0x80000000u);
  t.ops({rv::lw(5, 1, 1), rv::sw(5, 1, 1), rv::i(1, 1, 1, 5, 0x03), rv::lw(5, 2, 0),
         rv::sw(5, 2, 0), rv::lw(5, 3, 0), rv::sw(5, 3, 4)});
  const uint8_t causes[] = {4, 6, 4, 5, 7, 5, 7};
  const uint32_t tvals[] = {0x00020003u, 0x00020003u, 0x00020003u, 0x00040F10u, 0x00040F10u,
                            0x80000000u, 0x80000004u};
  for (unsigned k = 0; k < 7; ++k) {
    t.m.set_csr(0x341, 0);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.pc, 4u * k);
    CHECK_EQ(r.trap_cause, causes[k]);
    CHECK_EQ(r.trap_tval, tvals[k]);
    CHECK(!r.gpr_we);
    CHECK_EQ(r.mem[0].kind, od_ref::MEMK_NONE);
    CHECK_EQ(r.next_pc, 0x200u);
    CHECK_EQ(t.m.csr(0x341), 4u * k);
    t.m.set_csr(0x305, 0x200);
    // continue with the next instruction
    t.put32(0x200, rv::jal(0, static_cast<int32_t>(4 * (k + 1)) - 0x200));
    t.step();
  }
  CHECK_EQ(t.m.csr(0xB02), 7u);  // only the seven jumps retired
}

TEST_CASE(trap_fetch_faults) {
  Rig t;
  t.m.set_csr(0x305, 0x100);
  t.m.set_gpr(1, 0x00040000u);
  t.op(rv::jalr(0, 1, 0));
  const od_ref::Retire& j = t.step();
  CHECK(!j.trap);
  CHECK_EQ(j.next_pc, 0x00040000u);
  const od_ref::Retire& f = t.step();
  CHECK(f.trap);
  CHECK_EQ(f.pc, 0x00040000u);
  CHECK_EQ(f.raw, 0u);
  CHECK(f.rvc);  // the zero parcel of a faulting word is a 16-bit encoding
  CHECK_EQ(f.trap_cause, 1);
  CHECK_EQ(f.trap_tval, 0x00040000u);
  CHECK_EQ(f.next_pc, 0x100u);
  // X DTCM is not executable either
  Rig d;
  d.m.set_gpr(1, 0x00020000u);
  d.op(rv::jalr(0, 1, 0));
  d.step();
  CHECK_EQ(d.step().trap_cause, 1);
  // 32-bit instruction straddling the end of the ITCM: fault on the upper half
  Rig s;
  s.m.set_gpr(1, 0xFFFEu);
  s.op(rv::jalr(0, 1, 0));
  s.put16(0xFFFE, 0x0013);
  s.step();
  const od_ref::Retire& u = s.step();
  CHECK(u.trap);
  CHECK_EQ(u.pc, 0xFFFEu);
  CHECK_EQ(u.trap_cause, 1);
  CHECK_EQ(u.trap_tval, 0x10000u);
  CHECK_EQ(s.m.csr(0x341), 0xFFFEu);
  // a 16-bit instruction in the last halfword is fine
  Rig v;
  v.m.set_gpr(1, 0xFFFEu);
  v.op(rv::jalr(0, 1, 0));
  v.put16(0xFFFE, 0x0001);
  v.step();
  CHECK(!v.step().trap);
  // with AXI fetch enabled, code runs from AXI space
  od_ref::Config c = npu_cfg();
  c.axi_fetch = true;
  c.boot_pc = 0x10000000u;
  Rig a(c);
  a.put32(0x10000000u, rv::addi(5, 0, 9));
  CHECK(!a.step().trap);
  CHECK_EQ(a.m.gpr(5), 9u);
}

TEST_CASE(config_sensor_hub_map) {
  od_ref::Config c = npu_cfg();
  c.itcm_bytes = 8192;
  c.xdtcm_bytes = 4096;
  c.ydtcm_bytes = 4096;
  Rig t(c);
  t.m.set_csr(0x305, 0x100);
  t.m.set_gpr(1, 0x00021000u);  // past the 4 KiB X DTCM: AXI space
  t.m.set_gpr(2, 0x00020FFCu);
  t.ops({rv::lw(5, 1, 0), rv::sw(1, 2, 0)});
  CHECK_EQ(t.step().trap_cause, 5);
  t.put32(0x100, rv::sw(1, 2, 0));
  CHECK(!t.step().trap);
  CHECK_EQ(t.get32(0x00020FFCu), 0x00021000u);
  t.m.set_gpr(3, 0x2000u);  // past the 8 KiB ITCM
  t.put32(0x104, rv::jalr(0, 3, 0));
  t.step();
  CHECK_EQ(t.step().trap_cause, 1);
}

TEST_CASE(base_rvc_immediate_extremes) {
  // Each form with its largest or most negative immediate, so that every immediate bit of
  // the compressed layout is exercised.
  struct X {
    uint16_t c;
    uint32_t exp_next_pc;  // 0: fall through
  };
  Rig t;
  t.m.set_gpr(2, 0x00020400u);
  t.m.set_gpr(10, 0x00020000u);
  t.m.set_gpr(9, 0x13579BDFu);
  t.put32(0x00020400u + 196, 0xA5A5A5A5u);
  t.put32(0x00020000u + 124, 0x5A5A5A5Au);
  t.c(0x459E);  // c.lwsp x11, 196(sp)
  t.c(0xDFAE);  // c.swsp x11, 252(sp)
  t.c(0x5D64);  // c.lw x9, 124(x10)
  t.c(0xC124);  // c.sw x9, 64(x10)
  t.c(0x1FE0);  // c.addi4spn x8, sp, 1020
  t.c(0x617D);  // c.addi16sp sp, 496
  t.c(0x7101);  // c.addi16sp sp, -512
  t.c(0x7305);  // c.lui x6, 0xfffe1
  t.c(0x1281);  // c.addi x5, -32
  t.c(0x887D);  // c.andi x8, 31
  CHECK_EQ(t.step().mem[0].addr, 0x00020400u + 196);
  CHECK_EQ(t.m.gpr(11), 0xA5A5A5A5u);
  CHECK_EQ(t.step().mem[0].addr, 0x00020400u + 252);
  CHECK_EQ(t.step().mem[0].addr, 0x00020000u + 124);
  CHECK_EQ(t.m.gpr(9), 0x5A5A5A5Au);
  CHECK_EQ(t.step().mem[0].addr, 0x00020000u + 64);
  t.step();
  CHECK_EQ(t.m.gpr(8), 0x00020400u + 1020);
  t.step();
  CHECK_EQ(t.m.gpr(2), 0x00020400u + 496);
  t.step();
  CHECK_EQ(t.m.gpr(2), 0x00020400u + 496 - 512);
  t.step();
  CHECK_EQ(t.m.gpr(6), 0xFFFE1000u);
  t.step();
  CHECK_EQ(t.m.gpr(5), 0xFFFFFFE0u);
  t.step();
  CHECK_EQ(t.m.gpr(8), (0x00020400u + 1020) & 31u);
  // branches and jumps with extreme offsets, placed in the middle of the ITCM
  const uint32_t P = 0x4000;
  const X xs[] = {{0xCC7D, P + 254}, {0xF001, P - 256}, {0xB001, P - 2048}, {0x2FFD, P + 2046}};
  for (const X& x : xs) {
    Rig u;
    u.m.set_gpr(8, (x.c == 0xF001) ? 1u : 0u);
    u.m.set_gpr(1, P);
    u.op(rv::jalr(0, 1, 0));
    u.put16(P, x.c);
    u.step();
    const od_ref::Retire& r = u.step();
    CHECK_EQ(r.next_pc, x.exp_next_pc);
    if (x.c == 0x2FFD) CHECK_EQ(u.m.gpr(1), P + 2);
  }
}
