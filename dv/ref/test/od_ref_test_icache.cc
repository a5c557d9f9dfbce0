// Instruction cache in the reference model (doc/icache.rst, Register and CSR map, Event
// counters): the machine CSRs 0x7C8 to 0x7CD (reset values, write masks, the write-only
// maintenance CSRs reading 0, the design's PFBUSY and FILLBUSY), the reserved 0x7CE and 0x7CF,
// user-mode access, the event counters 10 to 13 with their mcounteren and mcountinhibit bits,
// the core-local registers 0x3200 to 0x3210 (ICINFO of both configurations, ICINJ fields, the
// design's counters, err for the rest of the window), and a configuration without the cache.
#include "od_ref_test.h"

namespace {
using odt::Rig;
namespace rv = odt::rv;

constexpr uint32_t kPer = 0x00040000u;
constexpr unsigned kCtl = 0x7C8;
constexpr unsigned kInva = 0x7C9;
constexpr unsigned kInvl = 0x7CA;
constexpr unsigned kPf = 0x7CB;
constexpr unsigned kNcb = 0x7CC;
constexpr unsigned kNcm = 0x7CD;

od_ref::Config ic_cfg(uint32_t bytes = 16384) {
  od_ref::Config c = odt::npu_cfg();
  c.icache_bytes = bytes;
  return c;
}

od_ref::Retire step_in(Rig& t, uint32_t csr_rdata, uint32_t load_rdata = 0) {
  od_ref::StepIn in;
  in.csr_rdata = csr_rdata;
  in.load_rdata = load_rdata;
  return t.m.step(in);
}

TEST_CASE(icache_csr_reset_and_masks) {
  Rig t(ic_cfg());
  CHECK_EQ(t.m.csr(kCtl), 0x34u);  // PCHK, ALLOC = 11
  CHECK_EQ(t.m.csr(kNcb), 0u);
  CHECK_EQ(t.m.csr(kNcm), 0u);
  t.m.set_gpr(1, 0xFFFFFFFFu);
  // csrrw x5, odicctl, x1: old value 0x34 (the design reads no busy bit), read-back 0x337
  t.op(rv::csrrw(5, kCtl, 1));
  od_ref::Retire r = step_in(t, 0x34u);
  CHECK(!r.trap);
  CHECK_EQ(r.gpr_wdata, 0x34u);
  CHECK(r.csr_we);
  CHECK_EQ(r.csr_wdata, 0x337u);
  // the read-only PFBUSY and FILLBUSY are the design's
  t.op(rv::csrr(6, kCtl));
  r = step_in(t, 0x30337u);
  CHECK_EQ(r.gpr_wdata, 0x30337u);
  t.op(rv::csrr(6, kCtl));
  r = step_in(t, 0x10337u);
  CHECK_EQ(r.gpr_wdata, 0x10337u);
  // a write of the busy bits is ignored; the read-back carries the design's
  t.m.set_gpr(2, 0x30000u | 0x1u);
  t.op(rv::csrrw(0, kCtl, 2));
  r = step_in(t, 0x20001u);  // rd = x0: the design's read-back
  CHECK_EQ(r.csr_wdata, 0x20001u);
  CHECK_EQ(t.m.csr(kCtl), 0x1u);
  // non-cacheable window: base [31:5] and enable [0]; mask [31:5]
  t.op(rv::csrrw(0, kNcb, 1));
  r = step_in(t, 0);
  CHECK_EQ(r.csr_wdata, 0xFFFFFFE1u);
  t.op(rv::csrrw(0, kNcm, 1));
  r = step_in(t, 0);
  CHECK_EQ(r.csr_wdata, 0xFFFFFFE0u);
  CHECK_EQ(t.m.csr(kNcb), 0xFFFFFFE1u);
  CHECK_EQ(t.m.csr(kNcm), 0xFFFFFFE0u);
}

TEST_CASE(icache_csr_maintenance_write_only) {
  for (unsigned a : {kInva, kInvl, kPf}) {
    Rig t(ic_cfg());
    t.m.set_gpr(1, 0x80001234u);
    t.op(rv::csrrw(5, a, 1));
    od_ref::Retire r = t.step();
    CHECK(!r.trap);
    CHECK_EQ(r.gpr_wdata, 0u);
    CHECK(r.csr_we);
    CHECK_EQ(r.csr_wdata, 0u);
    t.op(rv::csrr(6, a));
    r = t.step();
    CHECK(!r.trap);
    CHECK(!r.csr_we);
    CHECK_EQ(r.gpr_wdata, 0u);
    CHECK_EQ(t.m.csr(a), 0u);
  }
}

TEST_CASE(icache_csr_legality) {
  // 0x7CE and 0x7CF are reserved with the cache; every cache CSR is illegal without it
  {
    Rig t(ic_cfg());
    for (unsigned a : {0x7CEu, 0x7CFu}) {
      t.op(rv::csrr(5, a));
      const od_ref::Retire& r = t.step();
      CHECK(r.trap);
      CHECK_EQ(r.trap_cause, 2);
    }
    CHECK_EQ(t.m.dbg_csr_access(kCtl, true), od_ref::Model::DBG_CSR_OK);
    CHECK_EQ(t.m.dbg_csr_access(0x7CE, false), od_ref::Model::DBG_CSR_ILLEGAL);
    CHECK(t.m.dbg_csr_predicted(kCtl));
  }
  {
    Rig t;  // icache_bytes = 0
    for (unsigned a = kCtl; a <= kNcm; ++a) {
      t.op(rv::csrr(5, a));
      const od_ref::Retire& r = t.step();
      CHECK(r.trap);
      CHECK_EQ(r.trap_cause, 2);
    }
    CHECK_EQ(t.m.dbg_csr_access(kCtl, false), od_ref::Model::DBG_CSR_ILLEGAL);
  }
  // machine CSRs: illegal in user mode
  for (unsigned a = kCtl; a <= kNcm; ++a) {
    Rig u(ic_cfg());
    u.m.set_csr(0x305, 0x100);
    u.m.set_csr(0x300, 0);
    odt::pmp_allow_all(u.m);
    u.put32(0x0, rv::MRET);
    u.put32(0x4, rv::csrr(5, a));
    u.m.set_csr(0x341, 0x4);
    u.step();
    const od_ref::Retire& r = u.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
  }
}

TEST_CASE(icache_event_counters) {
  Rig t(ic_cfg());
  t.m.set_gpr(1, 0xFFFFFFFFu);
  t.op(rv::csrrw(0, 0x306, 1));  // mcounteren: CY, IR, HPM3..13
  CHECK_EQ(t.step().csr_wdata, 0x3FFDu);
  t.op(rv::csrrw(0, 0x320, 1));  // mcountinhibit
  CHECK_EQ(t.step().csr_wdata, 0x3FFDu);
  // mhpmcounter10..13 (and high halves, user numbers) read the design's value
  for (unsigned a : {0xB0Au, 0xB0Du, 0xB8Bu, 0xC0Cu, 0xC8Du}) {
    t.op(rv::csrr(5, a));
    const od_ref::Retire& r = t.step(0xABC0u + a);
    CHECK(!r.trap);
    CHECK_EQ(r.gpr_wdata, 0xABC0u + a);
    CHECK(!t.m.dbg_csr_predicted(static_cast<uint16_t>(a)));
  }
  // mhpmcounter14 stays hard-wired 0
  t.op(rv::csrr(5, 0xB0E));
  CHECK_EQ(t.step(0x55u).gpr_wdata, 0u);
  CHECK(t.m.dbg_csr_predicted(0xB0E));
  // mhpmevent10..13 read their number, as mhpmevent3..9 do; mhpmevent14 reads 0
  t.op(rv::csrr(5, 0x32A));
  CHECK_EQ(t.step().gpr_wdata, 10u);
  t.op(rv::csrr(5, 0x32D));
  CHECK_EQ(t.step().gpr_wdata, 13u);
  t.op(rv::csrr(5, 0x32E));
  CHECK_EQ(t.step().gpr_wdata, 0u);
  // a user read of hpmcounter10 follows mcounteren.HPM10
  Rig u(ic_cfg());
  u.m.set_csr(0x300, 0);
  odt::pmp_allow_all(u.m);
  u.m.set_csr(0x305, 0x100);
  u.m.set_csr(0x306, 0x400u);  // HPM10 only
  u.m.set_csr(0x341, 0x4);
  u.ops({rv::MRET, rv::csrr(5, 0xC0A), rv::csrr(6, 0xC0B)});
  u.step();
  const od_ref::Retire& a = u.step(77);
  CHECK(!a.trap);
  CHECK_EQ(a.gpr_wdata, 77u);
  CHECK(u.step(78).trap);
  // without the cache, the mask stays 0x3FD and counter 10 reads 0
  Rig n;
  n.m.set_gpr(1, 0xFFFFFFFFu);
  n.op(rv::csrrw(0, 0x306, 1));
  CHECK_EQ(n.step().csr_wdata, 0x3FDu);
  n.op(rv::csrr(5, 0xB0A));
  CHECK_EQ(n.step(0x55u).gpr_wdata, 0u);
}

TEST_CASE(icache_core_local_registers) {
  for (uint32_t bytes : {16384u, 4096u}) {
    Rig t(ic_cfg(bytes));
    t.m.set_csr(0x305, 0x800);
    t.m.set_gpr(10, kPer + 0x3200u);
    // ICINFO: [15:0] sets (bytes / 64), [19:16] 2 ways, [27:24] 5
    t.op(rv::lw(5, 10, 0));
    od_ref::Retire r = step_in(t, 0, 0xDEADBEEFu);
    CHECK(!r.trap);
    CHECK_EQ(r.gpr_wdata, (bytes / 64u) | (2u << 16) | (5u << 24));
    // ICPERRCNT, ICPREC, ICPRECADDR: the design's values
    for (int off : {4, 8, 12}) {
      t.op(rv::lw(5, 10, off));
      r = step_in(t, 0, 0x1230u + static_cast<uint32_t>(off));
      CHECK(!r.trap);
      CHECK_EQ(r.gpr_wdata, 0x1230u + static_cast<uint32_t>(off));
    }
    // ICINJ: TAG, WORD, LINE as written (reset 0), ARM the design's
    t.op(rv::lw(5, 10, 16));
    CHECK_EQ(step_in(t, 0, 0xFFFFFFFFu).gpr_wdata, 1u);
    t.m.set_gpr(6, 0xFFFFFFFBu);  // ARM, TAG, WORD 0, LINE 3
    t.op(rv::sw(6, 10, 16));
    r = t.step();
    CHECK(!r.trap);
    CHECK_EQ(r.mem[0].kind, od_ref::MEMK_STORE);
    t.op(rv::lw(5, 10, 16));
    CHECK_EQ(step_in(t, 0, 1u).gpr_wdata, 0x1Bu);
    t.op(rv::lw(5, 10, 16));
    CHECK_EQ(step_in(t, 0, 0u).gpr_wdata, 0x1Au);
    // every other word of 0x3200 .. 0x32FF: precise load and store access faults
    for (int off : {0x14, 0x20, 0xFC}) {
      t.m.set_pc(t.at);  // after the previous trap
      t.op(rv::lw(5, 10, off));
      r = step_in(t, 0, 0);
      CHECK(r.trap);
      CHECK_EQ(r.trap_cause, 5);
      CHECK_EQ(r.trap_tval, kPer + 0x3200u + static_cast<uint32_t>(off));
      t.m.set_pc(t.at);
      t.op(rv::sw(5, 10, off));
      r = t.step();
      CHECK(r.trap);
      CHECK_EQ(r.trap_cause, 7);
    }
  }
  // without the cache the registers fault
  Rig n;
  n.m.set_csr(0x305, 0x800);
  n.m.set_gpr(10, kPer + 0x3200u);
  n.op(rv::lw(5, 10, 0));
  const od_ref::Retire& r = n.step();
  CHECK(r.trap);
  CHECK_EQ(r.trap_cause, 5);
}

}  // namespace
