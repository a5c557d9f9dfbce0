// F extension part of the model: FLW and FSW (and through RVC expansion C.FLW, C.FSW, C.FLWSP,
// C.FSWSP) when the FPU is configured; illegal otherwise. FP arithmetic (OP-FP and the fused
// multiply-add opcodes) is not modelled yet and is illegal in Model::execute; it belongs in
// this file, beside the FPR file and fcsr (fflags_, frm_) it uses.
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

void Model::exec_load_fp(uint32_t in) {
  if (!cfg_.has_fpu || f_funct3(in) != 2) {
    illegal();
    return;
  }
  const uint32_t addr = x_[f_rs1(in)] + static_cast<uint32_t>(sext(bits(in, 31, 20), 12));
  int fault = data_fault(addr, 4, false);
  if (fault >= 0) {
    raise(static_cast<uint8_t>(fault), addr);
    return;
  }
  const uint32_t v = mem_.read(addr, 4);
  rec_mem(0, MEMK_LOAD, addr, 4, 0, v);
  const unsigned rd = f_rd(in);
  f_[rd] = v;
  r_.fpr_we = true;
  r_.fpr_waddr = static_cast<uint8_t>(rd);
  r_.fpr_wdata = v;
}

void Model::exec_store_fp(uint32_t in) {
  if (!cfg_.has_fpu || f_funct3(in) != 2) {
    illegal();
    return;
  }
  const uint32_t off = (bits(in, 31, 25) << 5) | bits(in, 11, 7);
  const uint32_t addr = x_[f_rs1(in)] + static_cast<uint32_t>(sext(off, 12));
  int fault = data_fault(addr, 4, true);
  if (fault >= 0) {
    raise(static_cast<uint8_t>(fault), addr);
    return;
  }
  const uint32_t d = f_[f_rs2(in)];
  mem_.write(addr, 4, d);
  rec_mem(0, MEMK_STORE, addr, 4, d, 0);
}

}  // namespace od_ref
