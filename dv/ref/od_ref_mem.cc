// Reference model memory: sparse byte store over the whole 32-bit space, region decode of
// od_pkg::addr_region(), and the access rules (TCMs accessible, core-local region faults,
// AXI space faults unless enabled, fetch only from the ITCM unless AXI fetch is enabled) and
// the PMP check of every data access and fetch parcel (od_ref_pmp.cc).
#include <cstring>

#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

Memory::Memory(const Config& cfg) {
  const uint32_t base[3] = {cfg.itcm_base, cfg.xdtcm_base, cfg.ydtcm_base};
  const uint32_t size[3] = {cfg.itcm_bytes, cfg.xdtcm_bytes, cfg.ydtcm_bytes};
  for (unsigned i = 0; i < 3; ++i) {
    tcm_[i].base = base[i];
    tcm_[i].mask = ~(size[i] - 1u);
    tcm_[i].data.assign(size[i], 0);
  }
  periph_base_ = cfg.periph_base;
  periph_mask_ = ~(cfg.periph_bytes - 1u);
}

Region Memory::region(uint32_t a) const {
  if ((a & tcm_[0].mask) == tcm_[0].base) return REGION_ITCM;
  if ((a & tcm_[1].mask) == tcm_[1].base) return REGION_XDTCM;
  if ((a & tcm_[2].mask) == tcm_[2].base) return REGION_YDTCM;
  if ((a & periph_mask_) == periph_base_) return REGION_PERIPH;
  return REGION_AXI;
}

const uint8_t* Memory::ptr(uint32_t a) const {
  for (const Flat& t : tcm_) {
    if ((a & t.mask) == t.base) return t.data.data() + (a & ~t.mask);
  }
  auto it = pages_.find(a >> kPageBits);
  if (it == pages_.end()) return nullptr;
  return it->second.get() + (a & ((1u << kPageBits) - 1u));
}

uint8_t* Memory::wptr(uint32_t a) {
  for (Flat& t : tcm_) {
    if ((a & t.mask) == t.base) return t.data.data() + (a & ~t.mask);
  }
  auto& page = pages_[a >> kPageBits];
  if (!page) {
    page.reset(new uint8_t[1u << kPageBits]);
    std::memset(page.get(), 0, 1u << kPageBits);
  }
  return page.get() + (a & ((1u << kPageBits) - 1u));
}

uint8_t Memory::read8(uint32_t a) const {
  const uint8_t* p = ptr(a);
  return p ? *p : 0;
}

void Memory::write8(uint32_t a, uint8_t d) { *wptr(a) = d; }

uint32_t Memory::read(uint32_t a, unsigned bytes) const {
  const uint8_t* p = ptr(a);
  if (!p) return 0;
  uint32_t v = 0;
  for (unsigned i = 0; i < bytes; ++i) v |= static_cast<uint32_t>(p[i]) << (8 * i);
  return v;
}

void Memory::write(uint32_t a, unsigned bytes, uint32_t d) {
  uint8_t* p = wptr(a);
  for (unsigned i = 0; i < bytes; ++i) p[i] = static_cast<uint8_t>(d >> (8 * i));
}

// -1 when the access may proceed, else the exception code. Misalignment is checked first.
int Model::data_fault(uint32_t addr, unsigned bytes, bool store) const {
  if (addr & (bytes - 1u)) return store ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
  Region rg = mem_.region(addr);
  bool ok = rg <= REGION_YDTCM || (rg == REGION_AXI && cfg_.axi_data);
  // Region rule and PMP denial give the same cause and mtval (doc/pmp.rst, fault order)
  ok = ok && pmp_allows(addr, bytes, store ? Pmp::ACC_STORE : Pmp::ACC_LOAD);
  if (ok) return -1;
  return store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
}

bool Model::fetch16(uint32_t addr, uint32_t& half) const {
  Region rg = mem_.region(addr);
  if (rg != REGION_ITCM && !(rg == REGION_AXI && cfg_.axi_fetch)) return false;
  if (!pmp_allows(addr, 2, Pmp::ACC_FETCH)) return false;  // one parcel, X needed
  half = mem_.read(addr, 2);
  return true;
}

}  // namespace od_ref
