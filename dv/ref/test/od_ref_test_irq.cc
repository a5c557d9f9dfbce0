// Interrupt entry and return, shadow stack, its CSR window and the core-local region
// (doc/trap.rst, Interrupt entry and return; doc/irq.rst, Register map). The events are given
// as the design would report them (StepIn); every expected value (PCs, CSR values, entry
// words, spilled words) is worked out by hand from the specification.
#include "od_ref_test.h"

using namespace odt;

namespace {

constexpr uint16_t MSTATUS = 0x300;
constexpr uint16_t MIE = 0x304;
constexpr uint16_t MTVEC = 0x305;
constexpr uint16_t MEPC = 0x341;
constexpr uint16_t MCAUSE = 0x342;
constexpr uint16_t MTVAL = 0x343;
constexpr uint16_t MIP = 0x344;
constexpr uint16_t ODLEVEL = 0x7C1;
constexpr uint16_t ODTHRESH = 0x7C2;
constexpr uint16_t ODSSCTL = 0x7C3;
constexpr uint16_t ODVTAB = 0x7C4;
constexpr uint16_t ODSSIDX = 0x7C5;
constexpr uint16_t ODSSDATA = 0x7C6;
constexpr uint32_t VTAB = 0x1000;     // vector table used by the tests
constexpr uint32_t HANDLERS = 0x400;  // handler of ID k at HANDLERS + 0x40 * k
constexpr uint32_t TRAPVEC = 0x800;   // mtvec: overflow and underflow handlers
constexpr uint32_t SWSTACK = 0x00020000u;

od_ref::StepIn entry(unsigned id, unsigned prio, bool ovf = false) {
  od_ref::StepIn s;
  s.intr_before = true;
  s.intr_ovf = ovf;
  s.intr_id = static_cast<uint8_t>(id);
  s.intr_prio = static_cast<uint8_t>(prio);
  return s;
}

od_ref::StepIn chain(unsigned id, unsigned prio) {
  od_ref::StepIn s;
  s.tail_chain = true;
  s.intr_id = static_cast<uint8_t>(id);
  s.intr_prio = static_cast<uint8_t>(prio);
  return s;
}

od_ref::Config sensor_cfg() {
  od_ref::Config c = npu_cfg();
  c.itcm_bytes = 8192;
  c.xdtcm_bytes = 4096;
  c.ydtcm_bytes = 4096;
  c.irq_sources = 16;
  c.shadow_depth = 2;
  return c;
}

uint32_t handler(unsigned id) { return HANDLERS + 0x40u * id; }

// Machine mode, MIE = 1, MPP = M, the external class enabled, the vector table at VTAB with a
// handler per ID (nop, nop, mret), main code of nops at 0.
void setup(Rig& t, unsigned nsrc) {
  CHECK(t.m.set_csr(MSTATUS, 0x1808));
  CHECK(t.m.set_csr(MIE, 0x800));
  CHECK(t.m.set_csr(MTVEC, TRAPVEC));
  CHECK(t.m.set_csr(ODVTAB, VTAB));
  for (unsigned a = 0; a < 0x40; a += 4) t.put32(a, rv::NOP);
  for (unsigned id = 0; id < nsrc && handler(id) + 8 < TRAPVEC; ++id) {
    t.put32(VTAB + 4 * id, handler(id));
    t.put32(handler(id), rv::NOP);
    t.put32(handler(id) + 4, rv::NOP);
    t.put32(handler(id) + 8, rv::MRET);
  }
}

// Overflow and underflow handler at TRAPVEC: dispatch on mcause, spill the oldest entry to the
// software stack at x7 (words 0..20 ascending), or fill the most recently spilled one.
void put_ss_handlers(Rig& t) {
  const uint32_t a = TRAPVEC;
  t.put32(a + 0x00, rv::csrr(10, MCAUSE));
  t.put32(a + 0x04, rv::addi(11, 0, 24));
  t.put32(a + 0x08, rv::b(8, 11, 10, 0));        // beq x10, x11, spill
  t.put32(a + 0x0C, rv::jal(0, 0x34));           // j fill (0x840)
  t.put32(a + 0x10, rv::addi(5, 0, 0));          // spill:
  t.put32(a + 0x14, rv::addi(8, 0, 21));
  t.put32(a + 0x18, rv::csrw(ODSSIDX, 5));       // loop:
  t.put32(a + 0x1C, rv::csrr(6, ODSSDATA));
  t.put32(a + 0x20, rv::sw(6, 7, 0));
  t.put32(a + 0x24, rv::addi(7, 7, 4));
  t.put32(a + 0x28, rv::addi(5, 5, 1));
  t.put32(a + 0x2C, rv::b(-20, 8, 5, 1));        // bne x5, x8, loop
  t.put32(a + 0x30, rv::lui(9, 0x01000));        // SPILL (bit 24)
  t.put32(a + 0x34, rv::csrrs(0, ODSSCTL, 9));   // set: EXC stays 1
  t.put32(a + 0x38, rv::MRET);
  t.put32(a + 0x40, rv::addi(5, 0, 20));         // fill:
  t.put32(a + 0x44, rv::addi(7, 7, -4));         // loop:
  t.put32(a + 0x48, rv::lw(6, 7, 0));
  t.put32(a + 0x4C, rv::csrw(ODSSIDX, 5));
  t.put32(a + 0x50, rv::csrw(ODSSDATA, 6));
  t.put32(a + 0x54, rv::addi(5, 5, -1));
  t.put32(a + 0x58, rv::b(-20, 0, 5, 5));        // bge x5, x0, loop
  t.put32(a + 0x5C, rv::lui(9, 0x02000));        // FILL (bit 25)
  t.put32(a + 0x60, rv::csrrs(0, ODSSCTL, 9));
  t.put32(a + 0x64, rv::MRET);
}

// Steps without events until the model is about to execute `pc` (at most n steps); every step
// must be free of event errors.
bool run_to(Rig& t, uint32_t pc, unsigned n = 400) {
  for (unsigned k = 0; k < n; ++k) {
    if (t.m.pc() == pc) return true;
    t.m.step(od_ref::StepIn());
    if (!t.m.event_error().empty()) return false;
  }
  return t.m.pc() == pc;
}

uint32_t window(Rig& t, unsigned w) {
  t.m.set_csr(ODSSIDX, w);
  return t.m.csr(ODSSDATA);
}

}  // namespace

TEST_CASE(irq_entry_saves_and_pop_restores) {
  Rig t;
  setup(t, 67);
  // DSP context of the interrupted program
  CHECK(t.m.set_csr(0x802, 0x100));  // lp0start
  CHECK(t.m.set_csr(0x803, 0x200));  // lp0end
  CHECK(t.m.set_csr(0x804, 7));      // lp0count
  CHECK(t.m.set_csr(0x809, 1));      // lock mode
  CHECK(t.m.set_csr(0x830, 0x12345678u));
  CHECK(t.m.set_csr(0x831, 0x9A));
  CHECK(t.m.set_csr(0x800, 0x3A5));  // static flags 0xA5, acc V flags 0011
  CHECK(t.m.set_csr(0x801, 0x8));    // V flag of x3
  t.put32(0, rv::addi(1, 0, 1));
  const uint32_t h = handler(5);
  t.put32(h, rv::csrr(10, MEPC));
  t.put32(h + 4, rv::addi(1, 0, 0));  // x1 = 0 in the handler, not restored
  t.put32(h + 8, rv::MRET);
  CHECK_EQ(t.step().next_pc, 4u);
  const od_ref::Retire& r = t.m.step(entry(5, 3));
  CHECK(t.m.event_error().empty());
  CHECK_EQ(r.pc, h);
  CHECK(r.intr_before);
  CHECK(!r.intr_ovf);
  CHECK_EQ(r.intr_id, 5);
  CHECK_EQ(r.intr_prio, 3);
  CHECK_EQ(r.gpr_wdata, 4u);  // mepc = return PC
  CHECK_EQ(t.m.csr(MCAUSE), 0x80000015u);  // 16 + 5
  CHECK_EQ(t.m.csr(ODLEVEL), 3u);
  CHECK_EQ(t.m.csr(MSTATUS), 0x1888u);     // MPP = M, MPIE = 1, MIE = 1
  CHECK_EQ(t.m.csr(ODSSCTL), 0x41u);       // one entry, depth 4
  CHECK_EQ(t.m.csr(0x804), 0u);            // loop counts cleared
  CHECK_EQ(t.m.csr(0x809), 0u);            // lock mode cleared
  CHECK_EQ(t.m.csr(0x802), 0x100u);        // start and end kept
  CHECK_EQ(t.m.csr(0x800), 0x3A5u);        // flags kept
  CHECK_EQ(t.m.csr(0x830), 0x12345678u);   // accumulators kept
  CHECK_EQ(t.m.priv(), od_ref::Model::PRIV_M);
  // The entry as the window shows it
  const uint32_t words[21] = {4,          0,          0,          0xA535B005u, 0x100, 0x200, 7,
                              0,          0,          0,          0x8,         0xFFFFFFFCu,
                              0,          0x12345678, 0x9A,       0,           0,     0,
                              0,          0,          0};
  for (unsigned w = 0; w < 21; ++w) CHECK_EQ(window(t, w), words[w]);
  CHECK_EQ(window(t, 21), 0u);
  CHECK_EQ(window(t, 31), 0u);
  t.step();  // x1 = 0
  const od_ref::Retire& m = t.step();  // MRET: pop
  CHECK(!m.trap);
  CHECK(!m.tail_chain);
  CHECK_EQ(m.next_pc, 4u);
  CHECK_EQ(t.m.pc(), 4u);
  CHECK_EQ(t.m.csr(MSTATUS), 0x1808u);  // MIE = 1, MPIE and MPP saved
  CHECK_EQ(t.m.csr(MEPC), 0u);
  CHECK_EQ(t.m.csr(MCAUSE), 0u);
  CHECK_EQ(t.m.csr(ODLEVEL), 0u);
  CHECK_EQ(t.m.csr(ODSSCTL), 0x40u);
  CHECK_EQ(t.m.csr(0x804), 7u);
  CHECK_EQ(t.m.csr(0x809), 1u);
  CHECK_EQ(t.m.csr(0x800), 0x3A5u);
  CHECK_EQ(t.m.csr(0x801), 0x8u);
  CHECK_EQ(t.m.acc(0), 0x9A12345678ull);
  // Z of x1 is the saved one (x1 was 1): a Z-predicated instruction on x1 is off although x1
  // now holds 0
  t.put32(4, dsp::simd(0, 0, 1, 0, 0, dsp::PD(dsp::DZ)));
  CHECK(t.step().pred_off);
  CHECK(t.m.event_error().empty());
}

TEST_CASE(irq_entry_from_user_mode_and_each_class) {
  Rig t;
  setup(t, 67);
  CHECK(t.m.set_csr(MIE, 0x888));
  t.put32(0, rv::MRET);  // standard MRET to user code at 0x10
  CHECK(t.m.set_csr(MEPC, 0x10));
  CHECK(t.m.set_csr(MSTATUS, 0x88));  // MPP = U, MPIE = 1
  CHECK_EQ(t.step().next_pc, 0x10u);
  CHECK_EQ(t.m.priv(), od_ref::Model::PRIV_U);
  CHECK_EQ(t.m.csr(MSTATUS), 0x88u);  // MIE = MPIE = 1, MPP = U
  t.put32(VTAB + 4 * 64, handler(1));  // bus error (ID N), external class
  t.put32(VTAB + 4 * 65, handler(2));  // timer
  t.put32(VTAB + 4 * 66, handler(3));  // software
  const od_ref::Retire& r = t.m.step(entry(64, 1));
  CHECK(t.m.event_error().empty());
  CHECK_EQ(r.pc, handler(1));
  CHECK_EQ(t.m.priv(), od_ref::Model::PRIV_M);
  CHECK_EQ(t.m.csr(MSTATUS), 0x88u);  // MPP = U (the interrupted privilege), MPIE = 1
  CHECK_EQ(t.m.csr(MCAUSE), 0x80000050u);  // 16 + 64
  CHECK_EQ(t.m.csr(MEPC), 0x10u);
  CHECK_EQ(window(t, 3), 0x00004040u);  // ID 64, level 0, priv U, MPIE 1, MPP U
  t.m.step(entry(65, 2));
  CHECK(t.m.event_error().empty());
  t.m.step(entry(66, 3));
  CHECK(t.m.event_error().empty());
  CHECK_EQ(t.m.csr(MCAUSE), 0x80000052u);
  CHECK_EQ(t.m.csr(ODSSCTL), 0x43u);
  CHECK(run_to(t, handler(3) + 8));
  t.step();  // pop into handler 2
  CHECK_EQ(t.m.pc(), handler(2) + 4);
  CHECK(run_to(t, handler(1) + 4));
  CHECK(run_to(t, handler(1) + 8));
  t.step();  // pop into user code
  CHECK_EQ(t.m.pc(), 0x10u);
  CHECK_EQ(t.m.priv(), od_ref::Model::PRIV_U);
  CHECK_EQ(t.m.csr(MSTATUS), 0x88u);
}

TEST_CASE(irq_illegal_entries_rejected) {
  struct Bad {
    const char* what;
    uint32_t mstatus;
    uint32_t mie;
    uint32_t level;
    uint32_t thresh;
    unsigned id;
    unsigned prio;
    bool ovf;
  };
  const Bad bad[] = {
      {"MIE = 0", 0x1800, 0x888, 0, 0, 3, 5, false},
      {"external class disabled", 0x1808, 0x088, 0, 0, 3, 5, false},
      {"bus error is external", 0x1808, 0x088, 0, 0, 64, 5, false},
      {"timer class disabled", 0x1808, 0x808, 0, 0, 65, 5, false},
      {"software class disabled", 0x1808, 0x880, 0, 0, 66, 5, false},
      {"priority equal to odlevel", 0x1808, 0x888, 5, 0, 3, 5, false},
      {"priority below odthresh", 0x1808, 0x888, 0, 6, 3, 5, false},
      {"priority equal to odthresh", 0x1808, 0x888, 0, 5, 3, 5, false},
      {"priority 0", 0x1808, 0x888, 0, 0, 3, 0, false},
      {"ECC corrected is external", 0x1808, 0x088, 0, 0, 67, 5, false},
      {"ECC uncorrectable is external", 0x1808, 0x088, 0, 0, 68, 5, false},
      {"no such ID", 0x1808, 0x888, 0, 0, 69, 5, false},
      {"overflow with a free stack", 0x1808, 0x888, 0, 0, 3, 5, true},
  };
  for (const Bad& b : bad) {
    Rig t;
    setup(t, 67);
    CHECK(t.m.set_csr(MSTATUS, b.mstatus));
    CHECK(t.m.set_csr(MIE, b.mie));
    CHECK(t.m.set_csr(ODLEVEL, b.level));
    CHECK(t.m.set_csr(ODTHRESH, b.thresh));
    t.m.step(entry(b.id, b.prio, b.ovf));
    if (t.m.event_error().empty()) std::printf("  not rejected: %s\n", b.what);
    CHECK(!t.m.event_error().empty());
    t.m.step(od_ref::StepIn());
    CHECK(t.m.event_error().empty());  // the error belongs to its step only
  }
  // The same ID again while in service
  Rig t;
  setup(t, 67);
  t.m.step(entry(3, 5));
  CHECK(t.m.event_error().empty());
  t.m.step(entry(3, 6));
  CHECK(!t.m.event_error().empty());
  CHECK_EQ(t.m.ss_count(), 2u);  // the illegal entry was still performed
  t.m.step(entry(4, 7));
  CHECK(t.m.event_error().empty());
  // An entry that finds the stack full (depth 2): the overflow trap was due
  Rig f(sensor_cfg());
  setup(f, 19);
  f.m.step(entry(3, 5));
  f.m.step(entry(4, 6));
  CHECK(f.m.event_error().empty());
  f.m.step(entry(5, 7));
  CHECK(!f.m.event_error().empty());
  // A legal entry at each limit: priority one above odlevel and odthresh
  Rig u;
  setup(u, 67);
  CHECK(u.m.set_csr(ODLEVEL, 4));
  CHECK(u.m.set_csr(ODTHRESH, 4));
  u.m.step(entry(0, 5));
  CHECK(u.m.event_error().empty());
  u.m.step(entry(63, 15));
  CHECK(u.m.event_error().empty());
}

// Nesting to depth + 2: two overflow traps with spills, then the returns with two underflow
// traps and fills, back to the interrupted program.
static void nest_depth_plus_2(const od_ref::Config& c) {
  Rig t(c);
  const unsigned d = c.shadow_depth;
  setup(t, c.irq_sources + 3);
  put_ss_handlers(t);
  t.m.set_gpr(7, SWSTACK);
  t.step();  // nop at 0
  // Entries 1..d, each after the first instruction of the previous handler
  for (unsigned k = 1; k <= d; ++k) {
    const od_ref::Retire& r = t.m.step(entry(k, k));
    CHECK(t.m.event_error().empty());
    CHECK_EQ(r.pc, handler(k));
    CHECK_EQ(t.m.csr(MEPC), k == 1 ? 4u : handler(k - 1) + 4);
    CHECK_EQ(t.m.csr(ODLEVEL), k);
  }
  CHECK_EQ(t.m.csr(ODSSCTL), (d << 4) | d);
  for (unsigned k = d + 1; k <= d + 2; ++k) {
    // Full: overflow trap at the interrupt point
    const od_ref::Retire& o = t.m.step(entry(k, k, true));
    CHECK(t.m.event_error().empty());
    CHECK(o.intr_before);
    CHECK(o.intr_ovf);
    CHECK_EQ(o.pc, TRAPVEC);
    CHECK_EQ(o.gpr_wdata, 24u);  // csrr x10, mcause
    CHECK_EQ(t.m.csr(MEPC), handler(k - 1) + 4);
    CHECK_EQ(t.m.csr(MTVAL), k);
    CHECK_EQ(t.m.csr(ODSSCTL), 0x10000u | (d << 4) | ((k - d - 1) << 8) | d);
    CHECK_EQ(t.m.csr(MSTATUS) & 0x88u, 0x80u);  // MIE = 0, MPIE = 1
    CHECK_EQ(t.m.csr(ODLEVEL), k - 1);          // unchanged
    CHECK(run_to(t, TRAPVEC + 0x38));
    CHECK_EQ(t.m.csr(ODSSCTL), 0x10000u | (d << 4) | ((k - d) << 8) | (d - 1));
    const od_ref::Retire& x = t.step();  // exception return
    CHECK(!x.trap);
    CHECK_EQ(x.next_pc, handler(k - 1) + 4);
    CHECK_EQ(t.m.csr(ODSSCTL), (d << 4) | ((k - d) << 8) | (d - 1));
    CHECK_EQ(t.m.csr(MSTATUS) & 0x8u, 0x8u);
    // Taken again, now with room
    const od_ref::Retire& r = t.m.step(entry(k, k));
    CHECK(t.m.event_error().empty());
    CHECK_EQ(r.pc, handler(k));
    CHECK_EQ(t.m.csr(ODSSCTL), (d << 4) | ((k - d) << 8) | d);
  }
  // The spilled entries: ID 1's (the program's context) and ID 2's (handler 1's context)
  CHECK_EQ(t.get32(SWSTACK + 0), 4u);
  CHECK_EQ(t.get32(SWSTACK + 4), 0u);
  CHECK_EQ(t.get32(SWSTACK + 8), 0u);
  CHECK_EQ(t.get32(SWSTACK + 12), 0x0001B001u);  // ID 1, level 0, priv M, MPIE 0, MPP M
  CHECK_EQ(t.get32(SWSTACK + 84), handler(1) + 4);
  CHECK_EQ(t.get32(SWSTACK + 88), 4u);
  CHECK_EQ(t.get32(SWSTACK + 92), 0x80000011u);
  CHECK_EQ(t.get32(SWSTACK + 96), 0x0001F102u);  // ID 2, level 1, priv M, MPIE 1, MPP M
  CHECK_EQ(t.m.gpr(7), SWSTACK + 168);
  // Returns: handlers d+2 .. 3 pop
  for (unsigned k = d + 2; k >= 3; --k) {
    CHECK(run_to(t, handler(k) + 8));
    const od_ref::Retire& m = t.step();
    CHECK(!m.trap);
    CHECK_EQ(m.next_pc, handler(k - 1) + 4);
    CHECK_EQ(t.m.csr(ODLEVEL), k - 1);
  }
  CHECK_EQ(t.m.csr(ODSSCTL), (d << 4) | (2u << 8));
  for (unsigned k = 2; k >= 1; --k) {
    CHECK(run_to(t, handler(k) + 8));
    const od_ref::Retire& u = t.step();  // underflow: EXC = 0, no entry, spilled ones
    CHECK(u.trap);
    CHECK_EQ(u.trap_cause, 25);
    CHECK_EQ(u.trap_tval, 0u);
    CHECK_EQ(u.next_pc, TRAPVEC);
    CHECK_EQ(t.m.csr(MEPC), handler(k) + 8);
    CHECK_EQ(t.m.csr(ODSSCTL), 0x10000u | (d << 4) | (k << 8));
    CHECK(run_to(t, TRAPVEC + 0x64));
    CHECK_EQ(t.m.csr(ODSSCTL), 0x10000u | (d << 4) | ((k - 1) << 8) | 1u);
    CHECK_EQ(window(t, 0), k == 2 ? handler(1) + 4 : 4u);
    CHECK_EQ(window(t, 3), k == 2 ? 0x0001F102u : 0x0001B001u);
    const od_ref::Retire& x = t.step();  // exception return to the MRET
    CHECK_EQ(x.next_pc, handler(k) + 8);
    const od_ref::Retire& m = t.step();  // the MRET pops
    CHECK(!m.trap);
    CHECK_EQ(m.next_pc, k == 2 ? handler(1) + 4 : 4u);
    CHECK_EQ(t.m.csr(ODLEVEL), k - 1);
  }
  CHECK_EQ(t.m.csr(ODSSCTL), d << 4);
  CHECK_EQ(t.m.csr(MSTATUS), 0x1808u);
  CHECK_EQ(t.m.csr(MEPC), 0u);
  CHECK_EQ(t.m.csr(MCAUSE), 0u);
  CHECK_EQ(t.m.gpr(7), SWSTACK);
  CHECK_EQ(t.m.pc(), 4u);
}

TEST_CASE(irq_nesting_depth_plus_2_npu) { nest_depth_plus_2(npu_cfg()); }
TEST_CASE(irq_nesting_depth_plus_2_sensor) { nest_depth_plus_2(sensor_cfg()); }

TEST_CASE(irq_tail_chain) {
  Rig t;
  setup(t, 67);
  t.step();
  t.m.step(entry(5, 3));  // handler 5's first nop
  t.step();               // its second nop
  const od_ref::Retire& c = t.m.step(chain(7, 2));  // above the saved level 0, below odlevel 3
  CHECK(t.m.event_error().empty());
  CHECK(!c.trap);
  CHECK(c.tail_chain);
  CHECK_EQ(c.intr_id, 7);
  CHECK_EQ(c.intr_prio, 2);
  CHECK_EQ(c.next_pc, handler(7));
  CHECK_EQ(t.m.csr(MCAUSE), 0x80000017u);
  CHECK_EQ(t.m.csr(ODLEVEL), 2u);
  CHECK_EQ(t.m.csr(MEPC), 4u);             // unchanged
  CHECK_EQ(t.m.csr(MSTATUS), 0x1888u);     // unchanged
  CHECK_EQ(t.m.csr(ODSSCTL), 0x41u);       // no pop, no push
  CHECK_EQ(window(t, 3), 0x0001B007u);     // the entry's ID is 7, the rest unchanged
  CHECK_EQ(window(t, 0), 4u);
  CHECK(run_to(t, handler(7) + 8));
  const od_ref::Retire& m = t.step();
  CHECK_EQ(m.next_pc, 4u);
  CHECK_EQ(t.m.csr(ODLEVEL), 0u);
  CHECK_EQ(t.m.csr(ODSSCTL), 0x40u);
}

TEST_CASE(irq_tail_chain_illegal) {
  // Nested: the top entry of ID 6 saved level 3 (handler 5's)
  struct Bad {
    const char* what;
    unsigned id;
    unsigned prio;
    uint32_t thresh;
    uint32_t mie;
  };
  const Bad bad[] = {
      {"not above the saved level", 7, 3, 0, 0x888},
      {"not above odthresh", 7, 4, 4, 0x888},
      {"timer class disabled", 65, 9, 0, 0x808},
      {"in service", 5, 9, 0, 0x888},
      {"the returning source", 6, 9, 0, 0x888},
      {"no such ID", 70, 9, 0, 0x888},
  };
  for (const Bad& b : bad) {
    Rig t;
    setup(t, 67);
    t.step();
    t.m.step(entry(5, 3));
    t.m.step(entry(6, 6));
    CHECK(t.m.set_csr(ODTHRESH, b.thresh));
    CHECK(t.m.set_csr(MIE, b.mie));
    t.step();
    t.m.step(chain(b.id, b.prio));
    if (t.m.event_error().empty()) std::printf("  not rejected: %s\n", b.what);
    CHECK(!t.m.event_error().empty());
  }
  // Legal at the limit: one above the saved level
  Rig t;
  setup(t, 67);
  t.step();
  t.m.step(entry(5, 3));
  t.m.step(entry(6, 6));
  t.step();
  t.m.step(chain(7, 4));
  CHECK(t.m.event_error().empty());
  CHECK_EQ(t.m.csr(ODLEVEL), 4u);
  // A chain reported on a record that is not an interrupt return
  Rig u;
  setup(u, 67);
  u.m.step(chain(7, 4));  // a nop
  CHECK(!u.m.event_error().empty());
  Rig v;
  setup(v, 67);
  v.put32(0, rv::MRET);  // no hardware entry: a standard MRET
  v.m.step(chain(7, 4));
  CHECK(!v.m.event_error().empty());
  Rig w;
  setup(w, 67);
  w.put32(0, rv::NOP);
  w.m.step(entry(5, 3));
  od_ref::StepIn both = entry(6, 6);
  both.tail_chain = true;
  w.put32(handler(6), rv::MRET);
  w.m.step(both);
  CHECK(!w.m.event_error().empty());
}

TEST_CASE(irq_mret_kinds) {
  // Exception return: ECALL sets EXC, its MRET clears it (no pop although an entry exists)
  Rig t;
  setup(t, 67);
  t.step();
  t.m.step(entry(5, 3));
  t.put32(handler(5) + 4, rv::ECALL);
  t.put32(TRAPVEC, rv::MRET);
  const od_ref::Retire& e = t.step();
  CHECK(e.trap);
  CHECK_EQ(e.trap_cause, 11);
  CHECK_EQ(t.m.csr(ODSSCTL), 0x10041u);
  CHECK_EQ(t.m.csr(MSTATUS), 0x1880u);  // MIE 0, MPIE 1, MPP M
  const od_ref::Retire& x = t.step();
  CHECK_EQ(x.next_pc, handler(5) + 4);  // mepc: the ECALL
  CHECK_EQ(t.m.csr(ODSSCTL), 0x41u);
  CHECK_EQ(t.m.csr(MSTATUS), 0x0088u);  // MIE <- MPIE, MPIE <- 1, MPP <- U
  CHECK_EQ(t.m.csr(ODLEVEL), 3u);
  // Standard MRET: EXC = 0, nothing in the stack, nothing spilled
  Rig s;
  setup(s, 67);
  s.put32(0, rv::MRET);
  CHECK(s.m.set_csr(MEPC, 0x20));
  CHECK(s.m.set_csr(MSTATUS, 0x0080));  // MPP = U, MPIE = 1
  const od_ref::Retire& m = s.step();
  CHECK(!m.trap);
  CHECK_EQ(m.next_pc, 0x20u);
  CHECK_EQ(s.m.priv(), od_ref::Model::PRIV_U);
  CHECK_EQ(s.m.csr(MSTATUS), 0x0088u);
  // Underflow: the only entry spilled by software
  Rig u;
  setup(u, 67);
  u.step();
  u.m.step(entry(5, 3));
  u.m.set_gpr(9, 0x01000000u);
  u.put32(handler(5) + 4, rv::csrrs(0, ODSSCTL, 9));  // SPILL
  const od_ref::Retire& sp = u.step();
  CHECK(sp.csr_we);
  CHECK_EQ(sp.csr_addr, ODSSCTL);
  CHECK_EQ(sp.csr_wdata, 0x140u);  // value read back: no entry, one spilled
  const od_ref::Retire& uf = u.step();
  CHECK(uf.trap);
  CHECK_EQ(uf.trap_cause, 25);
  CHECK_EQ(uf.trap_tval, 0u);
  CHECK_EQ(u.m.csr(MEPC), handler(5) + 8);
  CHECK_EQ(u.m.csr(MCAUSE), 25u);
  CHECK_EQ(u.m.csr(ODSSCTL), 0x10140u);
  // Interrupt taken in an exception handler that enabled MIE: EXC is saved and restored
  Rig n;
  setup(n, 67);
  n.put32(0, rv::ECALL);
  n.put32(TRAPVEC, rv::csrrwi(0, MSTATUS, 8));  // MIE = 1 (MPP, MPIE = 0)
  n.put32(TRAPVEC + 4, rv::NOP);
  n.put32(TRAPVEC + 8, rv::MRET);
  n.step();
  n.step();
  CHECK_EQ(n.m.csr(ODSSCTL), 0x10040u);
  n.m.step(entry(5, 3));
  CHECK(n.m.event_error().empty());
  CHECK_EQ(n.m.csr(ODSSCTL), 0x41u);  // EXC cleared by the entry
  CHECK_EQ(window(n, 3), 0x00023005u);  // ID 5, priv M, MPIE 0, MPP U, EXC 1
  CHECK(run_to(n, handler(5) + 8));
  CHECK_EQ(n.step().next_pc, TRAPVEC + 4);  // pop
  CHECK_EQ(n.m.csr(ODSSCTL), 0x10040u);
  CHECK(run_to(n, TRAPVEC + 8));
  CHECK_EQ(n.step().next_pc, 0u);  // exception return to the ECALL (mepc)
  CHECK_EQ(n.m.csr(ODSSCTL), 0x40u);
}

TEST_CASE(irq_window_csrs) {
  Rig t;
  CHECK_EQ(t.m.csr(ODSSCTL), 0x40u);
  CHECK_EQ(t.m.csr(ODVTAB), 0u);  // the ITCM base
  CHECK(t.m.set_csr(ODVTAB, 0xFFFFFFFFu));
  CHECK_EQ(t.m.csr(ODVTAB), 0xFE00u);
  CHECK(t.m.set_csr(ODVTAB, 0x12345u));
  CHECK_EQ(t.m.csr(ODVTAB), 0x2200u);
  CHECK(t.m.set_csr(ODLEVEL, 0xFFu));
  CHECK_EQ(t.m.csr(ODLEVEL), 0xFu);
  CHECK(t.m.set_csr(ODTHRESH, 0x13u));
  CHECK_EQ(t.m.csr(ODTHRESH), 0x3u);
  CHECK(t.m.set_csr(ODSSIDX, 0xFFu));
  CHECK_EQ(t.m.csr(ODSSIDX), 0x1Fu);
  CHECK_EQ(t.m.csr(ODSSDATA), 0u);
  CHECK(t.m.set_csr(MCAUSE, 0xFFFFFFFFu));
  CHECK_EQ(t.m.csr(MCAUSE), 0x8000007Fu);
  // Read-only fields ignore writes; EXC is read/write; SPILL with no entry is ignored
  CHECK(t.m.set_csr(ODSSCTL, 0x0001FFFFu));
  CHECK_EQ(t.m.csr(ODSSCTL), 0x10040u);
  CHECK(t.m.set_csr(ODSSCTL, 0x01000000u));
  CHECK_EQ(t.m.csr(ODSSCTL), 0x40u);
  // Staging words keep the bits of their registers; FILL inserts the staging entry
  const uint32_t ones = 0xFFFFFFFFu;
  for (unsigned w = 0; w < 21; ++w) {
    CHECK(t.m.set_csr(ODSSIDX, w));
    CHECK(t.m.set_csr(ODSSDATA, ones));
  }
  CHECK(t.m.set_csr(ODSSIDX, 25));
  CHECK(t.m.set_csr(ODSSDATA, 0));  // index above 20: ignored
  CHECK(t.m.set_csr(ODSSCTL, 0x03000000u));  // both commands: nothing
  CHECK_EQ(t.m.csr(ODSSCTL), 0x40u);
  CHECK(t.m.set_csr(ODSSCTL, 0x02000000u));  // FILL; spilled stays 0
  CHECK_EQ(t.m.csr(ODSSCTL), 0x41u);
  const uint32_t masks[21] = {0xFFFFFFFEu, 0xFFFFFFFEu, 0x8000007Fu, 0xFFF7FF7Fu, 0xFFFFFFFEu,
                              0xFFFFFFFEu, ones,        0xFFFFFFFEu, 0xFFFFFFFEu, ones,
                              0xFFFFFFFEu, 0xFFFFFFFEu, 0xFFFFFFFEu, ones,        0xFFu,
                              ones,        0xFFu,       ones,        0xFFu,       ones,
                              0xFFu};
  for (unsigned w = 0; w < 21; ++w) CHECK_EQ(window(t, w), masks[w]);
  // The csr_wdata of an odssdata write is the read-back (the oldest entry), not the staging
  t.m.set_gpr(1, 0x55u);
  t.op(rv::csrw(ODSSIDX, 0));
  t.op(rv::csrw(ODSSDATA, 1));
  t.step();
  const od_ref::Retire& r = t.step();
  CHECK(r.csr_we);
  CHECK_EQ(r.csr_wdata, 0xFFFFFFFEu);
  // FILL when full is ignored (depth 2)
  Rig s(sensor_cfg());
  CHECK_EQ(s.m.csr(ODSSCTL), 0x20u);
  CHECK(s.m.set_csr(ODSSCTL, 0x02000000u));
  CHECK(s.m.set_csr(ODSSCTL, 0x02000000u));
  CHECK(s.m.set_csr(ODSSCTL, 0x02000000u));
  CHECK_EQ(s.m.csr(ODSSCTL), 0x22u);
  CHECK(s.m.set_csr(ODVTAB, 0xFFFFFFFFu));
  CHECK_EQ(s.m.csr(ODVTAB), 0x1E00u);  // 8 KB ITCM
  // mip: the design's pending bits, other bits 0
  Rig p;
  p.op(rv::csrr(5, MIP));
  od_ref::StepIn in;
  in.csr_rdata = 0xFFFFu;
  CHECK_EQ(p.m.step(in).gpr_wdata, 0x888u);
  // The custom machine CSRs are illegal in user mode (PMP entry 0 over the whole space, R W X,
  // so that user mode may fetch)
  Rig u;
  u.put32(0, rv::MRET);
  u.put32(4, rv::csrr(5, ODLEVEL));
  CHECK(u.m.set_csr(0x3B0, 0xFFFFFFFFu));
  CHECK(u.m.set_csr(0x3A0, 0x1Fu));
  CHECK(u.m.set_csr(MEPC, 4));
  CHECK(u.m.set_csr(MSTATUS, 0));
  u.step();
  const od_ref::Retire& ill = u.step();
  CHECK(ill.trap);
  CHECK_EQ(ill.trap_cause, 2);
}

TEST_CASE(periph_map_decode) {
  struct A {
    uint32_t off;
    bool npu;
    bool sensor;
  };
  const A map[] = {
      {0x0000, true, true},    {0x0048, true, true},    {0x0050, true, true},
      {0x0054, true, false},   {0x0110, true, false},   {0x0114, false, false},
      {0x03FC, false, false},  {0x0400, true, true},    {0x0450, true, true},
      {0x0454, true, false},   {0x0510, true, false},   {0x0514, false, false},
      {0x0800, true, true},
      {0x0804, true, false},   {0x0808, true, false},   {0x080C, false, false},
      {0x0880, true, true},    {0x0888, true, false},   {0x088C, false, false},
      {0x0900, true, true},    {0x0908, true, false},   {0x090C, false, false},
      {0x0C00, true, true},    {0x0C04, true, true},    {0x0C08, false, false},
      {0x1000, true, true},    {0x1004, true, true},    {0x1008, false, false},
      {0x2000, true, true},    {0x2004, false, false},  {0x2008, true, true},
      {0x200C, true, true},    {0x2010, true, true},    {0x2014, true, true},
      {0x2018, false, false},  {0x3000, true, true},    {0x3004, false, false},
      {0x0C03, true, true},    {0x4000, false, false},  {0xFFFC, false, false},
      // ECC registers of doc/irq.rst (0x3100 to 0x3138) and the holes between them
      {0x3100, true, true},    {0x3104, true, true},    {0x3108, true, true},
      {0x310C, false, false},  {0x3110, true, true},    {0x3114, true, true},
      {0x3118, true, true},    {0x311C, false, false},  {0x3120, true, true},
      {0x3124, true, true},    {0x3128, false, false},  {0x312C, false, false},
      {0x3130, true, true},    {0x3134, true, true},    {0x3138, true, true},
      {0x313C, false, false},  {0x31FC, false, false},
  };
  Rig n;
  Rig s(sensor_cfg());
  for (const A& a : map) {
    if (n.m.periph_mapped(0x00040000u + a.off) != a.npu) std::printf("  npu 0x%04x\n", a.off);
    if (s.m.periph_mapped(0x00040000u + a.off) != a.sensor) std::printf("  sensor 0x%04x\n", a.off);
    CHECK_EQ(n.m.periph_mapped(0x00040000u + a.off), a.npu);
    CHECK_EQ(s.m.periph_mapped(0x00040000u + a.off), a.sensor);
  }
}

TEST_CASE(periph_loads_and_stores) {
  Rig t;
  t.m.set_csr(MTVEC, TRAPVEC);
  t.m.set_gpr(1, 0x00040C04u);  // CAND: changes with time, the design's value is taken
  t.m.set_gpr(2, 0x00042000u);  // MSIP
  t.m.set_gpr(3, 0x00040F00u);  // not a register
  t.m.set_gpr(4, 0x0BADF00Du);
  t.ops({rv::lw(5, 1, 0), rv::i(3, 1, 0, 6, 0x03), rv::i(3, 1, 4, 6, 0x03),
         rv::i(2, 1, 1, 6, 0x03), rv::i(2, 1, 5, 6, 0x03), rv::sw(4, 2, 0),
         rv::s(1, 4, 2, 0, 0x23), rv::lw(5, 3, 0), rv::sw(4, 3, 0), rv::lw(5, 1, 2)});
  const uint32_t dut[] = {0x02104313u, 0x12345680u, 0x12345680u, 0x00008001u, 0x00008001u};
  const uint32_t exp[] = {0x02104313u, 0xFFFFFF80u, 0x80u, 0xFFFF8001u, 0x8001u};
  const uint32_t addr[] = {0x00040C04u, 0x00040C07u, 0x00040C07u, 0x00040C06u, 0x00040C06u};
  const uint8_t size[] = {2, 0, 0, 1, 1};
  for (unsigned k = 0; k < 5; ++k) {
    od_ref::StepIn in;
    in.load_rdata = dut[k];
    const od_ref::Retire& r = t.m.step(in);
    CHECK(!r.trap);
    CHECK_EQ(r.mem[0].kind, od_ref::MEMK_LOAD);
    CHECK_EQ(r.mem[0].addr, addr[k]);
    CHECK_EQ(r.mem[0].size, size[k]);
    CHECK_EQ(r.mem[0].rdata, exp[k]);
    CHECK_EQ(r.gpr_wdata, exp[k]);
  }
  const od_ref::Retire& st = t.step();  // sw to MSIP: a store, the model's memory unchanged
  CHECK(!st.trap);
  CHECK_EQ(st.mem[0].kind, od_ref::MEMK_STORE);
  CHECK_EQ(st.mem[0].addr, 0x00042000u);
  CHECK_EQ(st.mem[0].wdata, 0x0BADF00Du);
  CHECK_EQ(t.get32(0x00042000u), 0u);
  const od_ref::Retire& sb = t.step();  // sb to MSIP + 1
  CHECK(!sb.trap);
  CHECK_EQ(sb.mem[0].wdata, 0x0Du);
  CHECK_EQ(t.get32(0x00042000u), 0u);
  const uint8_t causes[] = {5, 7, 4};
  const uint32_t tvals[] = {0x00040F00u, 0x00040F00u, 0x00040C06u};
  for (unsigned k = 0; k < 3; ++k) {
    t.m.set_csr(MTVEC, 4u * (8 + k));  // handler = next instruction
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, causes[k]);
    CHECK_EQ(r.trap_tval, tvals[k]);
    CHECK_EQ(r.mem[0].kind, od_ref::MEMK_NONE);
  }
  // The test bench's byte writes into the region are dropped too
  t.m.write_byte(0x00040004u, 0x5A);
  CHECK_EQ(t.m.read_byte(0x00040004u), 0u);
  // Address-register loads reach the region like RV loads; the dual load does not
  Rig a;
  a.m.set_csr(0x810, 0x00042010u);  // a0 = MTIME low
  a.m.set_csr(0x811, 0x00030000u);
  a.op(dsp::arld(dsp::LW, 5, 0, dsp::POSTI, 1));
  od_ref::StepIn in;
  in.load_rdata = 0x000F4240u;
  const od_ref::Retire& r = a.m.step(in);
  CHECK(!r.trap);
  CHECK_EQ(r.gpr_wdata, 0x000F4240u);
  CHECK_EQ(r.ar_wdata[0], 0x00042014u);
  a.m.set_csr(0x810, 0x00040000u);
  a.m.set_csr(MTVEC, 0x100);
  a.op(dsp::dload(5, 6, 0, 1));
  CHECK_EQ(a.step().trap_cause, 5);
}

TEST_CASE(irq_vector_read_and_odvtab) {
  // The handler address is the word at {odvtab[31:9], ID, 00}; bit 0 of the word is dropped
  Rig t;
  setup(t, 67);
  CHECK(t.m.set_csr(ODVTAB, 0x2000));
  t.put32(0x2000 + 4 * 66, 0x00000601u);
  t.put32(0x600, rv::NOP);
  CHECK(t.m.set_csr(MIE, 0x008));  // software class only
  const od_ref::Retire& r = t.m.step(entry(66, 1));
  CHECK(t.m.event_error().empty());
  CHECK_EQ(r.pc, 0x600u);
}

TEST_CASE(axi_bus_error_from_design) {
  // A bus error of an AXI load or fetch is known only to the design: the model takes its trap
  // when it names the model's own access in AXI space, and ignores it anywhere else.
  od_ref::Config c = npu_cfg();
  c.axi_data = true;
  c.axi_fetch = true;
  Rig t(c);
  t.m.set_csr(MTVEC, 0x100);
  t.m.set_gpr(1, 0x80001040u);
  t.m.set_gpr(2, 0x00020000u);
  t.ops({rv::lw(5, 1, 0), rv::lw(5, 1, 0), rv::lw(5, 2, 0), rv::sw(5, 1, 0)});
  od_ref::StepIn bad;
  bad.dut_trap = true;
  bad.dut_cause = 5;
  bad.dut_tval = 0x80001040u;
  const od_ref::Retire& r = t.m.step(bad);
  CHECK(r.trap);
  CHECK_EQ(r.trap_cause, 5);
  CHECK_EQ(r.trap_tval, 0x80001040u);
  CHECK_EQ(t.m.csr(MTVAL), 0x80001040u);
  CHECK_EQ(t.m.pc(), 0x100u);
  // Another tval, a TCM load and a store ignore the design's trap
  Rig u(c);
  u.m.set_gpr(1, 0x80001040u);
  u.m.set_gpr(2, 0x00020000u);
  u.ops({rv::lw(5, 1, 0), rv::lw(5, 2, 0), rv::sw(5, 1, 0)});
  od_ref::StepIn other = bad;
  other.dut_tval = 0x80001044u;
  CHECK(!u.m.step(other).trap);
  od_ref::StepIn tcm = bad;
  tcm.dut_tval = 0x00020000u;
  CHECK(!u.m.step(tcm).trap);
  od_ref::StepIn st = bad;
  st.dut_cause = 7;
  CHECK(!u.m.step(st).trap);  // write errors are imprecise: never a store fault
  // Fetch from AXI space
  Rig f(c);
  f.m.set_gpr(3, 0x10000000u);
  f.op(rv::jalr(0, 3, 0));
  f.put32(0x10000000u, rv::NOP);
  f.m.set_csr(MTVEC, 0x100);
  f.step();
  od_ref::StepIn fe;
  fe.dut_trap = true;
  fe.dut_cause = 1;
  fe.dut_tval = 0x10000000u;
  const od_ref::Retire& x = f.m.step(fe);
  CHECK(x.trap);
  CHECK_EQ(x.trap_cause, 1);
  CHECK_EQ(x.trap_tval, 0x10000000u);
  CHECK_EQ(x.raw, 0u);
}

TEST_CASE(periph_known_registers) {
  // INFO is a constant and MSIP changes only by stores: the model predicts both and ignores
  // the design's load data for them.
  Rig n;
  n.m.set_gpr(1, 0x00040C00u);
  n.m.set_gpr(2, 0x00042000u);
  n.m.set_gpr(3, 1);
  n.ops({rv::lw(5, 1, 0), rv::i(1, 1, 4, 6, 0x03), rv::i(2, 1, 5, 6, 0x03), rv::lw(5, 2, 0),
         rv::sw(3, 2, 0), rv::lw(5, 2, 0), rv::s(1, 0, 2, 0, 0x23), rv::lw(5, 2, 0),
         rv::s(0, 0, 2, 0, 0x23), rv::lw(5, 2, 0), rv::s(0, 3, 2, 1, 0x23),
         rv::i(0, 2, 4, 5, 0x03)});
  od_ref::StepIn junk;
  junk.load_rdata = 0xDEADBEEFu;
  CHECK_EQ(n.m.step(junk).gpr_wdata, 0x02104045u);  // NSRC 69, N 64, 16 bits, latency 2
  CHECK_EQ(n.m.step(junk).gpr_wdata, 0x40u);        // lbu INFO + 1
  CHECK_EQ(n.m.step(junk).gpr_wdata, 0x0210u);      // lhu INFO + 2
  CHECK_EQ(n.m.step(junk).gpr_wdata, 0u);           // MSIP after reset
  n.m.step(junk);                                   // sw 1 to MSIP
  CHECK_EQ(n.m.step(junk).gpr_wdata, 1u);
  n.m.step(junk);                                   // sb 0 to MSIP + 1: bit 0 kept
  CHECK_EQ(n.m.step(junk).gpr_wdata, 1u);
  n.m.step(junk);                                   // sb 0 to MSIP
  CHECK_EQ(n.m.step(junk).gpr_wdata, 0u);
  n.m.step(junk);                                   // sh 1 to MSIP
  CHECK_EQ(n.m.step(junk).gpr_wdata, 1u);           // lbu MSIP
  Rig s(sensor_cfg());
  s.m.set_gpr(1, 0x00040C00u);
  s.op(rv::lw(5, 1, 0));
  CHECK_EQ(s.m.step(junk).gpr_wdata, 0x02101015u);  // NSRC 21, N 16
}
