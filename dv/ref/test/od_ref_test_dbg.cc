// Debug-port hooks of the model (doc/debug.rst, Register map; doc/refmodel.rst, Debug): the
// GPR write with its flags, the next PC, CSR legality and predictability, memory by size.
// Expected values are worked out by hand from the pages.
#include "od_ref_test.h"

using namespace odt;
using namespace odt::dsp;

TEST_CASE(dbg_gpr_write_flags) {
  Rig t;
  t.m.set_csr(0x801, 1u << 5);  // odgprsat: V of x5
  CHECK_EQ(t.m.csr(0x801), 1u << 5);
  t.m.dbg_write_gpr(5, 0x80000000u);
  CHECK_EQ(t.m.gpr(5), 0x80000000u);
  CHECK_EQ(t.m.csr(0x801), 0u);  // V cleared by the debug write
  t.m.dbg_write_gpr(0, 7u);
  CHECK_EQ(t.m.gpr(0), 0u);
}

TEST_CASE(dbg_set_pc_next_fetch) {
  Rig t;
  t.ops({rv::addi(1, 0, 1), rv::addi(2, 0, 2), rv::addi(3, 0, 3)});
  t.step();
  CHECK_EQ(t.m.pc(), 4u);
  t.m.set_pc(8u);
  const od_ref::Retire& r = t.step();
  CHECK_EQ(r.pc, 8u);
  CHECK_EQ(t.m.gpr(3), 3u);
  CHECK_EQ(t.m.gpr(2), 0u);
}

TEST_CASE(dbg_csr_rules) {
  Rig t;
  using M = od_ref::Model;
  CHECK_EQ(t.m.dbg_csr_access(0x340, true), M::DBG_CSR_OK);       // mscratch
  CHECK_EQ(t.m.dbg_csr_access(0xF14, false), M::DBG_CSR_OK);      // mhartid read
  CHECK_EQ(t.m.dbg_csr_access(0xF14, true), M::DBG_CSR_ILLEGAL);  // read-only number
  CHECK_EQ(t.m.dbg_csr_access(0x7D0, false), M::DBG_CSR_ILLEGAL); // not defined
  CHECK_EQ(t.m.dbg_csr_access(0xC01, false), M::DBG_CSR_ILLEGAL); // time: not implemented
  CHECK_EQ(t.m.dbg_csr_access(0x804, true), M::DBG_CSR_OK);       // lp0cnt
  CHECK(t.m.dbg_csr_predicted(0x804));
  CHECK(t.m.dbg_csr_predicted(0xB02));   // minstret: the model counts
  CHECK(!t.m.dbg_csr_predicted(0xB00));  // mcycle
  CHECK(!t.m.dbg_csr_predicted(0xC83));  // hpmcounter3h
  CHECK(!t.m.dbg_csr_predicted(0x344));  // mip
  CHECK(t.m.dbg_csr_predicted(0xB0A));   // mhpmcounter10 reads 0
}

TEST_CASE(dbg_csr_fp_off_illegal) {
  od_ref::Config c = npu_cfg();
  c.has_fpu = true;
  od_ref::Model m(c);
  using M = od_ref::Model;
  CHECK_EQ(m.dbg_csr_access(0x003, false), M::DBG_CSR_ILLEGAL);  // fcsr, FS Off after reset
  CHECK_EQ(m.dbg_csr_access(0x001, true), M::DBG_CSR_ILLEGAL);   // fflags write
  CHECK_EQ(m.dbg_csr_access(0x002, false), M::DBG_CSR_ILLEGAL);  // frm read
  m.set_csr(0x300, 1u << 13);                                     // FS Initial
  CHECK_EQ(m.dbg_csr_access(0x003, true), M::DBG_CSR_OK);
  m.dbg_write_csr(0x002, 3u);                                     // frm: FS becomes Dirty
  CHECK_EQ((m.csr(0x300) >> 13) & 3u, 3u);
  CHECK_EQ(m.csr(0x002), 3u);
  m.set_csr(0x300, 1u << 13);
  m.dbg_write_csr(0x340, 5u);                                     // mscratch: FS unchanged
  CHECK_EQ((m.csr(0x300) >> 13) & 3u, 1u);
  od_ref::Model n(npu_cfg());  // without the FPU the FP CSRs do not exist
  CHECK_EQ(n.dbg_csr_access(0x003, false), M::DBG_CSR_ILLEGAL);
}

TEST_CASE(dbg_mem_sizes) {
  Rig t;
  t.m.dbg_mem_write(0x20010u, 4, 0x11223344u);
  CHECK_EQ(t.m.dbg_mem_read(0x20010u, 1), 0x44u);
  CHECK_EQ(t.m.dbg_mem_read(0x20012u, 2), 0x1122u);
  t.m.dbg_mem_write(0x20011u, 1, 0xAAu);
  CHECK_EQ(t.m.dbg_mem_read(0x20010u, 4), 0x1122AA44u);
  t.m.dbg_mem_write(0x40000u, 4, 0xFFFFFFFFu);  // core-local region: dropped
  CHECK_EQ(t.m.dbg_mem_read(0x40000u, 4), 0u);
}
