// PMP tests (doc/pmp.rst): CSR existence and privilege, WARL read-back of implemented and
// unimplemented entries in both configurations, the lock rules, matching of every address mode
// at its boundaries, the decision rules of machine and user mode, and the checks of fetch
// parcels, loads, stores and the dual load through Model::step. Expected values are worked out
// by hand from the specification.
#include "od_ref_test.h"

using namespace odt;
using od_ref::Pmp;

namespace {

constexpr uint16_t CFG0 = 0x3A0;
constexpr uint16_t ADDR0 = 0x3B0;
constexpr bool M = true;
constexpr bool U = false;
const Pmp::Access LD = Pmp::ACC_LOAD;
const Pmp::Access ST = Pmp::ACC_STORE;
const Pmp::Access EX = Pmp::ACC_FETCH;

// pmpNcfg byte
constexpr uint32_t cfgb(unsigned a, unsigned perm, bool lock = false) {
  return (lock ? 0x80u : 0u) | (a << 3) | perm;
}
enum : unsigned { R = 1, W = 2, X = 4, OFF = 0, TOR = 1, NA4 = 2, NAPOT = 3 };

// pmpaddr of a NAPOT region of `size` bytes (power of two, at least 8) at `base`
constexpr uint32_t napot(uint32_t base, uint64_t size) {
  return static_cast<uint32_t>((base >> 2) | ((size >> 3) - 1u));
}

// Sets the cfg byte of entry i without touching the other bytes of its pmpcfg register.
void set_cfg(Pmp& p, unsigned i, uint32_t b) {
  const uint16_t a = static_cast<uint16_t>(CFG0 + i / 4);
  const unsigned sh = 8 * (i % 4);
  p.write(a, (p.read(a) & ~(0xFFu << sh)) | (b << sh));
}

od_ref::Config sensor_cfg() {
  od_ref::Config c = npu_cfg();
  c.itcm_bytes = 8192;
  c.xdtcm_bytes = 4096;
  c.ydtcm_bytes = 4096;
  c.pmp_regions = 4;
  return c;
}

// Puts the model in user mode at `pc` through MRET (the MRET at the current program address).
void to_user(Rig& t, uint32_t pc) {
  t.m.set_csr(0x300, 0);  // MPP = U
  t.m.set_csr(0x341, pc);
  t.op(rv::MRET);
  t.step();
}

}  // namespace

TEST_CASE(pmp_csr_existence_and_privilege) {
  // every number of 0x3A0..0x3AF and 0x3B0..0x3EF is a legal machine-mode CSR
  for (unsigned a = 0x3A0; a <= 0x3EF; ++a) {
    Rig t;
    t.op(rv::csrrw(5, a, 0));
    const od_ref::Retire& r = t.step();
    CHECK(!r.trap);
    CHECK(r.csr_we);
    CHECK_EQ(r.csr_addr, a);
  }
  // in user mode every one is an illegal instruction, mtval = the instruction bits
  const unsigned nums[] = {0x3A0, 0x3A3, 0x3AF, 0x3B0, 0x3BF, 0x3C0, 0x3EF};
  for (unsigned a : nums) {
    Rig t;
    t.m.set_csr(0x305, 0x200);
    t.m.set_csr(ADDR0, 0xFFFFFFFFu);
    t.m.set_csr(CFG0, cfgb(NAPOT, R | W | X));
    to_user(t, 0x40);
    const uint32_t insn = rv::csrr(5, a);
    t.put32(0x40, insn);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, insn);
  }
  // numbers next to the ranges stay illegal
  const unsigned bad[] = {0x39F, 0x3F0};
  for (unsigned a : bad) {
    Rig t;
    t.op(rv::csrr(5, a));
    CHECK_EQ(t.step().trap_cause, 2);
  }
}

TEST_CASE(pmp_warl_readback_npu) {
  Pmp p(8);
  for (unsigned a = 0x3A0; a <= 0x3EF; ++a) CHECK_EQ(p.read(static_cast<uint16_t>(a)), 0u);
  // reserved bits [6:5] read 0; L not set here
  CHECK_EQ(p.write(CFG0, 0x7F7F7F7Fu), 0x1F1F1F1Fu);
  CHECK_EQ(p.write(CFG0 + 1, 0x7F7F7F7Fu), 0x1F1F1F1Fu);
  // R = 0 with W = 1 stores W = 0: W -> none, W X -> X, NAPOT W -> NAPOT, NAPOT R W kept
  CHECK_EQ(p.write(CFG0, 0x1B1A0602u), 0x1B180400u);
  // entries 4..7: OFF R W kept, TOR W -> TOR, TOR W X -> TOR X, NAPOT W X -> NAPOT X
  CHECK_EQ(p.write(CFG0 + 1, 0x1E0E0A03u), 0x1C0C0803u);
  // entries 8 to 15 (pmpcfg2, pmpcfg3) and pmpcfg4..15: read 0, writes ignored
  for (unsigned a = 0x3A2; a <= 0x3AF; ++a) {
    CHECK_EQ(p.write(static_cast<uint16_t>(a), 0x1F1F1F1Fu), 0u);
    CHECK_EQ(p.read(static_cast<uint16_t>(a)), 0u);
  }
  // pmpaddr: all 32 bits writable for the 8 entries, whatever the mode; 8..63 read 0
  for (unsigned i = 0; i < 64; ++i) {
    const uint16_t a = static_cast<uint16_t>(ADDR0 + i);
    const uint32_t v = 0xFFFFFFFFu - i;
    CHECK_EQ(p.write(a, v), i < 8 ? v : 0u);
    CHECK_EQ(p.read(a), i < 8 ? v : 0u);
  }
}

TEST_CASE(pmp_warl_readback_sensor) {
  Pmp p(4);
  CHECK_EQ(p.write(CFG0, 0x1F0F0703u), 0x1F0F0703u);
  CHECK_EQ(p.write(CFG0 + 1, 0x1F1F1F1Fu), 0u);  // entries 4..7 not implemented
  CHECK_EQ(p.read(CFG0 + 1), 0u);
  for (unsigned i = 0; i < 64; ++i) {
    const uint16_t a = static_cast<uint16_t>(ADDR0 + i);
    CHECK_EQ(p.write(a, 0x12345678u), i < 4 ? 0x12345678u : 0u);
  }
  // through the model: the sensor-hub configuration and a CSR write's retire record
  Rig t(sensor_cfg());
  t.m.set_gpr(1, 0xFFFFFFFFu);
  t.ops({rv::csrrw(5, ADDR0 + 3, 1), rv::csrrw(6, ADDR0 + 4, 1), rv::csrrw(7, CFG0 + 1, 1),
         rv::csrrw(8, CFG0, 1), rv::csrr(9, CFG0)});
  const od_ref::Retire& a3 = t.step();
  CHECK_EQ(a3.csr_wdata, 0xFFFFFFFFu);
  const od_ref::Retire& a4 = t.step();
  CHECK(a4.csr_we);
  CHECK_EQ(a4.csr_wdata, 0u);
  CHECK_EQ(t.step().csr_wdata, 0u);
  const od_ref::Retire& c0 = t.step();
  CHECK_EQ(c0.csr_wdata, 0x9F9F9F9Fu);  // all four locked, reserved bits 0
  CHECK_EQ(t.step().gpr_wdata, 0x9F9F9F9Fu);
}

TEST_CASE(pmp_lock_rules) {
  Pmp p(8);
  p.write(ADDR0 + 0, 0x100);
  p.write(ADDR0 + 1, 0x200);
  p.write(ADDR0 + 2, 0x300);
  // entry 1 TOR locked: its cfg byte, its pmpaddr and pmpaddr0 (its lower bound) are frozen;
  // entries 0, 2 and 3 of the same pmpcfg0 write still change
  CHECK_EQ(p.write(CFG0, cfgb(TOR, R, true) << 8), 0x00008900u);
  // (byte 2: TOR W X stored as TOR X)
  CHECK_EQ(p.write(CFG0, 0x0F0E0D0Cu), 0x0F0C890Cu);
  CHECK_EQ(p.read(CFG0), 0x0F0C890Cu);
  CHECK_EQ(p.write(ADDR0 + 1, 0x999), 0x200u);
  CHECK_EQ(p.write(ADDR0 + 0, 0x999), 0x100u);
  CHECK_EQ(p.write(ADDR0 + 2, 0x999), 0x999u);  // entry 2 unlocked
  // L cannot be cleared by a write
  p.write(CFG0, 0);
  CHECK_EQ((p.read(CFG0) >> 8) & 0xFFu, 0x89u);
  // a locked OFF entry protects its own pmpaddr only, not the one below
  Pmp q(8);
  set_cfg(q, 3, cfgb(OFF, 0, true));
  CHECK_EQ(q.write(ADDR0 + 3, 5), 0u);
  CHECK_EQ(q.write(ADDR0 + 2, 5), 5u);
  // a locked NA4 / NAPOT entry does not protect the one below either
  set_cfg(q, 5, cfgb(NAPOT, R, true));
  CHECK_EQ(q.write(ADDR0 + 4, 7), 7u);
  CHECK_EQ(q.write(ADDR0 + 5, 7), 0u);
  // locked TOR entry 0 protects nothing below (and itself)
  Pmp z(8);
  set_cfg(z, 0, cfgb(TOR, R | X, true));
  CHECK_EQ(z.write(ADDR0 + 0, 0x40), 0u);
  CHECK_EQ(z.write(ADDR0 + 1, 0x40), 0x40u);
  // a write that sets L takes effect in full, the entry is locked afterwards
  Pmp w(8);
  CHECK_EQ(w.write(CFG0, cfgb(NA4, R | W, true)), 0x93u);
  CHECK_EQ(w.write(CFG0, 0), 0x93u);
  // the lock of entry 7 (last implemented, pmpcfg1 byte 3) and a TOR lock of entry 7
  Pmp e(8);
  e.write(ADDR0 + 6, 0x11);
  CHECK_EQ(e.write(CFG0 + 1, cfgb(TOR, X, true) << 24), 0x8C000000u);
  CHECK_EQ(e.write(ADDR0 + 6, 0x22), 0x11u);
  CHECK_EQ(e.write(ADDR0 + 7, 0x22), 0u);
  CHECK_EQ(e.write(ADDR0 + 5, 0x22), 0x22u);
  // sensor-hub: entry 3 locked TOR protects pmpaddr2; pmpaddr3 too
  Pmp s(4);
  set_cfg(s, 3, cfgb(TOR, R, true));
  CHECK_EQ(s.write(ADDR0 + 2, 1), 0u);
  CHECK_EQ(s.write(ADDR0 + 3, 1), 0u);
  CHECK_EQ(s.write(ADDR0 + 1, 1), 1u);
}

TEST_CASE(pmp_matching_modes) {
  // NAPOT of every size from 8 bytes to 2^33, the whole space, NA4, TOR (entry 0 base 0)
  for (unsigned k = 3; k <= 33; ++k) {
    const uint64_t size = 1ull << k;
    const uint32_t base = k >= 32 ? 0u : static_cast<uint32_t>(0x80000000ull & ~(size - 1u));
    Pmp p(8);
    p.write(ADDR0, napot(base, size));
    set_cfg(p, 0, cfgb(NAPOT, R));
    CHECK(p.allow(base, 4, LD, U));
    const uint64_t last = base + size - 4;
    if (last <= 0xFFFFFFFCull) {
      CHECK(p.allow(static_cast<uint32_t>(last), 4, LD, U));
    }
    if (k < 32) {
      CHECK(!p.allow(static_cast<uint32_t>(base + size), 1, LD, U));  // first byte after
      if (base != 0) CHECK(!p.allow(base - 1, 1, LD, U));              // last byte before
    }
    CHECK(!p.allow(base, 4, ST, U));
  }
  // all-ones pmpaddr: every access
  Pmp a(8);
  a.write(ADDR0, 0xFFFFFFFFu);
  set_cfg(a, 0, cfgb(NAPOT, X));
  CHECK(a.allow(0, 2, EX, U));
  CHECK(a.allow(0xFFFFFFFEu, 2, EX, U));
  CHECK(!a.allow(0x1000, 4, LD, U));
  // NAPOT with a base above 4 GB (bit 31 of pmpaddr set, size below 4 GB) matches nothing
  Pmp h(8);
  h.write(ADDR0, 0x80000000u | 0x3u);  // 32 bytes at 0x2_0000_0000
  set_cfg(h, 0, cfgb(NAPOT, R));
  CHECK(!h.allow(0, 4, LD, U));
  CHECK(h.allow(0, 4, LD, M));
  // NA4: one word
  Pmp n(8);
  n.write(ADDR0, 0x00020010u >> 2);
  set_cfg(n, 0, cfgb(NA4, R | W));
  CHECK(!n.allow(0x0002000Cu, 4, LD, U));
  CHECK(n.allow(0x00020010u, 4, LD, U));
  CHECK(n.allow(0x00020013u, 1, ST, U));
  CHECK(!n.allow(0x00020014u, 1, LD, U));
  // TOR entry 0: [0, top)
  Pmp t(8);
  t.write(ADDR0, 0x1000 >> 2);
  set_cfg(t, 0, cfgb(TOR, R));
  CHECK(t.allow(0, 1, LD, U));
  CHECK(t.allow(0xFFC, 4, LD, U));
  CHECK(t.allow(0xFFF, 1, LD, U));
  CHECK(!t.allow(0x1000, 1, LD, U));
  // TOR entry 1 over an OFF entry 0: [pmpaddr0, pmpaddr1)
  Pmp t1(8);
  t1.write(ADDR0, 0x2000 >> 2);
  t1.write(ADDR0 + 1, 0x3000 >> 2);
  set_cfg(t1, 1, cfgb(TOR, R | W));
  CHECK(!t1.allow(0x1FFF, 1, ST, U));
  CHECK(t1.allow(0x2000, 1, ST, U));
  CHECK(t1.allow(0x2FFE, 2, ST, U));
  CHECK(!t1.allow(0x3000, 2, ST, U));
  // empty and inverted TOR ranges match nothing
  t1.write(ADDR0, 0x3000 >> 2);
  CHECK(!t1.allow(0x2FFC, 4, ST, U));
  CHECK(t1.allow(0x2FFC, 4, ST, M));
  t1.write(ADDR0, 0x4000 >> 2);
  CHECK(!t1.allow(0x3800, 4, ST, U));
  // TOR top at or above 0x4000_0000 covers the top of the 32-bit space
  Pmp top(8);
  top.write(ADDR0, 0x40000000u);
  set_cfg(top, 0, cfgb(TOR, R));
  CHECK(top.allow(0xFFFFFFFCu, 4, LD, U));
  // R, W, X separately
  Pmp r(8);
  r.write(ADDR0, 0xFFFFFFFFu);
  const unsigned perms[] = {R, X, R | W, R | X, W | X};
  for (unsigned pm : perms) {
    set_cfg(r, 0, cfgb(NAPOT, pm));
    const unsigned st = r.cfg(0) & 7u;  // W without R is stored as W = 0
    CHECK_EQ(st, (pm & R) ? pm : (pm & ~W));
    CHECK_EQ(r.allow(0x20000, 4, LD, U), (st & R) != 0);
    CHECK_EQ(r.allow(0x20000, 4, ST, U), (st & W) != 0);
    CHECK_EQ(r.allow(0x20000, 2, EX, U), (st & X) != 0);
  }
}

TEST_CASE(pmp_decision_rules) {
  // lowest-numbered matching entry wins, also against a wider higher one
  Pmp p(8);
  p.write(ADDR0 + 0, napot(0x20000, 16));
  set_cfg(p, 0, cfgb(NAPOT, 0));
  p.write(ADDR0 + 1, napot(0x20000, 4096));
  set_cfg(p, 1, cfgb(NAPOT, R | W));
  CHECK(!p.allow(0x20008, 4, LD, U));
  CHECK(p.allow(0x20010, 4, LD, U));
  // machine mode: unlocked matching entry allows without the permission
  CHECK(p.allow(0x20008, 4, LD, M));
  CHECK(p.allow(0x20008, 4, ST, M));
  // user mode: no match denies; machine mode: no match allows
  CHECK(!p.allow(0x30000, 4, LD, U));
  CHECK(p.allow(0x30000, 4, LD, M));
  // locked entries apply to machine mode
  Pmp l(8);
  l.write(ADDR0, napot(0x30000, 256));
  set_cfg(l, 0, cfgb(NAPOT, R, true));
  CHECK(l.allow(0x30000, 4, LD, M));
  CHECK(!l.allow(0x30000, 4, ST, M));
  CHECK(!l.allow(0x30000, 2, EX, M));
  CHECK(l.allow(0x30100, 4, ST, M));  // outside: no match, machine allowed
  // a locked entry below an unlocked one decides first
  l.write(ADDR0 + 1, 0xFFFFFFFFu);
  set_cfg(l, 1, cfgb(NAPOT, R | W | X));
  CHECK(!l.allow(0x300FC, 4, ST, M));
  CHECK(!l.allow(0x300FC, 4, ST, U));
  CHECK(l.allow(0x30100, 4, ST, U));
  // partial match: an access holding bytes in and out of the deciding entry fails, even in
  // machine mode (only possible for accesses wider than the grain: a direct check)
  Pmp q(8);
  q.write(ADDR0, 0x20004 >> 2);
  set_cfg(q, 0, cfgb(NA4, R | W | X));
  CHECK(!q.allow(0x20000, 8, LD, M));
  CHECK(q.allow(0x20004, 4, LD, M));
  // reset state: user mode denied everywhere, machine mode allowed everywhere
  Pmp r(4);
  CHECK(!r.allow(0, 2, EX, U));
  CHECK(r.allow(0x80000000u, 4, ST, M));
}

TEST_CASE(pmp_model_loads_stores) {
  // user mode: code in a NAPOT X region, data words NA4 R and TOR W around X DTCM
  Rig t;
  t.m.set_csr(0x305, 0x200);
  t.m.set_csr(ADDR0 + 0, napot(0, 4096));            // code: X
  t.m.set_csr(ADDR0 + 1, 0x00020100u >> 2);          // NA4 R at 0x20100
  t.m.set_csr(ADDR0 + 2, 0x00020200u >> 2);          // TOR base for entry 3
  t.m.set_csr(ADDR0 + 3, 0x00020210u >> 2);          // TOR [0x20200, 0x20210) R W
  t.m.set_csr(CFG0, cfgb(NAPOT, X) | (cfgb(NA4, R) << 8) | (cfgb(TOR, R | W) << 24));
  t.put32(0x20100, 0xA1B2C3D4u);
  t.put32(0x2020C, 0x55667788u);
  t.m.set_gpr(1, 0x00020100u);
  t.m.set_gpr(2, 0x00020200u);
  t.m.set_gpr(3, 0x11223344u);
  to_user(t, 0x40);
  t.at = 0x40;
  t.ops({rv::lw(5, 1, 0),                 // allowed (NA4 R)
         rv::i(3, 1, 4, 6, 0x03),          // LBU last byte: allowed
         rv::i(4, 1, 4, 6, 0x03),          // LBU first byte after: denied
         rv::i(-2, 1, 1, 6, 0x03),         // LH just below: denied
         rv::sw(3, 1, 0),                  // store to R-only word: denied
         rv::s(15, 3, 2, 0, 0x23),         // SB last byte of TOR: allowed
         rv::s(16, 3, 2, 0, 0x23),         // SB first byte after TOR: denied
         rv::i(14, 2, 5, 7, 0x03),         // LHU last halfword of TOR: allowed
         rv::i(14, 2, 2, 7, 0x03),         // LW at 0x2020E: upper halfword denied, cause 5
         rv::s(1, 3, 1, 2, 0x23),          // misaligned SW in a denied word: cause 6
         rv::i(10, 2, 2, 7, 0x03),         // LW at 0x2020A: both halfwords allowed
         rv::i(-2, 1, 2, 7, 0x03),         // LW at 0x200FE: lower halfword denied, cause 5
         rv::i(3, 2, 2, 7, 0x03)});        // LW at 0x20203: misaligned, cause 4
  CHECK(!t.step().trap);
  CHECK_EQ(t.m.gpr(5), 0xA1B2C3D4u);
  CHECK_EQ(t.step().mem[0].rdata, 0xA1u);
  struct F {
    uint8_t cause;
    uint32_t tval;
  };
  const F f1[] = {{5, 0x20104}, {5, 0x200FE}, {7, 0x20100}};
  for (const F& f : f1) {
    t.m.set_csr(0x300, 0);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, f.cause);
    CHECK_EQ(r.trap_tval, f.tval);
    CHECK_EQ(r.mem[0].kind, 0);
    t.m.set_csr(0x300, 0);
    t.m.set_csr(0x341, r.pc + 4);
    t.put32(0x200, rv::MRET);
    t.step();  // back to U after the instruction
  }
  CHECK_EQ(t.get32(0x20100), 0xA1B2C3D4u);  // the denied store wrote nothing
  CHECK(!t.step().trap);
  CHECK_EQ(t.get32(0x2020C), 0x44667788u);
  const od_ref::Retire& sb = t.step();
  CHECK_EQ(sb.trap_cause, 7);
  CHECK_EQ(sb.trap_tval, 0x20210u);
  t.m.set_csr(0x341, sb.pc + 4);
  t.step();
  const od_ref::Retire& lh = t.step();
  CHECK(!lh.trap);
  CHECK_EQ(lh.gpr_wdata, 0x4466u);
  // 32-bit loads in the DTCM are checked as two halfwords (doc/isa.rst): mtval is the access
  // address also when the upper halfword is denied
  const od_ref::Retire& up = t.step();
  CHECK_EQ(up.trap_cause, 5);
  CHECK_EQ(up.trap_tval, 0x2020Eu);
  t.m.set_csr(0x341, up.pc + 4);
  t.step();
  const od_ref::Retire& mis2 = t.step();
  CHECK_EQ(mis2.trap_cause, 6);
  CHECK_EQ(mis2.trap_tval, 0x20101u);
  t.m.set_csr(0x341, mis2.pc + 4);
  t.step();
  const od_ref::Retire& hw = t.step();
  CHECK(!hw.trap);
  CHECK_EQ(hw.mem[0].addr, 0x2020Au);
  CHECK_EQ(hw.gpr_wdata, 0x77880000u);  // {mem16[0x2020C], mem16[0x2020A]}
  const od_ref::Retire& lo = t.step();
  CHECK_EQ(lo.trap_cause, 5);
  CHECK_EQ(lo.trap_tval, 0x200FEu);
  t.m.set_csr(0x341, lo.pc + 4);
  t.step();
  const od_ref::Retire& odd = t.step();
  CHECK_EQ(odd.trap_cause, 4);
  CHECK_EQ(odd.trap_tval, 0x20203u);
}

TEST_CASE(pmp_model_machine_locked) {
  // machine mode: a locked NAPOT R entry over a Y DTCM buffer and a locked TOR entry over AXI
  Rig t;
  t.m.set_csr(0x305, 0x200);
  t.m.set_csr(ADDR0 + 0, napot(0x30000, 64));
  t.m.set_csr(ADDR0 + 1, 0x80000000u >> 2);
  t.m.set_csr(ADDR0 + 2, 0x80000100u >> 2);
  t.m.set_csr(CFG0, cfgb(NAPOT, R, true) | (cfgb(TOR, 0, true) << 16));
  t.m.set_gpr(1, 0x30000);
  t.m.set_gpr(2, 0x3003C);
  t.m.set_gpr(3, 0x30040);
  t.ops({rv::lw(5, 2, 0), rv::sw(5, 2, 0), rv::sw(5, 3, 0)});
  CHECK(!t.step().trap);
  const od_ref::Retire& s = t.step();
  CHECK_EQ(s.trap_cause, 7);
  CHECK_EQ(s.trap_tval, 0x3003Cu);
  CHECK_EQ(s.next_pc, 0x200u);
  t.put32(0x200, rv::MRET);
  t.m.set_csr(0x341, 0x08);
  t.step();
  CHECK_EQ(t.m.priv(), od_ref::Model::PRIV_M);  // MPP was M
  CHECK(!t.step().trap);  // 0x30040: no entry, machine mode allowed
  // the CSR write to the locked entry is ignored, its record carries the stored value
  t.m.set_gpr(4, 0);
  t.ops({rv::csrrw(6, CFG0, 4), rv::csrrw(7, ADDR0, 4), rv::csrrw(8, ADDR0 + 1, 4)});
  const od_ref::Retire& c = t.step();
  CHECK(c.csr_we);
  CHECK_EQ(c.csr_wdata, 0x00880099u);
  CHECK_EQ(t.step().csr_wdata, napot(0x30000, 64));
  CHECK_EQ(t.step().csr_wdata, 0x80000000u >> 2);  // lower bound of the locked TOR entry 2
}

TEST_CASE(pmp_model_axi_and_periph) {
  od_ref::Config c = npu_cfg();
  c.axi_data = true;
  c.axi_fetch = true;
  Rig t(c);
  t.m.set_csr(0x305, 0x200);
  // locked entry denying everything in [0x8000_0000, 0x8000_1000) in machine mode
  t.m.set_csr(ADDR0 + 0, napot(0x80000000u, 4096));
  t.m.set_csr(CFG0, cfgb(NAPOT, 0, true));
  t.m.set_gpr(1, 0x80000FFCu);
  t.m.set_gpr(2, 0x80001000u);
  t.ops({rv::lw(5, 1, 0), rv::sw(5, 1, 0), rv::lw(5, 2, 0), rv::jalr(0, 1, 0)});
  CHECK_EQ(t.step().trap_cause, 5);
  t.m.set_csr(0x341, 4);
  t.put32(0x200, rv::MRET);
  t.step();
  CHECK_EQ(t.step().trap_cause, 7);
  t.m.set_csr(0x341, 8);
  t.step();
  CHECK(!t.step().trap);
  CHECK(!t.step().trap);  // the jump itself
  const od_ref::Retire& f = t.step();
  CHECK_EQ(f.trap_cause, 1);
  CHECK_EQ(f.trap_tval, 0x80000FFCu);
  CHECK_EQ(f.raw, 0u);
  // an unmapped core-local offset faults whether the PMP allows or not (same cause and mtval)
  Rig p;
  p.m.set_csr(0x305, 0x200);
  p.m.set_gpr(1, 0x00044000u);
  p.op(rv::lw(5, 1, 0));
  const od_ref::Retire& r = p.step();
  CHECK_EQ(r.trap_cause, 5);
  CHECK_EQ(r.trap_tval, 0x00044000u);
  // a mapped register (INFO) is read in machine mode without a matching entry
  Rig q;
  q.m.set_csr(0x305, 0x200);
  q.m.set_gpr(1, 0x00040C00u);
  q.op(rv::lw(5, 1, 0));
  CHECK(!q.step().trap);
  // user mode, code under a NAPOT R X entry, no entry for the core-local region: the PMP denies
  // the register load (cause 5, mtval the address)
  Rig u;
  u.m.set_csr(0x305, 0x200);
  u.m.set_gpr(1, 0x00040C00u);
  u.put32(0, rv::MRET);
  u.put32(4, rv::lw(5, 1, 0));
  u.m.set_csr(ADDR0 + 0, napot(0, 4096));
  u.m.set_csr(CFG0, 0x1Du);  // NAPOT, X, R
  u.m.set_csr(0x341, 4);
  u.m.set_csr(0x300, 0);
  u.step();
  const od_ref::Retire& d = u.step();
  CHECK_EQ(d.trap_cause, 5);
  CHECK_EQ(d.trap_tval, 0x00040C00u);
}

TEST_CASE(pmp_model_fetch_parcels) {
  // user code: X on [0x000, 0x106) as TOR to 0x104 plus nothing at 0x104..: a 32-bit
  // instruction at 0x102 straddles into the denied word 0x104
  Rig t;
  t.m.set_csr(0x305, 0x200);
  t.m.set_csr(ADDR0 + 0, 0x104 >> 2);
  t.m.set_csr(CFG0, cfgb(TOR, X));
  t.at = 0xF8;
  t.op(rv::NOP);
  t.c(0x0001);           // 0xFC: c.nop
  t.c(0x0001);           // 0xFE
  t.c(0x0001);           // 0x100
  t.put32(0x102, rv::addi(5, 0, 1));
  t.at = 0;
  to_user(t, 0xF8);
  CHECK(!t.step().trap);
  CHECK(!t.step().trap);
  CHECK(!t.step().trap);
  CHECK(!t.step().trap);
  const od_ref::Retire& s = t.step();
  CHECK(s.trap);
  CHECK_EQ(s.pc, 0x102u);
  CHECK_EQ(s.trap_cause, 1);
  CHECK_EQ(s.trap_tval, 0x104u);
  CHECK_EQ(s.raw, rv::addi(5, 0, 1) & 0xFFFFu);
  CHECK_EQ(t.m.csr(0x341), 0x102u);
  // a 16-bit instruction in the last allowed halfword runs; the first denied parcel faults with
  // mtval = pc
  Rig u;
  u.m.set_csr(0x305, 0x200);
  u.m.set_csr(ADDR0 + 0, 0x104 >> 2);
  u.m.set_csr(CFG0, cfgb(TOR, X));
  u.put16(0x102, 0x0001);
  u.put32(0x104, rv::NOP);
  to_user(u, 0x102);
  CHECK(!u.step().trap);
  const od_ref::Retire& d = u.step();
  CHECK_EQ(d.trap_cause, 1);
  CHECK_EQ(d.trap_tval, 0x104u);
  CHECK_EQ(d.raw, 0u);
  // the fetch fault comes before an illegal instruction
  Rig v;
  v.m.set_csr(0x305, 0x200);
  v.m.set_csr(ADDR0, napot(0x100, 8));
  v.m.set_csr(CFG0, cfgb(NAPOT, R, true));  // locked, no X: machine mode cannot execute it
  v.put32(0x100, 0xFFFFFFFFu);
  v.m.set_gpr(1, 0x100);
  v.op(rv::jalr(0, 1, 0));
  v.step();
  const od_ref::Retire& i = v.step();
  CHECK_EQ(i.trap_cause, 1);
  CHECK_EQ(i.trap_tval, 0x100u);
}

TEST_CASE(pmp_model_dual_load) {
  // dual load in user mode: X half allowed, Y half denied, and the reverse; order of faults
  const uint32_t dl = dsp::dload(5, 6, 0, 1);
  struct Case {
    uint32_t ax;
    uint32_t ay;
    uint32_t yperm;
    uint32_t xperm;
    uint8_t cause;
    uint32_t tval;
    uint32_t wx;  // the two loaded words when it does not trap
    uint32_t wy;
  };
  const Case cs[] = {
      {0x20000, 0x30000, R, R, 0, 0, 0x1111u, 0x2222u},
      {0x20000, 0x30000, 0, R, 5, 0x30000, 0, 0},  // Y denied
      {0x20000, 0x30000, R, 0, 5, 0x20000, 0, 0},  // X denied
      {0x20000, 0x30000, 0, 0, 5, 0x20000, 0, 0},  // both: X first
      {0x20000, 0x30003, R, 0, 5, 0x20000, 0, 0},  // X denied before Y misaligned
      {0x20000, 0x30001, R, R, 4, 0x30001, 0, 0},  // Y misaligned
      {0x20001, 0x30000, 0, 0, 4, 0x20001, 0, 0},  // X misaligned first
      {0x20002, 0x30000, 0, 0, 5, 0x20002, 0, 0},  // X halfword aligned and denied
      {0x20000, 0x30002, R, 0, 5, 0x20000, 0, 0},  // X denied before Y
      {0x20002, 0x30002, R, R, 0, 0, 0x44440000u, 0x33330000u},  // both halfword aligned
  };
  for (const Case& k : cs) {
    Rig t;
    t.m.set_csr(0x305, 0x200);
    t.m.set_csr(ADDR0 + 0, napot(0, 4096));
    t.m.set_csr(ADDR0 + 1, napot(0x20000, 0x10000));
    t.m.set_csr(ADDR0 + 2, napot(0x30000, 0x10000));
    t.m.set_csr(CFG0, cfgb(NAPOT, X) | (cfgb(NAPOT, k.xperm) << 8) |
                          (cfgb(NAPOT, k.yperm) << 16));
    t.m.set_csr(0x810, k.ax);
    t.m.set_csr(0x811, k.ay);
    t.m.set_csr(0x818, 4);
    t.m.set_csr(0x819, 4);
    t.put32(0x20000, 0x1111u);
    t.put32(0x20004, 0x4444u);
    t.put32(0x30000, 0x2222u);
    t.put32(0x30004, 0x3333u);
    to_user(t, 0x40);
    t.put32(0x40, dl);
    const od_ref::Retire& r = t.step();
    CHECK_EQ(r.trap, k.cause != 0);
    if (k.cause != 0) {
      CHECK_EQ(r.trap_cause, k.cause);
      CHECK_EQ(r.trap_tval, k.tval);
      CHECK_EQ(r.ar_we, 0);
      CHECK_EQ(t.m.csr(0x810), k.ax);  // no pointer update
    } else {
      CHECK_EQ(r.gpr_wdata, k.wx);
      CHECK_EQ(r.gpr2_wdata, k.wy);
    }
  }
}

TEST_CASE(pmp_model_ar_mem_address) {
  // an address-register access checks its access address, not the updated pointer
  Rig t;
  t.m.set_csr(0x305, 0x200);
  t.m.set_csr(ADDR0 + 0, napot(0, 4096));
  t.m.set_csr(ADDR0 + 1, 0x20010 >> 2);
  t.m.set_csr(CFG0, cfgb(NAPOT, X) | (cfgb(NA4, R | W) << 8));
  t.m.set_csr(0x812, 0x20010);  // a2
  to_user(t, 0x40);
  t.at = 0x40;
  t.ops({dsp::arld(dsp::LW, 5, 2, dsp::POSTI, 1),     // [0x20010], a2 -> 0x20014: allowed
         dsp::arld(dsp::LW, 5, 2, dsp::PREI, -1),     // a2 -> 0x20010, [0x20010]: allowed
         dsp::arst(dsp::SW, 5, 2, dsp::IDXI, 1)});    // [0x20014]: denied
  const od_ref::Retire& a = t.step();
  CHECK(!a.trap);
  CHECK_EQ(a.ar_wdata[0], 0x20014u);
  CHECK(!t.step().trap);
  const od_ref::Retire& c = t.step();
  CHECK_EQ(c.trap_cause, 7);
  CHECK_EQ(c.trap_tval, 0x20014u);
}

TEST_CASE(pmp_model_config) {
  od_ref::Config c = npu_cfg();
  c.pmp_regions = 0;
  CHECK(!od_ref::config_ok(c));
  c.pmp_regions = 17;
  CHECK(!od_ref::config_ok(c));
  c.pmp_regions = 16;
  CHECK(od_ref::config_ok(c));
  Rig t;
  CHECK_EQ(t.m.pmp().regions(), 8u);
  CHECK(!t.m.set_pmp_regions(0));
  CHECK(t.m.set_pmp_regions(4));
  CHECK_EQ(t.m.pmp().regions(), 4u);
  CHECK(t.m.set_csr(ADDR0 + 4, 1));  // exists, reads 0
  CHECK_EQ(t.m.csr(ADDR0 + 4), 0u);
}
