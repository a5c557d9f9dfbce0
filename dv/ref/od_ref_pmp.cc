// Physical memory protection of the reference model: CSR read and write rules and the access
// decision (od_ref_pmp.h; doc/pmp.rst).
#include "od_ref_pmp.h"

#include "od_ref.h"

namespace od_ref {

namespace {

constexpr uint64_t kSpace = 1ull << 34;  // physical address space of pmpaddr (bits 33:2)

}  // namespace

Pmp::Pmp(unsigned regions) : n_(valid_regions(regions) ? regions : kMaxEntries) {
  for (unsigned i = 0; i < kMaxEntries; ++i) {
    cfg_[i] = 0;
    addr_[i] = 0;
  }
  decode();
}

void Pmp::decode() {
  any_on_ = false;
  for (unsigned i = 0; i < kMaxEntries; ++i) {
    lo_[i] = 0;
    hi_[i] = 0;
    on_[i] = i < n_ && range(i, lo_[i], hi_[i]);
    any_on_ = any_on_ || on_[i];
  }
}

uint32_t Pmp::read(uint16_t a) const {
  if (a >= kCfg0 && a <= kCfgLast) {
    const unsigned first = (a - kCfg0) * 4u;  // entry of byte 0
    uint32_t v = 0;
    for (unsigned j = 0; j < 4; ++j) v |= static_cast<uint32_t>(cfg(first + j)) << (8 * j);
    return v;
  }
  if (a >= kAddr0 && a <= kAddrLast) return addr(a - kAddr0);
  return 0;
}

bool Pmp::addr_locked(unsigned i) const {
  if (locked(i)) return true;
  if (i + 1 < n_ && locked(i + 1) && ((cfg_[i + 1] & CFG_A) >> 3) == A_TOR) return true;
  return false;
}

uint32_t Pmp::write(uint16_t a, uint32_t v) {
  if (a >= kCfg0 && a <= kCfgLast) {
    const unsigned first = (a - kCfg0) * 4u;
    // The lock state before the write decides for every byte (one byte cannot lock another
    // byte of the same write).
    bool was_locked[4];
    for (unsigned j = 0; j < 4; ++j) was_locked[j] = first + j < n_ && locked(first + j);
    for (unsigned j = 0; j < 4; ++j) {
      const unsigned e = first + j;
      if (e >= n_ || was_locked[j]) continue;
      uint8_t b = static_cast<uint8_t>(v >> (8 * j));
      b &= static_cast<uint8_t>(CFG_L | CFG_A | CFG_X | CFG_W | CFG_R);  // [6:5] read 0
      if ((b & CFG_R) == 0) b &= static_cast<uint8_t>(~CFG_W);           // R = 0, W = 1
      cfg_[e] = b;
    }
    decode();
    return read(a);
  }
  if (a >= kAddr0 && a <= kAddrLast) {
    const unsigned i = a - kAddr0;
    if (i < n_ && !addr_locked(i)) addr_[i] = v;
    decode();
    return read(a);
  }
  return 0;
}

bool Pmp::range(unsigned i, uint64_t& lo, uint64_t& hi) const {
  const uint64_t a = addr_[i];
  switch ((cfg_[i] & CFG_A) >> 3) {
    case A_TOR:
      lo = (i == 0) ? 0 : (static_cast<uint64_t>(addr_[i - 1]) << 2);
      hi = a << 2;
      return lo < hi;
    case A_NA4:
      lo = a << 2;
      hi = lo + 4;
      return true;
    case A_NAPOT: {
      unsigned t = 0;  // trailing ones
      while (t < 32 && ((a >> t) & 1u)) ++t;
      if (t == 32) {
        lo = 0;
        hi = kSpace;
        return true;
      }
      const uint64_t size = 1ull << (t + 3);
      lo = (a << 2) & ~(size - 1u);
      hi = lo + size;
      return true;
    }
    default:
      return false;
  }
}

bool Pmp::allow(uint32_t addr, unsigned bytes, Access acc, bool machine) const {
  const uint64_t a_lo = addr;
  const uint64_t a_hi = a_lo + bytes;
  if (!any_on_) return machine;
  for (unsigned i = 0; i < n_; ++i) {
    if (!on_[i]) continue;
    const uint64_t lo = lo_[i];
    const uint64_t hi = hi_[i];
    if (a_hi <= lo || a_lo >= hi) continue;  // holds no byte of the access
    if (a_lo < lo || a_hi > hi) return false;  // holds some bytes only
    if (machine && !locked(i)) return true;
    const uint8_t need = acc == ACC_LOAD ? CFG_R : (acc == ACC_STORE ? CFG_W : CFG_X);
    return (cfg_[i] & need) != 0;
  }
  return machine;
}

// Model hooks: the configuration (Cfg.pmp_regions) and the check with the privilege of the
// current instruction (mstatus.MPRV does not exist, so loads and stores use it too).
bool Model::set_pmp_regions(unsigned n) {
  if (!Pmp::valid_regions(n)) return false;
  cfg_.pmp_regions = n;
  pmp_ = Pmp(n);
  return true;
}

bool Model::pmp_allows(uint32_t addr, unsigned bytes, Pmp::Access acc) const {
  return pmp_.allow(addr, bytes, acc, priv_ == PRIV_M);
}

}  // namespace od_ref
