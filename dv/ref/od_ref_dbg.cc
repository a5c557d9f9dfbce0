// Debug access of a halted core (doc/debug.rst, Register map and Integration into the core):
// the writes of the APB debug port applied to the model between two steps, and the legality
// and predictability of debug CSR accesses. The debug predictor of the test bench
// (dv/env/od_dbg_predictor.svh) uses them through DPI-C.
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

// The design's debug write port of the GPR file also writes the dynamic flags of the register:
// Z and S of the value, V = 0 (doc/debug.rst, Integration, step 4).
void Model::dbg_write_gpr(unsigned i, uint32_t v) {
  const unsigned r = i & 31;
  if (r == 0) return;
  set_gpr(r, v);
  gprsat_ &= ~(1u << r);
}

// A debug CSR access is checked with machine privilege and without the counter-enable check:
// it is illegal for a number the registers page does not define, for a write of a read-only
// number (bits [11:10] = 3) and, as for instructions, for fflags, frm and fcsr (reads included)
// while mstatus.FS is Off (doc/debug.rst, Register map; doc/registers.rst).
Model::DbgCsr Model::dbg_csr_access(uint16_t a, bool write) const {
  a &= 0xFFFu;
  if (!csr_exists(a)) return DBG_CSR_ILLEGAL;
  if (write && bits(a, 11, 10) == 3u) return DBG_CSR_ILLEGAL;
  const bool fp_csr = a == CSR_FFLAGS || a == CSR_FRM || a == CSR_FCSR;
  if (fp_csr && fs_ == FS_OFF) return DBG_CSR_ILLEGAL;
  return DBG_CSR_OK;
}

// A legal debug write of an FP CSR (FS not Off) sets FS to Dirty, like a CSR instruction that
// writes it; every other CSR takes the value with its write semantics only.
void Model::dbg_write_csr(uint16_t a, uint32_t v) {
  a &= 0xFFFu;
  if (!set_csr(a, v)) return;
  const bool fp_csr = a == CSR_FFLAGS || a == CSR_FRM || a == CSR_FCSR;
  if (fp_csr && fs_ != FS_OFF) fs_ = FS_DIRTY;
}

bool Model::dbg_csr_predicted(uint16_t a) const { return !csr_takes_dut_value(a & 0xFFFu); }

}  // namespace od_ref
