// CSR file of doc/registers.rst and, with the instruction cache, of doc/icache.rst (Register
// and CSR map): existence, access rules (privilege from bits [9:8], read-only from bits
// [11:10], mcounteren for user counter reads), read values, write semantics, and the Zicsr
// instructions.
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

namespace {

bool in_range(uint16_t a, uint16_t lo, uint16_t hi) { return a >= lo && a <= hi; }

// Counter CSR groups: mcycle..mhpmcounter31 (0xB00), high halves (0xB80), user shadows
// (0xC00, 0xC80). The index 1 (time) does not exist in the machine groups and is illegal in
// the user groups.
bool is_counter(uint16_t a) {
  return in_range(a, 0xB00, 0xB1F) || in_range(a, 0xB80, 0xB9F) || in_range(a, 0xC00, 0xC1F) ||
         in_range(a, 0xC80, 0xC9F);
}
bool is_counter_high(uint16_t a) { return (a & 0x080u) != 0; }

bool is_icache_csr(uint16_t a) { return in_range(a, CSR_ODICCTL, CSR_ODICNCM); }

}  // namespace

// Event counters 3 to 9 (doc/registers.rst), 10 to 13 with the instruction cache (hit, miss,
// miss cycle, prefetch; doc/icache.rst, Event counters)
unsigned Model::n_hpm() const { return cfg_.icache_bytes ? NUM_HPM_IC : NUM_HPM; }

uint32_t Model::counter_mask() const {
  return cfg_.icache_bytes ? COUNTER_MASK_IC : COUNTER_MASK;
}

bool Model::csr_exists(uint16_t a) const {
  switch (a) {
    case CSR_FFLAGS:
    case CSR_FRM:
    case CSR_FCSR:
      return cfg_.has_fpu;
    case CSR_MSTATUS:
    case CSR_MISA:
    case CSR_MIE:
    case CSR_MTVEC:
    case CSR_MCOUNTEREN:
    case CSR_MSTATUSH:
    case CSR_MCOUNTINHIBIT:
    case CSR_MSCRATCH:
    case CSR_MEPC:
    case CSR_MCAUSE:
    case CSR_MTVAL:
    case CSR_MIP:
    case CSR_ODCFG:
    case CSR_ODLEVEL:
    case CSR_ODTHRESH:
    case CSR_ODSSCTL:
    case CSR_ODVTAB:
    case CSR_ODSSIDX:
    case CSR_ODSSDATA:
    case CSR_MVENDORID:
    case CSR_MARCHID:
    case CSR_MIMPID:
    case CSR_MHARTID:
    case CSR_MCONFIGPTR:
      return true;
    default:
      break;
  }
  if (in_range(a, CSR_MHPMEVENT3, CSR_MHPMEVENT31)) return true;
  // 0x7C8 .. 0x7CD only with the cache; 0x7CE and 0x7CF stay reserved
  if (is_icache_csr(a)) return cfg_.icache_bytes != 0;
  if (Pmp::is_csr(a)) return true;
  if (is_counter(a)) return (a & 0x1Fu) != 1u;
  if (in_range(a, CSR_ODFLAGS, CSR_ODLBCTL)) return true;
  if (in_range(a, CSR_AR_A0, CSR_ACC3H)) return true;
  return false;
}

bool Model::csr_counter_blocked(uint16_t a) const {
  if (!(in_range(a, 0xC00, 0xC1F) || in_range(a, 0xC80, 0xC9F))) return false;
  return bit(mcounteren_, a & 0x1Fu) == 0;
}

bool Model::csr_takes_dut_value(uint16_t a) const {
  if (a == CSR_MIP) return true;  // pending bits come from the interrupt controller
  if (!is_counter(a)) return false;
  const unsigned idx = a & 0x1Fu;
  return idx == 0 || (idx >= 3 && idx < 3 + n_hpm());
}

uint32_t Model::csr(uint16_t a) const {
  switch (a) {
    case CSR_FFLAGS: return cfg_.has_fpu ? fflags_ : 0u;
    case CSR_FRM: return cfg_.has_fpu ? frm_ : 0u;
    case CSR_FCSR: return cfg_.has_fpu ? ((frm_ << 5) | fflags_) : 0u;
    case CSR_MSTATUS:
      return mstatus_ | (fs_ << MSTATUS_FS_SHIFT) | ((fs_ == FS_DIRTY) ? MSTATUS_SD : 0u);
    case CSR_MISA: {
      uint32_t m = (1u << 30) | (1u << 8) | (1u << 12) | (1u << 2) | (1u << 20) | (1u << 23);
      if (cfg_.has_fpu) m |= 1u << 5;
      return m;
    }
    case CSR_MIE: return mie_;
    case CSR_MTVEC: return mtvec_;
    case CSR_MCOUNTEREN: return mcounteren_;
    case CSR_MSTATUSH: return 0;
    case CSR_MCOUNTINHIBIT: return mcountinhibit_;
    case CSR_MSCRATCH: return mscratch_;
    case CSR_MEPC: return mepc_;
    case CSR_MCAUSE: return mcause_;
    case CSR_MTVAL: return mtval_;
    case CSR_MIP: return 0;  // not predictable: CSR instructions read the design's value
    case CSR_ODCFG: return odcfg_;
    case CSR_ODLEVEL: return odlevel_;
    case CSR_ODTHRESH: return odthresh_;
    case CSR_ODSSCTL:
      return (static_cast<uint32_t>(ss_.size()) << SSCTL_COUNT) |
             (cfg_.shadow_depth << SSCTL_DEPTH) | (spilled_ << SSCTL_SPILLED) |
             (static_cast<uint32_t>(exc_) << SSCTL_EXC);
    case CSR_ODVTAB: return odvtab_;
    case CSR_ODSSIDX: return odssidx_;
    case CSR_ODSSDATA:
      return (ss_.empty() || odssidx_ >= kSsWords) ? 0u : ss_.front().w[odssidx_];
    // The software fields of odicctl; PFBUSY and FILLBUSY are the hardware's (exec_csr takes
    // them from the design's read). The maintenance CSRs are write-only and read 0.
    case CSR_ODICCTL: return icctl_;
    case CSR_ODICINVA:
    case CSR_ODICINVL:
    case CSR_ODICPF:
      return 0;
    case CSR_ODICNCB: return icncb_;
    case CSR_ODICNCM: return icncm_;
    case CSR_MHARTID: return cfg_.hart_id;
    case CSR_MVENDORID:
    case CSR_MARCHID:
    case CSR_MIMPID:
    case CSR_MCONFIGPTR:
      return 0;
    default:
      break;
  }
  if (Pmp::is_csr(a)) return pmp_.read(a);
  if (in_range(a, CSR_MHPMEVENT3, CSR_MHPMEVENT31)) {
    const unsigned idx = a - 0x320u;
    return (idx < 3 + n_hpm()) ? idx : 0u;
  }
  if (is_counter(a)) {
    const unsigned idx = a & 0x1Fu;
    uint64_t c = 0;
    if (idx == 0) c = mcycle_;
    else if (idx == 2) c = minstret_;
    else if (idx >= 3 && idx < 3 + n_hpm()) c = mhpm_[idx - 3];
    return static_cast<uint32_t>(is_counter_high(a) ? (c >> 32) : c);
  }
  if (a == CSR_ODFLAGS) return sflags_ | (accsat_ << 8);
  if (a == CSR_ODGPRSAT) return gprsat_ & ~1u;
  if (in_range(a, CSR_LP0START, CSR_LP1COUNT)) {
    const unsigned i = (a - CSR_LP0START) / 3u;
    switch ((a - CSR_LP0START) % 3u) {
      case 0: return lp_start_[i];
      case 1: return lp_end_[i];
      default: return lp_count_[i];
    }
  }
  if (a == CSR_ODARMODE) return armode_;
  if (a == CSR_ODLBCTL) return lb_lock_;
  if (in_range(a, CSR_AR_A0, CSR_AR_A0 + 7)) return ar_a_[a - CSR_AR_A0];
  if (in_range(a, CSR_AR_M0, CSR_AR_M0 + 7)) return ar_m_[a - CSR_AR_M0];
  if (in_range(a, CSR_AR_B0, CSR_AR_B0 + 7)) return ar_b_[a - CSR_AR_B0];
  if (in_range(a, CSR_AR_L0, CSR_AR_L0 + 7)) return ar_l_[a - CSR_AR_L0];
  if (in_range(a, CSR_ACC0L, CSR_ACC3H)) {
    const unsigned i = (a - CSR_ACC0L) >> 1;
    if ((a & 1u) == 0) return static_cast<uint32_t>(acc_[i]);
    return static_cast<uint32_t>(sext(static_cast<uint32_t>(acc_[i] >> 32) & 0xFFu, 8));
  }
  return 0;
}

uint32_t Model::csr_write(uint16_t a, uint32_t v) {
  switch (a) {
    case CSR_FFLAGS: fflags_ = v & 0x1Fu; return fflags_;
    case CSR_FRM: frm_ = v & 7u; return frm_;
    case CSR_FCSR:
      fflags_ = v & 0x1Fu;
      frm_ = bits(v, 7, 5);
      return (frm_ << 5) | fflags_;
    case CSR_MSTATUS: {
      uint32_t mpp = bits(v, 12, 11);
      if (mpp != 3) mpp = 0;  // 01 and 10 (no S or H mode) give U
      mstatus_ = (v & (MSTATUS_MIE | MSTATUS_MPIE)) | (mpp << MSTATUS_MPP_SHIFT);
      // FS takes all four values as written (the write itself does not set Dirty); SD is
      // read-only. Without the FPU, FS reads 0.
      if (cfg_.has_fpu) fs_ = bits(v, 14, 13);
      return csr(a);
    }
    case CSR_MIE: mie_ = v & MIE_MASK; return mie_;
    case CSR_MTVEC: mtvec_ = v & ~3u; return mtvec_;
    case CSR_MCOUNTEREN: mcounteren_ = v & counter_mask(); return mcounteren_;
    case CSR_MCOUNTINHIBIT: mcountinhibit_ = v & counter_mask(); return mcountinhibit_;
    case CSR_MSCRATCH: mscratch_ = v; return v;
    case CSR_MEPC: mepc_ = v & ~1u; return mepc_;
    case CSR_MCAUSE: mcause_ = v & MCAUSE_MASK; return mcause_;
    case CSR_MTVAL: mtval_ = v; return v;
    case CSR_MIP: return dut_csr_rdata_ & MIE_MASK;  // writes ignored; reads back the design's
    case CSR_ODCFG: odcfg_ = v & 1u; return odcfg_;
    case CSR_ODLEVEL: odlevel_ = v & 0xFu; return odlevel_;
    case CSR_ODTHRESH: odthresh_ = v & 0xFu; return odthresh_;
    case CSR_ODSSCTL: ss_ctl_write(v); return csr(a);
    case CSR_ODVTAB:
      // WARL: the ITCM offset bits above bit 8; the bits above the ITCM size read as its base
      odvtab_ = cfg_.itcm_base | (v & (cfg_.itcm_bytes - 1u) & ~0x1FFu);
      return odvtab_;
    case CSR_ODSSIDX: odssidx_ = v & 0x1Fu; return odssidx_;
    case CSR_ODSSDATA:
      if (odssidx_ < kSsWords) staging_.w[odssidx_] = v & ss_mask(odssidx_);
      return csr(a);  // reads the oldest hardware entry, not the staging entry
    // Instruction cache: the read-back of odicctl carries the design's PFBUSY and FILLBUSY (of
    // the same instruction's read); the maintenance operations (invalidate all, invalidate a
    // line, prefetch) change no architectural state: the model has no cache contents, and its
    // fetch always sees the current memory
    case CSR_ODICCTL:
      icctl_ = v & ICCTL_WMASK;
      return icctl_ | (dut_csr_rdata_ & ICCTL_BUSY);
    case CSR_ODICINVA:
    case CSR_ODICINVL:
    case CSR_ODICPF:
      return 0;
    case CSR_ODICNCB: icncb_ = v & ICNCB_MASK; return icncb_;
    case CSR_ODICNCM: icncm_ = v & ICNCM_MASK; return icncm_;
    default:
      break;
  }
  if (Pmp::is_csr(a)) return pmp_.write(a, v);
  if (is_counter(a)) {
    const unsigned idx = a & 0x1Fu;
    const bool hi = is_counter_high(a);
    uint64_t* c = nullptr;
    if (idx == 0) c = &mcycle_;
    else if (idx == 2) c = &minstret_;
    else if (idx >= 3 && idx < 3 + n_hpm()) c = &mhpm_[idx - 3];
    if (c == nullptr) return 0;  // unimplemented event counters: read-only zero
    if (hi) *c = (*c & 0xFFFFFFFFull) | (static_cast<uint64_t>(v) << 32);
    else *c = (*c & 0xFFFFFFFF00000000ull) | v;
    if (idx == 2) {
      if (hi) {
        instret_wr_hi_ = true;
        instret_wval_hi_ = v;
      } else {
        instret_wr_lo_ = true;
        instret_wval_lo_ = v;
      }
    }
    return v;
  }
  if (a == CSR_ODFLAGS) {
    sflags_ = v & 0xFFu;
    accsat_ = bits(v, 11, 8);
    return csr(a);
  }
  if (a == CSR_ODGPRSAT) {
    gprsat_ = v & ~1u;
    return gprsat_;
  }
  if (in_range(a, CSR_LP0START, CSR_LP1COUNT)) {
    const unsigned i = (a - CSR_LP0START) / 3u;
    switch ((a - CSR_LP0START) % 3u) {
      case 0: lp_start_[i] = v & ~1u; break;
      case 1: lp_end_[i] = v & ~1u; break;
      default: lp_count_[i] = v; break;
    }
    return csr(a);
  }
  if (a == CSR_ODARMODE) {
    armode_ = v & 0xFFu;
    return armode_;
  }
  if (a == CSR_ODLBCTL) {
    // [1] unlock all and [2] invalidate all act on the loop buffer only (not modelled).
    lb_lock_ = v & 1u;
    return lb_lock_;
  }
  if (in_range(a, CSR_AR_A0, CSR_AR_A0 + 7)) return ar_a_[a - CSR_AR_A0] = v;
  if (in_range(a, CSR_AR_M0, CSR_AR_M0 + 7)) return ar_m_[a - CSR_AR_M0] = v;
  if (in_range(a, CSR_AR_B0, CSR_AR_B0 + 7)) return ar_b_[a - CSR_AR_B0] = v;
  if (in_range(a, CSR_AR_L0, CSR_AR_L0 + 7)) return ar_l_[a - CSR_AR_L0] = v;
  if (in_range(a, CSR_ACC0L, CSR_ACC3H)) {
    const unsigned i = (a - CSR_ACC0L) >> 1;
    uint64_t u = static_cast<uint64_t>(acc_[i]) & kAccMask;
    if ((a & 1u) == 0) u = (u & 0xFF00000000ull) | v;
    else u = (u & 0xFFFFFFFFull) | (static_cast<uint64_t>(v & 0xFFu) << 32);
    acc_[i] = sext64(u, 40);
    accsat_ &= ~(1u << i);
    return csr(a);
  }
  // misa, mstatush, mip, mhpmevent*: writes are ignored.
  return csr(a);
}

bool Model::set_csr(uint16_t a, uint32_t v) {
  if (!csr_exists(a)) return false;
  csr_write(a, v);
  return true;
}

void Model::exec_csr(uint32_t in) {
  const uint16_t a = static_cast<uint16_t>(bits(in, 31, 20));
  const unsigned f3 = f_funct3(in);
  const unsigned rs1 = f_rs1(in);
  const unsigned op = f3 & 3u;  // 1 RW, 2 RS, 3 RC
  const uint32_t src = (f3 & 4u) ? rs1 : x_[rs1];
  const bool wr = (op == 1) || rs1 != 0;
  const bool fp_csr = a == CSR_FFLAGS || a == CSR_FRM || a == CSR_FCSR;
  // The FP CSRs are illegal while FS is Off, reads included.
  if (!csr_exists(a) || (fp_csr && fs_ == FS_OFF) ||
      bits(a, 9, 8) > static_cast<uint32_t>(priv_) || (wr && bits(a, 11, 10) == 3) ||
      (priv_ == PRIV_U && csr_counter_blocked(a))) {
    illegal();
    return;
  }
  uint32_t old = csr_takes_dut_value(a) ? dut_csr_rdata_ : csr(a);
  if (a == CSR_MIP) old &= MIE_MASK;  // MSIP, MTIP, MEIP; every other bit reads 0
  // odicctl.PFBUSY and FILLBUSY follow the fills and prefetches in flight: the design's bits
  if (a == CSR_ODICCTL) old |= dut_csr_rdata_ & ICCTL_BUSY;
  // The destination write comes first so that an explicit write of odgprsat takes precedence
  // over the V = 0 the destination write implies.
  wr_gpr(f_rd(in), old, false);
  if (wr) {
    const uint32_t nv = (op == 1) ? src : ((op == 2) ? (old | src) : (old & ~src));
    r_.csr_we = true;
    r_.csr_addr = a;
    r_.csr_wdata = csr_write(a, nv);
    if (fp_csr) fs_ = FS_DIRTY;  // a committed write of an FP CSR dirties the FP state
  }
}

}  // namespace od_ref
