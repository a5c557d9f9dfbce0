// Address generation: the pointer update rule (linear, modulo with one correction,
// bit-reversed reverse-carry add), the dual X/Y load (custom-1), address-register loads and
// stores (custom-2) and address-register control (custom-3, f3 = 101).
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

namespace {

uint32_t bitrev32(uint32_t x) {
  x = ((x >> 1) & 0x55555555u) | ((x & 0x55555555u) << 1);
  x = ((x >> 2) & 0x33333333u) | ((x & 0x33333333u) << 2);
  x = ((x >> 4) & 0x0F0F0F0Fu) | ((x & 0x0F0F0F0Fu) << 4);
  x = ((x >> 8) & 0x00FF00FFu) | ((x & 0x00FF00FFu) << 8);
  return (x >> 16) | (x << 16);
}

}  // namespace

// upd(a, s) of doc/isa.rst for address register ar (its mode, base and length).
uint32_t Model::upd(unsigned ar, uint32_t a, uint32_t s) const {
  if (bit(armode_, ar)) {
    // Reverse-carry addition: carries run from bit 31 towards bit 0; the carry out of bit 0 is
    // dropped. Equal to a normal addition of the bit-reversed operands, reversed back.
    return bitrev32(bitrev32(a) + bitrev32(s));
  }
  const uint32_t l = ar_l_[ar];
  const uint32_t n = a + s;
  if (l == 0) return n;
  const uint32_t b = ar_b_[ar];
  if (static_cast<int32_t>(s) >= 0) {
    if (n >= b + l) return n - l;
  } else if (n < b) {
    return n + l;
  }
  return n;
}

void Model::exec_dual_load(uint32_t in) {
  const unsigned rdx = f_rd(in);
  const unsigned rdy = f_rs2(in);
  const unsigned arx = bits(in, 14, 12);
  const unsigned ary = bits(in, 17, 15);
  if (f_funct2(in) != 0 || bits(in, 19, 18) != 0 || arx == ary || (rdx == rdy && rdx != 0)) {
    illegal();
    return;
  }
  if (!predicate(in, PRED_GPR, rdx)) return;
  const uint32_t ax = ar_a_[arx];
  const uint32_t ay = ar_a_[ary];
  // Each half is a 32-bit load at a with its upper halfword at upd(a, 2) (the modulo wrap of
  // its own register). X half first; each half: misaligned by the 32-bit load rule, then
  // outside its DTCM, then denied by the PMP (lower halfword, then upper); mtval is a.
  const uint32_t ax2 = bit(armode_, arx) ? ax + 2u : upd(arx, ax, 2);
  const uint32_t ay2 = bit(armode_, ary) ? ay + 2u : upd(ary, ay, 2);
  if (ld32_misaligned(ax, ax2)) {
    raise(EXC_LOAD_MISALIGNED, ax);
    return;
  }
  if (mem_.region(ax) != REGION_XDTCM || !ld32_pmp_allows(ax, ax2)) {
    raise(EXC_LOAD_ACCESS, ax);
    return;
  }
  if (ld32_misaligned(ay, ay2)) {
    raise(EXC_LOAD_MISALIGNED, ay);
    return;
  }
  if (mem_.region(ay) != REGION_YDTCM || !ld32_pmp_allows(ay, ay2)) {
    raise(EXC_LOAD_ACCESS, ay);
    return;
  }
  // An uncorrectable word read by either half (doc/tcm.rst, ECC): after the PMP denials of
  // both halves, X half first; mtval the half's address
  if (ecc_ue(ax) || ecc_ue(ax2)) {
    raise(EXC_LOAD_ACCESS, ax);
    return;
  }
  if (ecc_ue(ay) || ecc_ue(ay2)) {
    raise(EXC_LOAD_ACCESS, ay);
    return;
  }
  const uint32_t vx = ld32(ax, ax2);
  const uint32_t vy = ld32(ay, ay2);
  rec_mem(0, MEMK_LOAD, ax, 4, 0, vx);
  rec_mem(1, MEMK_LOAD, ay, 4, 0, vy);
  wr_ar(0, arx, upd(arx, ax, ar_m_[arx]));
  wr_ar(1, ary, upd(ary, ay, ar_m_[ary]));
  wr_gpr(rdx, vx, false);
  wr_gpr2(rdy, vy, false);
}

void Model::exec_ar_mem(uint32_t in) {
  const unsigned f3 = f_funct3(in);
  const bool store = (f3 == 3 || f3 == 6 || f3 == 7);
  unsigned bytes;
  switch (f3) {
    case 0: case 3: case 4: bytes = 1; break;
    case 1: case 5: case 6: bytes = 2; break;
    default: bytes = 4; break;
  }
  const unsigned mode = (bit(in, 25) << 2) | bits(in, 19, 18);
  const unsigned ar = bits(in, 17, 15);
  const unsigned off_lo = store ? bits(in, 11, 7) : bits(in, 24, 20);
  const unsigned off6 = (bit(in, 26) << 5) | off_lo;
  const unsigned rd = bits(in, 11, 7);
  const unsigned rs2 = bits(in, 24, 20);
  if (mode >= 6 || ((mode == 0 || mode == 2) && off6 != 0) || (mode == 4 && bit(in, 26))) {
    illegal();
    return;
  }
  if (!predicate(in, store ? PRED_STATIC_ONLY : PRED_GPR, rd)) return;
  const uint32_t a = ar_a_[ar];
  const uint32_t step = static_cast<uint32_t>(sext(off6, 6)) * bytes;
  uint32_t addr;
  uint32_t na = a;
  bool update = false;
  switch (mode) {
    case 0: addr = a; na = upd(ar, a, ar_m_[ar]); update = true; break;         // POSTM
    case 1: addr = a; na = upd(ar, a, step); update = true; break;              // POSTI
    case 2: na = upd(ar, a, ar_m_[ar]); addr = na; update = true; break;        // PREM
    case 3: na = upd(ar, a, step); addr = na; update = true; break;             // PREI
    case 4: addr = a + x_[off_lo]; break;                                      // IDXR
    default: addr = a + step; break;                                           // IDXI
  }
  // Upper-halfword address of the word load (doc/isa.rst, 32-bit loads in the DTCMs): the
  // update rule applied to the access's own step plus 2 for the update modes, so that a modulo
  // buffer wraps inside the access; addr + 2 for the indexed modes and bit-reversed registers.
  uint32_t addr2 = addr + 2u;
  if (!bit(armode_, ar)) {
    switch (mode) {
      case 0: case 1: addr2 = upd(ar, a, 2); break;                              // POSTM, POSTI
      case 2: addr2 = upd(ar, a, ar_m_[ar] + 2u); break;                         // PREM
      case 3: addr2 = upd(ar, a, step + 2u); break;                              // PREI
      default: break;
    }
  }
  const bool word_load = !store && bytes == 4;
  const int fault = word_load ? ld32_fault(addr, addr2) : data_fault(addr, bytes, store);
  if (fault >= 0) {
    raise(static_cast<uint8_t>(fault), addr);
    return;
  }
  if (store) {
    uint32_t d = x_[rs2];
    if (bytes < 4) d &= (1u << (8 * bytes)) - 1u;
    store_mem(addr, bytes, d);
    store_periph(addr, d);
    rec_mem(0, MEMK_STORE, addr, bytes, d, 0);
  } else {
    uint32_t v = word_load ? ld32(addr, addr2) : load(addr, bytes);
    if (f3 == 0) v = static_cast<uint32_t>(sext(v, 8));
    if (f3 == 1) v = static_cast<uint32_t>(sext(v, 16));
    rec_mem(0, MEMK_LOAD, addr, bytes, 0, v);
    wr_gpr(rd, v, false);
  }
  if (update) wr_ar(0, ar, na);
}

void Model::exec_ar_ctl(uint32_t in) {
  const unsigned f2 = f_funct2(in);
  switch (f2) {
    case 0: {  // ARWR
      if (f_rs2(in) != 0) break;
      if (!predicate(in, PRED_STATIC_ONLY, 0)) return;
      const unsigned ar = bits(in, 9, 7);
      const uint32_t v = x_[f_rs1(in)];
      switch (bits(in, 11, 10)) {
        case 0: wr_ar(0, ar, v); break;
        case 1:
          ar_m_[ar] = v;
          rec_xs(static_cast<uint16_t>(CSR_AR_M0 + ar), v);
          break;
        case 2:
          ar_b_[ar] = v;
          rec_xs(static_cast<uint16_t>(CSR_AR_B0 + ar), v);
          break;
        default:
          ar_l_[ar] = v;
          rec_xs(static_cast<uint16_t>(CSR_AR_L0 + ar), v);
          break;
      }
      return;
    }
    case 1: {  // ARRD
      if (f_rs2(in) != 0) break;
      const unsigned rd = f_rd(in);
      if (!predicate(in, PRED_GPR, rd)) return;
      const unsigned ar = bits(in, 17, 15);
      uint32_t v;
      switch (bits(in, 19, 18)) {
        case 0: v = ar_a_[ar]; break;
        case 1: v = ar_m_[ar]; break;
        case 2: v = ar_b_[ar]; break;
        default: v = ar_l_[ar]; break;
      }
      wr_gpr(rd, v, false);
      return;
    }
    case 2: {  // ARADDI
      if (bits(in, 11, 10) != 0) break;
      if (!predicate(in, PRED_STATIC_ONLY, 0)) return;
      const unsigned ar = bits(in, 9, 7);
      wr_ar(0, ar, upd(ar, ar_a_[ar], static_cast<uint32_t>(sext(bits(in, 24, 15), 10))));
      return;
    }
    default: {  // LBCTL: only [21:20] may be nonzero
      if (bits(in, 24, 22) != 0 || bits(in, 19, 15) != 0 || bits(in, 11, 7) != 0) break;
      if (!predicate(in, PRED_STATIC_ONLY, 0)) return;
      const unsigned op = bits(in, 21, 20);
      if (op == 0) lb_lock_ = 0;
      if (op == 1) lb_lock_ = 1;
      // 10 unlock all, 11 invalidate all: loop-buffer contents only, not modelled. The record
      // reports odlbctl as the CSR write of the same effect: lock mode, unlock (1), inval (2).
      rec_xs(CSR_ODLBCTL, (lb_lock_ & 1u) | (op == 2 ? 2u : 0u) | (op == 3 ? 4u : 0u));
      return;
    }
  }
  illegal();
}

}  // namespace od_ref
