// Custom-3 dispatch and the branch-file and loop instructions: compare, flag logic, branch on
// predicate (BRF) and loop setup (LPSETUP, LPSETUPI).
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

void Model::exec_custom3(uint32_t in) {
  switch (f_funct3(in)) {
    case 0: exec_cmp(in); break;
    case 1: exec_flog(in); break;
    case 2: exec_brf(in); break;
    case 3: exec_lpsetup(in, false); break;
    case 4: exec_lpsetup(in, true); break;
    case 5: exec_ar_ctl(in); break;
    case 6: exec_mac(in); break;
    default: exec_acc(in); break;
  }
}

void Model::exec_cmp(uint32_t in) {
  const unsigned op4 = (f_funct2(in) << 2) | bits(in, 11, 10);
  if ((op4 & 7u) > 5) {
    illegal();
    return;
  }
  if (!predicate(in, PRED_STATIC_ONLY, 0)) return;
  const uint32_t a = x_[f_rs1(in)];
  const uint32_t b = (op4 & 8u) ? static_cast<uint32_t>(sext(f_rs2(in), 5)) : x_[f_rs2(in)];
  bool c;
  switch (op4 & 7u) {
    case 0: c = a == b; break;
    case 1: c = a != b; break;
    case 2: c = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
    case 3: c = static_cast<int32_t>(a) >= static_cast<int32_t>(b); break;
    case 4: c = a < b; break;
    default: c = a >= b; break;
  }
  const unsigned fd = bits(in, 9, 7);
  sflags_ = (sflags_ & ~(1u << fd)) | (static_cast<uint32_t>(c) << fd);
  r_.sflag_we = true;
  r_.sflag_wdata = static_cast<uint8_t>(sflags_);
}

void Model::exec_flog(uint32_t in) {
  if (bit(in, 26) || bits(in, 19, 18) != 0 || bits(in, 24, 23) != 0) {
    illegal();
    return;
  }
  if (!predicate(in, PRED_STATIC_ONLY, 0)) return;
  const unsigned op3 = (bit(in, 25) << 2) | bits(in, 11, 10);
  const bool x = bit(sflags_, bits(in, 17, 15)) != 0;
  const bool y = bit(sflags_, bits(in, 22, 20)) != 0;
  bool c;
  switch (op3) {
    case 0: c = x && y; break;
    case 1: c = x || y; break;
    case 2: c = x != y; break;
    case 3: c = x && !y; break;
    case 4: c = x || !y; break;
    case 5: c = true; break;
    case 6: c = false; break;
    default: c = x; break;
  }
  const unsigned fd = bits(in, 9, 7);
  sflags_ = (sflags_ & ~(1u << fd)) | (static_cast<uint32_t>(c) << fd);
  r_.sflag_we = true;
  r_.sflag_wdata = static_cast<uint8_t>(sflags_);
}

// BRF: the predicate is the branch condition (dynamic conditions test x[rt]); never retired
// predicated off.
void Model::exec_brf(uint32_t in) {
  const int p = eval_pred(in, PRED_GPR, f_rd(in));
  if (p < 0) return;
  if (p == 1) {
    const uint32_t off = bits(in, 26, 15) << 1;
    jump(r_.pc + static_cast<uint32_t>(sext(off, 13)));
  }
}

void Model::exec_lpsetup(uint32_t in, bool imm_form) {
  const uint32_t pc = r_.pc;
  const uint32_t start = pc + 4;
  uint32_t off;
  if (imm_form) off = (bits(in, 26, 25) << 5) | (bits(in, 11, 8) << 1);
  else off = (bits(in, 26, 20) << 5) | (bits(in, 11, 8) << 1);
  const uint32_t end = pc + off;
  if (end <= start) {
    illegal();
    return;
  }
  if (!predicate(in, PRED_STATIC_ONLY, 0)) return;
  const uint32_t count = imm_form ? bits(in, 24, 15) : x_[f_rs1(in)];
  const unsigned lid = bit(in, 7);
  lp_start_[lid] = start;
  lp_end_[lid] = end;
  lp_count_[lid] = count;
  const uint16_t csr = static_cast<uint16_t>(CSR_LP0START + 3 * lid);  // start, end, count
  rec_xs(csr, start);
  rec_xs(static_cast<uint16_t>(csr + 1), end);
  rec_xs(static_cast<uint16_t>(csr + 2), count);
  if (count == 0) jump(end);
}

}  // namespace od_ref
