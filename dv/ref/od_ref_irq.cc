// Interrupt entry and return (doc/trap.rst, Interrupt entry and return): the entry the design
// reports before an instruction (push of the whole entry, or the shadow-stack overflow trap),
// the four kinds of MRET (exception return, interrupt return with pop, tail chain, underflow
// trap, standard return), the shadow stack with its staging entry, SPILL and FILL, and the
// legality checks of every event the design reports. Which source is taken and when is the
// design's decision; the model checks it against its own committed state and records every
// violated rule in err_.
#include <cstdarg>
#include <cstdio>
#include <cstring>

#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

// Bits an entry word holds: the bits of the register it saves (PCs, mepc and the loop
// addresses have bit 0 = 0, mcause its interrupt bit and 7-bit code, the accumulator high
// words 8 bits, the GPR flag vectors no bit for x0), the status word its listed fields.
uint32_t Model::ss_mask(unsigned w) {
  switch (w) {
    case SSW_MCAUSE: return MCAUSE_MASK;
    case SSW_STATUS: return 0xFFF7FF7Fu;  // [6:0], [11:8], [13:12], [14], [16:15], [17], [18],
                                          // [23:20], [31:24]
    case SSW_LP0START + 2:                // lp0count
    case SSW_LP0START + 5:                // lp1count
      return 0xFFFFFFFFu;
    default: break;
  }
  if (w >= SSW_ACC0L) return ((w - SSW_ACC0L) & 1u) ? 0xFFu : 0xFFFFFFFFu;
  return ~1u;
}

uint32_t Model::status_word(unsigned id) const {
  uint32_t s = (id & 0x7Fu) << SSS_ID;
  s |= (odlevel_ & 0xFu) << SSS_LEVEL;
  s |= (static_cast<uint32_t>(priv_) & 3u) << SSS_PRIV;
  s |= ((mstatus_ & MSTATUS_MPIE) ? 1u : 0u) << SSS_MPIE;
  s |= bits(mstatus_, 12, 11) << SSS_MPP;
  s |= (exc_ ? 1u : 0u) << SSS_EXC;
  s |= (lb_lock_ & 1u) << SSS_LOCK;
  s |= (accsat_ & 0xFu) << SSS_ACCV;
  s |= (sflags_ & 0xFFu) << SSS_SFLAGS;
  return s;
}

uint32_t Model::ss_word(unsigned k, unsigned w) const {
  if (k >= ss_.size() || w >= kSsWords) return 0;
  return ss_[ss_.size() - 1 - k].w[w];
}

void Model::event_fail(const char* fmt, ...) {
  char buf[320];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(buf, sizeof(buf), fmt, ap);
  va_end(ap);
  if (!err_.empty()) err_ += "; ";
  err_ += buf;
}

// Classes of doc/irq.rst, Sources and IDs: external 0..N (the bus error N included) and the ECC
// sources N+3 (corrected) and N+4 (uncorrectable), timer N+1, software N+2.
bool Model::class_enabled(unsigned id) const {
  const unsigned n = cfg_.irq_sources;
  if (id <= n) return (mie_ & MIE_MEIE) != 0;
  if (id == n + 1) return (mie_ & MIE_MTIE) != 0;
  if (id == n + 2) return (mie_ & MIE_MSIE) != 0;
  if (id == n + 3 || id == n + 4) return (mie_ & MIE_MEIE) != 0;
  return false;
}

// A source is in service while an entry of the hardware stack or a spilled entry holds its ID.
bool Model::in_service(unsigned id, bool skip_top) const {
  for (size_t i = 0; i < ss_.size(); ++i) {
    if (skip_top && i + 1 == ss_.size()) continue;
    if (bits(ss_[i].w[SSW_STATUS], 6, 0) == id) return true;
  }
  for (uint8_t s : spilled_ids_) {
    if (s == id) return true;
  }
  return false;
}

// Handler address: the word at {odvtab[31:9], ID, 2'b00} in the model's memory (bit 0 is not
// an address bit of an instruction).
uint32_t Model::vector(unsigned id) const {
  return mem_.read(odvtab_ | ((id & 0x7Fu) << 2), 4) & ~1u;
}

void Model::interrupt_entry(const StepIn& in) {
  const unsigned id = in.intr_id & 0x7Fu;
  const unsigned p = in.intr_prio & 0xFu;
  const unsigned nsrc = cfg_.irq_sources + IRQ_NUM_INT;
  const char* what = in.intr_ovf ? "overflow trap of the interrupt" : "interrupt entry";
  if (id >= nsrc) event_fail("%s of ID %u: no such source (NSRC = %u)", what, id, nsrc);
  if ((mstatus_ & MSTATUS_MIE) == 0) event_fail("%s of ID %u with mstatus.MIE = 0", what, id);
  if (id < nsrc && !class_enabled(id)) {
    event_fail("%s of ID %u: its class is disabled in mie (mie = 0x%03x)", what, id, mie_);
  }
  if (p <= odlevel_) {
    event_fail("%s of ID %u: priority %u is not above odlevel %u", what, id, p, odlevel_);
  }
  if (p <= odthresh_) {
    event_fail("%s of ID %u: priority %u is not above odthresh %u", what, id, p, odthresh_);
  }
  if (in_service(id, false)) {
    event_fail("%s of ID %u: the source is in service (a shadow-stack entry holds it)", what, id);
  }
  const unsigned used = static_cast<unsigned>(ss_.size());
  if (in.intr_ovf && used < cfg_.shadow_depth) {
    event_fail("overflow trap of the interrupt of ID %u with %u of %u shadow-stack entries in "
               "use (not full)", id, used, cfg_.shadow_depth);
  }
  if (!in.intr_ovf && used >= cfg_.shadow_depth) {
    event_fail("interrupt entry of ID %u with the shadow stack full (%u entries): the overflow "
               "trap (cause 24) was due", id, used);
  }
  if (in.intr_ovf) {
    // The entry is refused: shadow-stack overflow exception at the same interrupt point
    mepc_ = pc_ & ~1u;
    mcause_ = EXC_SS_OVERFLOW;
    mtval_ = id;
    const uint32_t mpie = (mstatus_ & MSTATUS_MIE) ? MSTATUS_MPIE : 0u;
    mstatus_ = mpie | (static_cast<uint32_t>(priv_) << MSTATUS_MPP_SHIFT);
    priv_ = PRIV_M;
    exc_ = true;
    pc_ = mtvec_ & ~3u;
    return;
  }
  // Push: every saved value is the interrupted context's, before the entry's own updates
  SsEntry e;
  e.w[SSW_RET_PC] = pc_;
  e.w[SSW_MEPC] = mepc_;
  e.w[SSW_MCAUSE] = mcause_;
  e.w[SSW_STATUS] = status_word(id);
  for (unsigned i = 0; i < 2; ++i) {
    e.w[SSW_LP0START + 3 * i] = lp_start_[i];
    e.w[SSW_LP0START + 3 * i + 1] = lp_end_[i];
    e.w[SSW_LP0START + 3 * i + 2] = lp_count_[i];
  }
  e.w[SSW_GPR_V] = gprsat_;
  e.w[SSW_GPR_Z] = gprz_;
  e.w[SSW_GPR_S] = gprs_;
  for (unsigned i = 0; i < 4; ++i) {
    const uint64_t a = static_cast<uint64_t>(acc_[i]) & kAccMask;
    e.w[SSW_ACC0L + 2 * i] = static_cast<uint32_t>(a);
    e.w[SSW_ACC0L + 2 * i + 1] = static_cast<uint32_t>(a >> 32);
  }
  for (unsigned w = 0; w < kSsWords; ++w) e.w[w] &= ss_mask(w);
  ss_.push_back(e);
  // Entry updates; mstatus.MIE stays as it is (1 for a legal entry)
  mepc_ = pc_ & ~1u;
  mcause_ = MCAUSE_INTR | ((IRQ_CAUSE_BASE + id) & 0x7Fu);
  mstatus_ = (mstatus_ & MSTATUS_MIE) | MSTATUS_MPIE |
             (static_cast<uint32_t>(priv_) << MSTATUS_MPP_SHIFT);
  priv_ = PRIV_M;
  exc_ = false;
  odlevel_ = p;
  lp_count_[0] = 0;
  lp_count_[1] = 0;
  lb_lock_ = 0;
  pc_ = vector(id);
}

// MRET in machine mode. The model decides between exception return, interrupt return and
// underflow from its own state; only the chain, which depends on the controller's timing, is
// taken from the design's record (and checked).
void Model::exec_mret() {
  if (exc_) {
    mret_standard();
    exc_ = false;
    return;
  }
  if (!ss_.empty()) {
    if (in_.tail_chain) {
      ss_chain();
    } else {
      ss_pop();
    }
    return;
  }
  if (spilled_ > 0) {
    raise(EXC_SS_UNDERFLOW, 0);
    return;
  }
  mret_standard();
}

// MIE <- MPIE, MPIE <- 1, MPP <- U (least-privileged mode), privilege <- MPP, PC <- mepc
void Model::mret_standard() {
  const uint32_t mpp = bits(mstatus_, 12, 11);
  const uint32_t mpie = (mstatus_ & MSTATUS_MPIE) ? MSTATUS_MIE : 0u;
  mstatus_ = mpie | MSTATUS_MPIE;
  priv_ = (mpp == 3) ? PRIV_M : PRIV_U;
  jump(mepc_ & ~1u);
}

void Model::ss_pop() {
  const SsEntry e = ss_.back();
  ss_.pop_back();
  const uint32_t st = e.w[SSW_STATUS];
  mepc_ = e.w[SSW_MEPC] & ~1u;
  mcause_ = e.w[SSW_MCAUSE] & MCAUSE_MASK;
  odlevel_ = bits(st, SSS_LEVEL + 3, SSS_LEVEL);
  priv_ = (bits(st, SSS_PRIV + 1, SSS_PRIV) == 3) ? PRIV_M : PRIV_U;
  uint32_t mpp = bits(st, SSS_MPP + 1, SSS_MPP);
  if (mpp != 3) mpp = 0;  // as a write of mstatus: 01 and 10 give U
  mstatus_ = MSTATUS_MIE | (bit(st, SSS_MPIE) ? MSTATUS_MPIE : 0u) | (mpp << MSTATUS_MPP_SHIFT);
  exc_ = bit(st, SSS_EXC) != 0;
  lb_lock_ = bit(st, SSS_LOCK);
  accsat_ = bits(st, SSS_ACCV + 3, SSS_ACCV);
  sflags_ = bits(st, SSS_SFLAGS + 7, SSS_SFLAGS);
  for (unsigned i = 0; i < 2; ++i) {
    lp_start_[i] = e.w[SSW_LP0START + 3 * i] & ~1u;
    lp_end_[i] = e.w[SSW_LP0START + 3 * i + 1] & ~1u;
    lp_count_[i] = e.w[SSW_LP0START + 3 * i + 2];
  }
  gprsat_ = e.w[SSW_GPR_V] & ~1u;
  gprz_ = e.w[SSW_GPR_Z] | 1u;  // x0 is zero
  gprs_ = e.w[SSW_GPR_S] & ~1u;
  for (unsigned i = 0; i < 4; ++i) {
    const uint64_t a = (static_cast<uint64_t>(e.w[SSW_ACC0L + 2 * i + 1] & 0xFFu) << 32) |
                       e.w[SSW_ACC0L + 2 * i];
    acc_[i] = sext64(a, 40);
  }
  jump(e.w[SSW_RET_PC] & ~1u);
}

void Model::ss_chain() {
  SsEntry& top = ss_.back();
  const unsigned id = in_.intr_id & 0x7Fu;
  const unsigned q = in_.intr_prio & 0xFu;
  const unsigned nsrc = cfg_.irq_sources + IRQ_NUM_INT;
  const unsigned saved = bits(top.w[SSW_STATUS], SSS_LEVEL + 3, SSS_LEVEL);
  if (id >= nsrc) event_fail("tail chain into ID %u: no such source (NSRC = %u)", id, nsrc);
  if (id < nsrc && !class_enabled(id)) {
    event_fail("tail chain into ID %u: its class is disabled in mie (mie = 0x%03x)", id, mie_);
  }
  if (q <= saved) {
    event_fail("tail chain into ID %u: priority %u is not above the saved level %u of the top "
               "entry", id, q, saved);
  }
  if (q <= odthresh_) {
    event_fail("tail chain into ID %u: priority %u is not above odthresh %u", id, q, odthresh_);
  }
  if (in_service(id, false)) {
    event_fail("tail chain into ID %u: the source is in service", id);
  }
  top.w[SSW_STATUS] = (top.w[SSW_STATUS] & ~0x7Fu) | id;
  mcause_ = MCAUSE_INTR | ((IRQ_CAUSE_BASE + id) & 0x7Fu);
  odlevel_ = q;
  lp_count_[0] = 0;
  lp_count_[1] = 0;
  lb_lock_ = 0;
  r_.tail_chain = true;
  r_.intr_id = static_cast<uint8_t>(id);
  r_.intr_prio = static_cast<uint8_t>(q);
  jump(vector(id));
}

// odssctl write: EXC takes bit 16; SPILL removes the oldest hardware entry, FILL inserts the
// staging entry as the oldest; each is ignored when it cannot act, a write with both does no
// command.
void Model::ss_ctl_write(uint32_t v) {
  exc_ = bit(v, SSCTL_EXC) != 0;
  const bool spill = bit(v, SSCTL_SPILL) != 0;
  const bool fill = bit(v, SSCTL_FILL) != 0;
  if (spill && !fill && !ss_.empty()) {
    spilled_ids_.push_back(static_cast<uint8_t>(bits(ss_.front().w[SSW_STATUS], 6, 0)));
    ss_.erase(ss_.begin());
    if (spilled_ < 255) ++spilled_;
  }
  if (fill && !spill && ss_.size() < cfg_.shadow_depth) {
    ss_.insert(ss_.begin(), staging_);
    if (spilled_ > 0) --spilled_;
    if (!spilled_ids_.empty()) spilled_ids_.pop_back();
  }
}

}  // namespace od_ref
