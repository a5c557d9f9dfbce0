// Physical memory protection of the reference model (doc/pmp.rst; RISC-V privileged
// architecture, "Physical Memory Protection"): the pmpcfg0..15 and pmpaddr0..63 CSRs with
// their WARL and lock rules, and the access decision for loads, stores and instruction-fetch
// parcels. Entries are evaluated as byte ranges [lo, hi) of the 34-bit physical address space;
// the lowest-numbered entry that holds any byte of an access decides, and it must hold every
// byte. Written from the specification; it shares nothing with the design's implementation.
#ifndef OD_REF_PMP_H
#define OD_REF_PMP_H

#include <cstdint>

namespace od_ref {

class Pmp {
 public:
  static constexpr unsigned kMaxEntries = 16;  // entries with a byte in pmpcfg0..3
  static constexpr uint16_t kCfg0 = 0x3A0;     // pmpcfg0..15: 0x3A0..0x3AF
  static constexpr uint16_t kCfgLast = 0x3AF;
  static constexpr uint16_t kAddr0 = 0x3B0;    // pmpaddr0..63: 0x3B0..0x3EF
  static constexpr uint16_t kAddrLast = 0x3EF;

  // pmpNcfg fields
  enum : uint8_t { CFG_R = 0x01, CFG_W = 0x02, CFG_X = 0x04, CFG_A = 0x18, CFG_L = 0x80 };
  enum : uint8_t { A_OFF = 0, A_TOR = 1, A_NA4 = 2, A_NAPOT = 3 };
  enum Access : uint8_t { ACC_LOAD, ACC_STORE, ACC_FETCH };

  // regions: implemented entries (Cfg.pmp_regions), 1..kMaxEntries. Reset state: every entry
  // OFF, unlocked, no permission, pmpaddr 0.
  explicit Pmp(unsigned regions);

  static bool valid_regions(unsigned n) { return n >= 1 && n <= kMaxEntries; }
  // Every number of 0x3A0..0x3AF and 0x3B0..0x3EF is a PMP CSR (implemented entry or not).
  static bool is_csr(uint16_t a) { return a >= kCfg0 && a <= kAddrLast; }

  unsigned regions() const { return n_; }
  uint32_t read(uint16_t a) const;
  // Applies a CSR write with the WARL and lock rules; returns the value read back.
  uint32_t write(uint16_t a, uint32_t v);

  // True when an access of `bytes` bytes at `addr` (naturally aligned) is allowed.
  bool allow(uint32_t addr, unsigned bytes, Access acc, bool machine) const;

  uint8_t cfg(unsigned i) const { return i < n_ ? cfg_[i] : 0; }
  uint32_t addr(unsigned i) const { return i < n_ ? addr_[i] : 0; }

 private:
  // Byte range [lo, hi) of entry i in the 34-bit space; false when it matches nothing.
  bool range(unsigned i, uint64_t& lo, uint64_t& hi) const;
  // Decodes every entry's range into lo_/hi_/on_ (after each CSR write): the access check
  // then reads the decoded ranges, as the design's comparators do.
  void decode();
  bool locked(unsigned i) const { return (cfg_[i] & CFG_L) != 0; }
  // pmpaddr i may not be written: its entry is locked, or entry i + 1 is a locked TOR entry.
  bool addr_locked(unsigned i) const;

  unsigned n_;
  uint8_t cfg_[kMaxEntries];
  uint32_t addr_[kMaxEntries];
  uint64_t lo_[kMaxEntries];
  uint64_t hi_[kMaxEntries];
  bool on_[kMaxEntries];
  bool any_on_;  // some entry matches an address
};

}  // namespace od_ref

#endif  // OD_REF_PMP_H
