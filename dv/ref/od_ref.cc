// Reference model core: reset state, one-instruction step (after the interrupt entry the design
// reports), trap entry, commit (instret, hardware-loop end detection), register-write and
// retire-record helpers, predicates.
#include <cstring>

#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

Model::Model(const Config& cfg) : cfg_(cfg), mem_(cfg), pmp_(cfg.pmp_regions) {
  pc_ = cfg.boot_pc;
  priv_ = PRIV_M;
  std::memset(x_, 0, sizeof(x_));
  gprsat_ = 0;
  gprz_ = 0xFFFFFFFFu;  // every GPR starts at 0
  gprs_ = 0;
  std::memset(f_, 0, sizeof(f_));
  fflags_ = 0;
  frm_ = 0;
  for (auto& a : acc_) a = 0;
  accsat_ = 0;
  sflags_ = 0;
  for (unsigned i = 0; i < 8; ++i) {
    ar_a_[i] = 0;
    ar_m_[i] = 0;
    ar_b_[i] = 0;
    ar_l_[i] = 0;
  }
  armode_ = 0;
  lb_lock_ = 0;
  for (unsigned i = 0; i < 2; ++i) {
    lp_start_[i] = 0;
    lp_end_[i] = 0;
    lp_count_[i] = 0;
  }
  mstatus_ = MSTATUS_MPP;  // MPP = M, MIE = MPIE = 0 (doc/registers.rst, reset state)
  fs_ = FS_OFF;            // FS resets to Off
  mie_ = 0;
  mtvec_ = 0;
  mscratch_ = 0;
  mepc_ = 0;
  mcause_ = 0;
  mtval_ = 0;
  mcounteren_ = 0;
  mcountinhibit_ = 0;
  odcfg_ = 0;
  mcycle_ = 0;
  minstret_ = 0;
  for (auto& h : mhpm_) h = 0;
  odlevel_ = 0;
  odthresh_ = 0;
  odvtab_ = cfg.itcm_base;  // reset value of odvtab: the ITCM base
  odssidx_ = 0;
  exc_ = false;
  spilled_ = 0;
  msip_ = 0;
  icctl_ = ICCTL_RESET;
  icncb_ = 0;
  icncm_ = 0;
  icinj_sel_ = 0;
  ecc_ctrl_ = 7;
  ecc_inj_arm_ = false;
  ecc_written_ = 0;
  ecc_inj_sel_ = 0x3;  // TCM 3: none
  ecc_inj_lo_ = 0;
  ecc_inj_hi_ = 0;
  ecc_flip_.clear();
  std::memset(&staging_, 0, sizeof(staging_));
  std::memset(&r_, 0, sizeof(r_));
  raw_ = 0;
  len_ = 4;
  next_pc_ = pc_;
  dut_csr_rdata_ = 0;
  trap_ = false;
  taken_ = false;
  cause_ = 0;
  tval_ = 0;
  instret_wr_lo_ = false;
  instret_wr_hi_ = false;
  instret_wval_lo_ = 0;
  instret_wval_hi_ = 0;
  inhibit_ir_ = false;
  instret_start_ = 0;
}

void Model::set_gpr(unsigned i, uint32_t v) {
  const unsigned r = i & 31;
  if (r == 0) return;
  x_[r] = v;
  gprz_ = (gprz_ & ~(1u << r)) | (static_cast<uint32_t>(v == 0) << r);
  gprs_ = (gprs_ & ~(1u << r)) | ((v >> 31) << r);
}

const Retire& Model::step(const StepIn& in) {
  in_ = in;
  err_.clear();
  // An interrupt entry happens between the previous instruction and this one: it is performed
  // (after its legality check) before the instruction is fetched from the new PC.
  if (in.intr_before) interrupt_entry(in);
  if (in.intr_before && in.tail_chain) {
    event_fail("the record carries both an interrupt entry and a tail chain (one intr_id field)");
  }
  std::memset(&r_, 0, sizeof(r_));
  r_.valid = true;
  r_.pc = pc_;
  if (in.intr_before) {
    r_.intr_before = true;
    r_.intr_ovf = in.intr_ovf;
    r_.intr_id = in.intr_id;
    r_.intr_prio = in.intr_prio;
  }
  dut_csr_rdata_ = in.csr_rdata;
  trap_ = false;
  taken_ = false;
  instret_wr_lo_ = false;
  instret_wr_hi_ = false;
  inhibit_ir_ = (mcountinhibit_ & 4u) != 0;
  instret_start_ = minstret_;
  fetch_execute();
  if (in.tail_chain && !r_.tail_chain) {
    event_fail("tail_chain on an instruction that is not an interrupt return (an MRET that "
               "commits with odssctl.EXC = 0 and a hardware entry)");
  }
  return r_;
}

void Model::fetch_execute() {
  // Fetch: a 32-bit instruction whose upper half lies outside the fetchable space faults on
  // the upper half (mtval = pc + 2, mepc = pc), with the lower half reported as raw.
  uint32_t lo = 0;
  raw_ = 0;
  if (!fetch16(pc_, lo)) {
    // A faulting first parcel is delivered as 0x0000, a 16-bit encoding (doc/align.rst)
    r_.rvc = true;
    raise(EXC_INSTR_ACCESS, pc_);
    enter_trap();
    return;
  }
  uint32_t insn;
  if ((lo & 3u) != 3u) {
    raw_ = lo;
    r_.raw = lo;
    r_.rvc = true;
    len_ = 2;
    next_pc_ = pc_ + 2;
    insn = expand_rvc(lo);
    if (insn == 0) {
      illegal();
      enter_trap();
      return;
    }
  } else {
    uint32_t hi = 0;
    raw_ = lo;
    r_.raw = lo;
    if (!fetch16(pc_ + 2, hi)) {
      raise(EXC_INSTR_ACCESS, pc_ + 2);
      enter_trap();
      return;
    }
    raw_ = lo | (hi << 16);
    r_.raw = raw_;
    len_ = 4;
    next_pc_ = pc_ + 4;
    insn = raw_;
  }
  execute(insn, len_);
  if (trap_) {
    enter_trap();
  } else {
    commit();
  }
}

void Model::execute(uint32_t in, unsigned len) {
  switch (in & 0x7Fu) {
    case OPC_LUI:
      wr_gpr(f_rd(in), in & 0xFFFFF000u, false);
      break;
    case OPC_AUIPC:
      wr_gpr(f_rd(in), r_.pc + (in & 0xFFFFF000u), false);
      break;
    case OPC_JAL: {
      uint32_t off = (bit(in, 31) << 20) | (bits(in, 19, 12) << 12) | (bit(in, 20) << 11) |
                     (bits(in, 30, 21) << 1);
      uint32_t target = r_.pc + static_cast<uint32_t>(sext(off, 21));
      wr_gpr(f_rd(in), r_.pc + len, false);
      jump(target);
      break;
    }
    case OPC_JALR: {
      if (f_funct3(in) != 0) {
        illegal();
        return;
      }
      uint32_t target = (x_[f_rs1(in)] + static_cast<uint32_t>(sext(bits(in, 31, 20), 12))) &
                        ~1u;
      wr_gpr(f_rd(in), r_.pc + len, false);
      jump(target);
      break;
    }
    case OPC_BRANCH:
      exec_branch(in);
      break;
    case OPC_LOAD:
      exec_load(in);
      break;
    case OPC_STORE:
      exec_store(in);
      break;
    case OPC_OP_IMM:
      exec_op_imm(in);
      break;
    case OPC_OP:
      exec_op(in);
      break;
    case OPC_MISC_MEM:
      exec_misc_mem(in);
      break;
    case OPC_SYSTEM:
      exec_system(in);
      break;
    case OPC_LOAD_FP:
      exec_load_fp(in);
      break;
    case OPC_STORE_FP:
      exec_store_fp(in);
      break;
    case OPC_OP_FP:
      exec_op_fp(in);
      break;
    case OPC_MADD:
    case OPC_MSUB:
    case OPC_NMSUB:
    case OPC_NMADD:
      exec_fma(in);
      break;
    case OPC_CUSTOM0:
      exec_simd(in);
      break;
    case OPC_CUSTOM1:
      exec_dual_load(in);
      break;
    case OPC_CUSTOM2:
      exec_ar_mem(in);
      break;
    case OPC_CUSTOM3:
      exec_custom3(in);
      break;
    default:
      illegal();
      break;
  }
}

void Model::raise(uint8_t cause, uint32_t tval) {
  trap_ = true;
  cause_ = cause;
  tval_ = tval;
}

// Trap entry: the instruction commits nothing; its record keeps pc/raw/rvc and the interrupt
// entry that preceded it only. Every exception entry sets odssctl.EXC.
void Model::enter_trap() {
  const Retire keep = r_;
  std::memset(&r_, 0, sizeof(r_));
  r_.valid = true;
  r_.pc = keep.pc;
  r_.raw = keep.raw;
  r_.rvc = keep.rvc;
  r_.intr_before = keep.intr_before;
  r_.intr_ovf = keep.intr_ovf;
  r_.intr_id = keep.intr_id;
  r_.intr_prio = keep.intr_prio;
  const uint32_t pc = keep.pc;
  r_.trap = true;
  r_.trap_cause = cause_;
  r_.trap_tval = tval_;
  mepc_ = pc & ~1u;
  mcause_ = cause_;
  mtval_ = tval_;
  uint32_t mie = (mstatus_ & MSTATUS_MIE) ? MSTATUS_MPIE : 0u;
  mstatus_ = mie | (static_cast<uint32_t>(priv_) << MSTATUS_MPP_SHIFT);
  priv_ = PRIV_M;
  exc_ = true;
  pc_ = mtvec_ & ~3u;
  r_.next_pc = pc_;
}

void Model::commit() {
  // instret counts this instruction with the inhibit setting in force before it; a CSR write
  // to minstret(h) takes effect after the instruction has otherwise completed.
  uint64_t n = instret_start_ + (inhibit_ir_ ? 0u : 1u);
  if (instret_wr_lo_) n = (n & 0xFFFFFFFF00000000ull) | instret_wval_lo_;
  if (instret_wr_hi_) {
    n = (n & 0xFFFFFFFFull) | (static_cast<uint64_t>(instret_wval_hi_) << 32);
  }
  minstret_ = n;
  loop_end_check();
  r_.next_pc = next_pc_;
  pc_ = next_pc_;
}

// Hardware-loop end rule of doc/isa.rst, evaluated on the state after the instruction's own
// writes: loop 0 first; a fall-through of loop 0 lets loop 1 be checked in the same commit.
void Model::loop_end_check() {
  if (taken_) return;
  uint32_t end = r_.pc + len_;
  for (unsigned i = 0; i < 2; ++i) {
    if (lp_count_[i] != 0 && lp_end_[i] == end) {
      if (lp_count_[i] > 1) {
        lp_count_[i] -= 1;
        next_pc_ = lp_start_[i];
        return;
      }
      lp_count_[i] = 0;
    }
  }
}

void Model::jump(uint32_t target) {
  next_pc_ = target;
  taken_ = true;
}

void Model::wr_gpr(unsigned rd, uint32_t v, bool sat) {
  if (rd == 0) return;
  set_gpr(rd, v);
  gprsat_ = (gprsat_ & ~(1u << rd)) | (static_cast<uint32_t>(sat) << rd);
  r_.gpr_we = true;
  r_.gpr_waddr = static_cast<uint8_t>(rd);
  r_.gpr_wdata = v;
}

void Model::wr_gpr2(unsigned rd, uint32_t v, bool sat) {
  if (rd == 0) return;
  set_gpr(rd, v);
  gprsat_ = (gprsat_ & ~(1u << rd)) | (static_cast<uint32_t>(sat) << rd);
  r_.gpr2_we = true;
  r_.gpr2_waddr = static_cast<uint8_t>(rd);
  r_.gpr2_wdata = v;
}

// Accumulator write; acc_wdata[0] holds the lower written index, [1] the upper one.
void Model::wr_acc(unsigned idx, int64_t v, bool sat) {
  acc_[idx] = sext64(static_cast<uint64_t>(v), 40);
  accsat_ = (accsat_ & ~(1u << idx)) | (static_cast<uint32_t>(sat) << idx);
  unsigned slot = (r_.acc_we != 0) ? 1u : 0u;
  r_.acc_we = static_cast<uint8_t>(r_.acc_we | (1u << idx));
  r_.acc_wdata[slot] = static_cast<uint64_t>(acc_[idx]) & kAccMask;
}

void Model::wr_ar(unsigned slot, unsigned idx, uint32_t v) {
  ar_a_[idx] = v;
  r_.ar_we = static_cast<uint8_t>(r_.ar_we | (1u << slot));
  r_.ar_idx[slot] = static_cast<uint8_t>(idx);
  r_.ar_wdata[slot] = v;
}

// Extension-state write: the next free entry (a loop setup fills all three).
void Model::rec_xs(uint16_t csr, uint32_t v) {
  unsigned i = 0;
  while (i < kXsWr && (r_.xs_we & (1u << i)) != 0) ++i;
  if (i == kXsWr) return;
  r_.xs_we = static_cast<uint8_t>(r_.xs_we | (1u << i));
  r_.xs_idx[i] = csr;
  r_.xs_wdata[i] = v;
}

void Model::rec_mem(unsigned slot, MemKind k, uint32_t addr, unsigned bytes, uint32_t wdata,
                    uint32_t rdata) {
  RetireMem& m = r_.mem[slot];
  m.kind = k;
  m.addr = addr;
  m.size = static_cast<uint8_t>(bytes == 4 ? 2 : (bytes == 2 ? 1 : 0));
  m.wdata = wdata;
  m.rdata = rdata;
}

// Predicate field of doc/isa.rst: 1 true, 0 false, -1 illegal (trap raised). Reserved
// encodings and dynamic predicates on instructions without a predicate register are illegal.
int Model::eval_pred(uint32_t in, PredReg kind, unsigned reg) {
  unsigned p = f_pred(in);
  if (p == 0) return 1;
  bool inv = bit(p, 3) != 0;
  bool cond;
  if (bit(p, 4)) {
    cond = bit(sflags_, p & 7u) != 0;
  } else {
    unsigned sel = p & 7u;
    if (sel == 0 || sel > 4 || kind == PRED_STATIC_ONLY) {
      illegal();
      return -1;
    }
    bool z;
    bool s;
    bool v;
    if (kind == PRED_GPR) {
      // Z and S as latched with the last write (restored by an interrupt return); x0 has
      // Z = 1, S = 0
      z = bit(gprz_, reg) != 0;
      s = bit(gprs_, reg) != 0;
      v = bit(gprsat_, reg) != 0;
    } else {
      z = acc_[reg] == 0;
      s = acc_[reg] < 0;
      v = bit(accsat_, reg) != 0;
    }
    switch (sel) {
      case 1: cond = z; break;
      case 2: cond = s; break;
      case 3: cond = v; break;
      default: cond = !z && !s; break;
    }
  }
  return (cond != inv) ? 1 : 0;
}

bool Model::predicate(uint32_t in, PredReg kind, unsigned reg) {
  int p = eval_pred(in, kind, reg);
  if (p == 0) r_.pred_off = true;
  return p == 1;
}

}  // namespace od_ref
