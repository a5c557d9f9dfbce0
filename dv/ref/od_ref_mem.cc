// Reference model memory: sparse byte store over the 32-bit space without the core-local
// region, region decode of od_pkg::addr_region(), and the access rules (TCMs accessible,
// core-local region through its register map (doc/irq.rst, Register map), AXI space faults
// unless enabled, fetch only from the ITCM unless AXI fetch is enabled) and the PMP check of
// every data access and fetch parcel (od_ref_pmp.cc), core-local accesses included.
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
  if ((a & periph_mask_) == periph_base_) return nullptr;
  auto it = pages_.find(a >> kPageBits);
  if (it == pages_.end()) return nullptr;
  return it->second.get() + (a & ((1u << kPageBits) - 1u));
}

uint8_t* Memory::wptr(uint32_t a) {
  for (Flat& t : tcm_) {
    if ((a & t.mask) == t.base) return t.data.data() + (a & ~t.mask);
  }
  if ((a & periph_mask_) == periph_base_) return nullptr;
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

void Memory::write8(uint32_t a, uint8_t d) {
  uint8_t* p = wptr(a);
  if (p) *p = d;
}

uint32_t Memory::read(uint32_t a, unsigned bytes) const {
  const uint8_t* p = ptr(a);
  if (!p) return 0;
  uint32_t v = 0;
  for (unsigned i = 0; i < bytes; ++i) v |= static_cast<uint32_t>(p[i]) << (8 * i);
  return v;
}

void Memory::write(uint32_t a, unsigned bytes, uint32_t d) {
  uint8_t* p = wptr(a);
  if (!p) return;
  for (unsigned i = 0; i < bytes; ++i) p[i] = static_cast<uint8_t>(d >> (8 * i));
}

// -1 when the access may proceed, else the exception code. Misalignment is checked first.
int Model::data_fault(uint32_t addr, unsigned bytes, bool store) const {
  if (addr & (bytes - 1u)) return store ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
  Region rg = mem_.region(addr);
  // A bus error of an AXI load is a precise load access fault; only the design knows the
  // slave's response, so its trap is taken when it names this access.
  if (!store && rg == REGION_AXI && cfg_.axi_data && in_.dut_trap &&
      in_.dut_cause == EXC_LOAD_ACCESS && in_.dut_tval == addr) {
    return EXC_LOAD_ACCESS;
  }
  bool ok = rg <= REGION_YDTCM || (rg == REGION_AXI && cfg_.axi_data) ||
            (rg == REGION_PERIPH &&
             (periph_mapped(addr) || trace_mapped(addr, store) || icache_mapped(addr)));
  // Region rule and PMP denial give the same cause and mtval (doc/pmp.rst, fault order)
  ok = ok && pmp_allows(addr, bytes, store ? Pmp::ACC_STORE : Pmp::ACC_LOAD);
  // An uncorrectable TCM word read by a core load: precise load access fault (doc/tcm.rst, ECC)
  if (ok && !store && ecc_ue(addr)) return EXC_LOAD_ACCESS;
  if (ok) return -1;
  return store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
}

// Data of a load that passed data_fault(), before sign extension. A core-local register changes
// with time: its value is the one the design read (the low bytes of the access size), except for
// the registers whose value the model knows: INFO and ICINFO (constant), MSIP (written by
// stores only) and the written fields of ICINJ.
uint32_t Model::load(uint32_t addr, unsigned bytes) const {
  if (mem_.region(addr) != REGION_PERIPH) return ecc_read(addr, bytes);
  const uint32_t mask = (bytes == 4) ? 0xFFFFFFFFu : ((1u << (8 * bytes)) - 1u);
  const uint32_t off = (addr - cfg_.periph_base) & (cfg_.periph_bytes - 1u);
  const uint32_t nsrc = cfg_.irq_sources + IRQ_NUM_INT;
  uint32_t word;
  switch (off & ~3u) {
    case PER_INFO: word = nsrc | (cfg_.irq_sources << 8) | (16u << 16) | (2u << 24); break;
    case PER_MSIP: word = msip_; break;
    case PER_TRRAMSZ:
      if (cfg_.trace_ram_bytes == 0u) return in_.load_rdata & mask;
      word = cfg_.trace_ram_bytes;
      break;
    case PER_ICINFO:
      // [15:0] sets, [19:16] ways, [27:24] log2 of the line bytes
      if (cfg_.icache_bytes == 0u) return in_.load_rdata & mask;
      word = (cfg_.icache_bytes >> (IC_LINE_LOG2 + 1)) | (IC_WAYS << 16) | (IC_LINE_LOG2 << 24);
      break;
    case PER_ICINJ:
      // TAG [1], WORD [2], LINE [4:3] as the program wrote them (reset 0); ARM [0] is the
      // design's: it clears when the next line is written into the arrays, at a time of the
      // fetch stream the model does not see
      if (cfg_.icache_bytes == 0u) return in_.load_rdata & mask;
      word = (icinj_sel_ << 1) | (((off & 3u) == 0u) ? (in_.load_rdata & 1u) : 0u);
      break;
    default:
      if (!ecc_periph_load(off & ~3u, word)) return in_.load_rdata & mask;
      break;
  }
  return (word >> (8 * (off & 3u))) & mask;
}

// 32-bit load rule (doc/isa.rst, 32-bit loads in the DTCMs). With a in the X or Y DTCM the load
// is two halfwords, at a (bits 15:0) and at the upper-halfword address a2 (bits 31:16, the
// modulo wrap of a + 2 for the address-register forms): misaligned when either is odd or a2 is
// not in the DTCM of a. Anywhere else it is the word at a, misaligned unless a is word aligned.
bool Model::ld32_misaligned(uint32_t a, uint32_t a2) const {
  if (a & 1u) return true;
  const Region rg = mem_.region(a);
  if (is_dtcm(rg)) return (a2 & 1u) != 0 || mem_.region(a2) != rg;
  return (a & 2u) != 0;
}

// The PMP sees a DTCM load as the halfword at a, then the halfword at a2 (each checked with the
// word that holds it: the grain is 4 bytes); any other 32-bit load as the word at a.
bool Model::ld32_pmp_allows(uint32_t a, uint32_t a2) const {
  if (!is_dtcm(mem_.region(a))) return pmp_allows(a, 4, Pmp::ACC_LOAD);
  return pmp_allows(a, 2, Pmp::ACC_LOAD) && pmp_allows(a2, 2, Pmp::ACC_LOAD);
}

// Misaligned first, then region and PMP (the same cause and mtval = a, also when the cause lies
// in the upper halfword). Outside the DTCMs this is the word rule of data_fault().
int Model::ld32_fault(uint32_t a, uint32_t a2) const {
  if (ld32_misaligned(a, a2)) return EXC_LOAD_MISALIGNED;
  if (!is_dtcm(mem_.region(a))) return data_fault(a, 4, false);
  if (!ld32_pmp_allows(a, a2)) return EXC_LOAD_ACCESS;
  // both words read for the load count (mtval a also when only the upper halfword's is in error)
  return (ecc_ue(a) || ecc_ue(a2)) ? EXC_LOAD_ACCESS : -1;
}

uint32_t Model::ld32(uint32_t a, uint32_t a2) const {
  if (!is_dtcm(mem_.region(a))) return load(a, 4);
  return ecc_read(a, 2) | (ecc_read(a2, 2) << 16);
}

// Store to the core-local region: the model keeps MSIP [0] (the byte at offset 0 holds it).
void Model::store_periph(uint32_t addr, uint32_t data) {
  if (mem_.region(addr) != REGION_PERIPH) return;
  const uint32_t off = (addr - cfg_.periph_base) & (cfg_.periph_bytes - 1u);
  if (off == PER_MSIP) msip_ = data & 1u;
  // ICINJ [4:1] are in its byte 0: a store that writes byte 0 sets them
  if (cfg_.icache_bytes != 0u && off == PER_ICINJ) icinj_sel_ = (data >> 1) & 0xFu;
  ecc_store_periph(off, data);
}

// Instruction cache registers (doc/icache.rst, Register and CSR map): ICINFO, ICPERRCNT,
// ICPREC, ICPRECADDR and ICINJ; every other offset of 0x3200 .. 0x32FF answers with an error
// (a precise access fault), as does the whole window without the cache. ICPERRCNT, ICPREC and
// ICPRECADDR count and record parity events of lookups (wrong-path fetches included) and are
// the design's values.
bool Model::icache_mapped(uint32_t addr) const {
  if (cfg_.icache_bytes == 0u) return false;
  const uint32_t off = (addr - cfg_.periph_base) & (cfg_.periph_bytes - 1u) & ~3u;
  return off >= PER_ICINFO && off <= PER_ICINJ;
}

// Trace encoder (doc/trace.rst, Registers): the twelve registers at 0x3300 .. 0x332C (any size;
// a store to a read-only one is ignored, not refused) and the RAM window at 0x8000 below
// Cfg.trace_ram_bytes (loads; a store there is ignored); loads and stores above the RAM size
// fault
bool Model::trace_mapped(uint32_t addr, bool store) const {
  (void)store;
  if (cfg_.trace_ram_bytes == 0u) return false;
  const uint32_t off = (addr - cfg_.periph_base) & (cfg_.periph_bytes - 1u) & ~3u;
  if (off >= PER_TRACE && off <= PER_TRACE_LAST) return true;
  return off >= PER_TRWIN && off < PER_TRWIN + cfg_.trace_ram_bytes && off < PER_TRWIN_END;
}

// Offset decode of the register map of doc/irq.rst: CTRL and MINT for every ID below
// NSRC = N + 5, PEND, PCLR and INSERV for every word w below ceil(NSRC / 32), and the single
// registers. Bits [1:0] of the offset select a byte of the word and are not decoded.
bool Model::periph_mapped(uint32_t addr) const {
  const uint32_t off = (addr - cfg_.periph_base) & (cfg_.periph_bytes - 1u) & ~3u;
  const uint32_t nsrc = cfg_.irq_sources + IRQ_NUM_INT;
  const uint32_t nw = (nsrc + 31u) / 32u;
  if (off < PER_MINT) return (off - PER_CTRL) / 4u < nsrc;
  if (off < PER_PEND) return (off - PER_MINT) / 4u < nsrc;
  if (off < PER_PCLR) return (off - PER_PEND) / 4u < nw;
  if (off < PER_INSERV) return (off - PER_PCLR) / 4u < nw;
  if (off < PER_INSERV + 0x80u) return (off - PER_INSERV) / 4u < nw;
  switch (off) {
    case PER_INFO:
    case PER_CAND:
    case PER_BERRST:
    case PER_BERRADDR:
    case PER_MSIP:
    case PER_MTIMECMP_LO:
    case PER_MTIMECMP_HI:
    case PER_MTIME_LO:
    case PER_MTIME_HI:
    case PER_TCMSTARVE:
    case PER_ECCCTRL:
    case PER_ECCSTAT:
    case PER_ECCINIT:
    case PER_ECCCNT:
    case PER_ECCCNT + 4:
    case PER_ECCCNT + 8:
    case PER_ECCREC:
    case PER_ECCRECOFF:
    case PER_ECCINJ:
    case PER_ECCINJLO:
    case PER_ECCINJHI:
      return true;
    default:
      return false;
  }
}

bool Model::fetch16(uint32_t addr, uint32_t& half) const {
  Region rg = mem_.region(addr);
  if (rg != REGION_ITCM && !(rg == REGION_AXI && cfg_.axi_fetch)) return false;
  // A bus error of an AXI fetch line: the design's instruction access fault at this halfword
  if (rg == REGION_AXI && in_.dut_trap && in_.dut_cause == EXC_INSTR_ACCESS &&
      in_.dut_tval == addr) {
    return false;
  }
  // One parcel, X needed, at the privilege the instruction executes in: an interrupt entry has
  // switched to machine mode before the handler's first fetch (doc/pmp.rst, fetch privilege)
  if (!pmp_allows(addr, 2, Pmp::ACC_FETCH)) return false;
  // An uncorrectable ITCM word is a fault word of fetch, like a PMP-denied one
  if (ecc_ue(addr)) return false;
  half = ecc_read(addr, 2);
  return true;
}

}  // namespace od_ref
