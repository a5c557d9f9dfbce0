// SECDED ECC of the TCMs in the reference model (doc/tcm.rst, ECC; doc/irq.rst, Register map).
// Memory holds the true data of every word; ecc_flip_ holds, per 32-bit TCM word (a DTCM bank
// word, a half of an ITCM line), the 39-bit mask by which the stored code word differs from the
// code word of that data (od_ref_ecc.h). What the model sees and predicts:
//  * ECCCTRL (reset 0x7), ECCINJ fields [4:1], ECCINJLO and ECCINJHI: written by the program's
//    stores only, predicted on loads (the last three once written: their reset values are not
//    specified); ECCINJ.ARM is the design's (another requester's write, a scrub or an
//    initialization may consume the injection at a time the model does not see);
//  * the injection: the next core store to the selected bank of the selected TCM (or the start
//    of its initialization engine) applies the mask to the selected word (ITCM: the selected
//    half of the stored line; initialization: index 0 of the bank);
//  * a full store rewrites its word clean; a partial store merges into the corrected word
//    (clean), or, when the word is checked and uncorrectable, leaves it poisoned (ECCUE is the
//    design's: imprecise); with the check disabled the merge uses the data as read;
//  * a core load of a checked uncorrectable word takes the load access fault; a fetch of one
//    is a fault word; a corrected word reads its true data and is scrubbed (held clean from
//    then on); an unchecked word reads as stored.
// Not visible to the model, so taken from the design: the counters, the record, ECCSTAT,
// ECCINIT, the cycle of a scrub and whether the bank was free to take it, writes by the AXI
// slave and the debug port, wrong-path fetches and killed loads.
#include "od_ref.h"
#include "od_ref_defs.h"
#include "od_ref_ecc.h"

namespace od_ref {

namespace {
constexpr uint64_t kMask39 = (1ull << 39) - 1u;
}  // namespace

// TCM t (0 ITCM, 1 X, 2 Y), bank and ITCM half of a TCM address (doc/tcm.rst, Organisation:
// ITCM bank = offset bit 3, half = bit 2; DTCM bank = offset bit 2)
bool Model::ecc_locate(uint32_t addr, unsigned& tcm, unsigned& bank, unsigned& half) const {
  const Region rg = mem_.region(addr);
  uint32_t base;
  switch (rg) {
    case REGION_ITCM: tcm = 0; base = cfg_.itcm_base; break;
    case REGION_XDTCM: tcm = 1; base = cfg_.xdtcm_base; break;
    case REGION_YDTCM: tcm = 2; base = cfg_.ydtcm_base; break;
    default: return false;
  }
  const uint32_t off = addr - base;
  if (tcm == 0) {
    bank = (off >> 3) & 1u;
    half = (off >> 2) & 1u;
  } else {
    bank = (off >> 2) & 1u;
    half = 0;
  }
  return true;
}

bool Model::ecc_ue_word(uint32_t addr) const {
  unsigned t, b, h;
  if (!ecc_locate(addr, t, b, h)) return false;
  if (!((ecc_ctrl_ >> t) & 1u)) return false;
  auto it = ecc_flip_.find(addr & ~3u);
  if (it == ecc_flip_.end()) return false;
  return ecc::flip_kind(it->second) == ecc::UNCORRECTABLE;
}

// Data of a TCM read: true data when checked (corrected or clean; an uncorrectable word faults
// before its data is used), the stored data bits when the check is disabled.
// A checked read of a corrected word (an ITCM line: with no uncorrectable half) is taken as
// scrubbed: the model then holds the word clean. The design scrubs only when the bank holds no
// merged or held word; the program makes sure it does (no store in flight before the read).
uint32_t Model::ecc_read_word(uint32_t addr, unsigned bytes) const {
  uint32_t v = mem_.read(addr, bytes);
  unsigned t, b, h;
  if (!ecc_locate(addr, t, b, h)) return v;
  auto it = ecc_flip_.find(addr & ~3u);
  if (it == ecc_flip_.end()) return v;
  if ((ecc_ctrl_ >> t) & 1u) {
    if (ecc::flip_kind(it->second) == ecc::CORRECTED) {
      const bool other_ue = (t == 0) && ecc_ue((addr & ~3u) ^ 4u);
      if (!other_ue) ecc_flip_.erase(it);
    }
    return v;
  }
  const uint32_t dflip = static_cast<uint32_t>(it->second) >> (8 * (addr & 3u));
  const uint32_t m = (bytes == 4) ? 0xFFFFFFFFu : ((1u << (8 * bytes)) - 1u);
  return v ^ (dflip & m);
}

void Model::store_mem(uint32_t addr, unsigned bytes, uint32_t d) {
  unsigned t, b, h;
  if (!ecc_locate(addr, t, b, h)) {
    mem_.write(addr, bytes, d);
    return;
  }
  const bool chk = ((ecc_ctrl_ >> t) & 1u) != 0;
  // RAM words the write rewrites: the DTCM word, or both halves of the ITCM line
  const uint32_t w0 = (t == 0) ? (addr & ~7u) : (addr & ~3u);
  const unsigned nw = (t == 0) ? 2u : 1u;
  for (unsigned k = 0; k < nw; ++k) {
    const uint32_t w = w0 + 4u * k;
    auto it = ecc_flip_.find(w);
    const uint64_t f = (it == ecc_flip_.end()) ? 0u : it->second;
    const bool full = (w == (addr & ~3u)) && bytes == 4;
    uint64_t nf = 0;
    if (!full && f != 0) {
      if (chk && ecc::flip_kind(f) == ecc::UNCORRECTABLE) {
        // base word uncorrectable: the merged word is written poisoned
        nf = static_cast<uint64_t>(ecc::kPoison) << 32;
      } else if (!chk) {
        // the merge uses the data as read: the unwritten bytes keep their flipped bits
        const uint32_t dflip = static_cast<uint32_t>(f);
        mem_.write(w, 4, mem_.read(w, 4) ^ dflip);
      }
    }
    if (nf) {
      ecc_flip_[w] = nf;
    } else if (it != ecc_flip_.end()) {
      ecc_flip_.erase(it);
    }
  }
  mem_.write(addr, bytes, d);
  // the armed injection applies to this write of the selected bank
  const unsigned it_t = (ecc_inj_sel_ >> 0) & 3u;
  const unsigned it_b = (ecc_inj_sel_ >> 2) & 1u;
  const unsigned it_h = (ecc_inj_sel_ >> 3) & 1u;
  if (ecc_inj_arm_ && it_t == t && it_b == b) {
    const uint32_t w = (t == 0) ? (w0 + 4u * it_h) : w0;
    const uint64_t m = ((static_cast<uint64_t>(ecc_inj_hi_ & 0x7Fu) << 32) | ecc_inj_lo_);
    const uint64_t nf = (ecc_flip_[w] ^ m) & kMask39;
    if (nf) {
      ecc_flip_[w] = nf;
    } else {
      ecc_flip_.erase(w);
    }
    ecc_inj_arm_ = false;
  }
}

// Stores to the ECC registers (word stores; the program writes them with SW)
void Model::ecc_store_periph(uint32_t off, uint32_t data) {
  switch (off) {
    case PER_ECCCTRL: ecc_ctrl_ = data & 7u; break;
    case PER_ECCINJ:
      ecc_written_ |= 1u;
      ecc_inj_arm_ = (data & 1u) != 0;
      ecc_inj_sel_ = (data >> 1) & 0xFu;
      break;
    case PER_ECCINJLO:
      ecc_written_ |= 2u;
      ecc_inj_lo_ = data;
      break;
    case PER_ECCINJHI:
      ecc_written_ |= 4u;
      ecc_inj_hi_ = data & 0x7Fu;
      break;
    case PER_ECCINIT:
      // each started engine writes 0 with valid check bits to every word of both banks; an
      // armed injection for that TCM applies to its first write (index 0 of the selected bank)
      for (unsigned t = 0; t < 3; ++t) {
        if (!((data >> t) & 1u)) continue;
        const uint32_t base[3] = {cfg_.itcm_base, cfg_.xdtcm_base, cfg_.ydtcm_base};
        const uint32_t size[3] = {cfg_.itcm_bytes, cfg_.xdtcm_bytes, cfg_.ydtcm_bytes};
        for (uint32_t a = 0; a < size[t]; a += 4) mem_.write(base[t] + a, 4, 0);
        for (auto it = ecc_flip_.begin(); it != ecc_flip_.end();) {
          unsigned tt, bb, hh;
          if (ecc_locate(it->first, tt, bb, hh) && tt == t) {
            it = ecc_flip_.erase(it);
          } else {
            ++it;
          }
        }
        const unsigned it_t = ecc_inj_sel_ & 3u;
        if (ecc_inj_arm_ && it_t == t) {
          const unsigned it_b = (ecc_inj_sel_ >> 2) & 1u;
          const unsigned it_h = (ecc_inj_sel_ >> 3) & 1u;
          const uint32_t w = base[t] + ((t == 0) ? (8u * it_b + 4u * it_h) : 4u * it_b);
          const uint64_t m = ((static_cast<uint64_t>(ecc_inj_hi_) << 32) | ecc_inj_lo_);
          if (m & kMask39) ecc_flip_[w] = m & kMask39;
          ecc_inj_arm_ = false;
        }
      }
      break;
    default: break;
  }
}

// ECC register loads the model predicts (word value); false: the design's value is taken
bool Model::ecc_periph_load(uint32_t off, uint32_t& word) const {
  switch (off) {
    case PER_ECCCTRL: word = ecc_ctrl_; return true;
    case PER_ECCINJLO: word = ecc_inj_lo_; return (ecc_written_ & 2u) != 0;
    case PER_ECCINJHI: word = ecc_inj_hi_; return (ecc_written_ & 4u) != 0;
    case PER_ECCINJ:
      // the reset value of the fields is not specified: predicted once the program wrote them
      if (!(ecc_written_ & 1u)) return false;
      word = (ecc_inj_sel_ << 1) | (in_.load_rdata & 1u);
      return true;
    default: return false;
  }
}

}  // namespace od_ref
