// (39,32) SECDED code of the TCMs, written from doc/tcm.rst (ECC, Code) and independent of the
// design: data bit j has the j-th 7-bit value with exactly three bits set (ascending), check bit
// i the column 1 << i; a code word is {c[6:0], d[31:0]} (bit 32 + i is c[i]). Used by the
// reference model (error state of the TCM words) and by its unit tests (self-test of the code).
#ifndef OD_REF_ECC_H
#define OD_REF_ECC_H

#include <cstdint>

namespace od_ref {
namespace ecc {

constexpr unsigned kDataW = 32;
constexpr unsigned kCheckW = 7;
constexpr unsigned kCwW = 39;
constexpr uint8_t kPoison = 0x03;  // check bits XOR this: uncorrectable, syndrome 0x03

enum Kind : unsigned { CLEAN = 0, CORRECTED = 1, UNCORRECTABLE = 2 };

// Column of code-word bit k (0..38)
inline uint8_t col(unsigned k) {
  if (k >= kDataW) return static_cast<uint8_t>(1u << (k - kDataW));
  unsigned n = 0;
  for (unsigned v = 0; v < 128; ++v) {
    if (__builtin_popcount(v) != 3) continue;
    if (n == k) return static_cast<uint8_t>(v);
    ++n;
  }
  return 0;
}

inline uint8_t enc(uint32_t d) {
  uint8_t c = 0;
  for (unsigned j = 0; j < kDataW; ++j) {
    if ((d >> j) & 1u) c ^= col(j);
  }
  return c;
}

inline uint64_t codeword(uint32_t d) { return (static_cast<uint64_t>(enc(d)) << kDataW) | d; }

struct Result {
  Kind kind;
  uint32_t data;    // corrected data (as read when uncorrectable)
  uint8_t syn;      // syndrome
};

// Decodes a 39-bit word as doc/tcm.rst (ECC, Code) defines it
inline Result decode(uint64_t cw) {
  const uint32_t d = static_cast<uint32_t>(cw);
  const uint8_t c = static_cast<uint8_t>((cw >> kDataW) & 0x7Fu);
  const uint8_t s = static_cast<uint8_t>(c ^ enc(d));
  Result r{CLEAN, d, s};
  if (s == 0) return r;
  if (__builtin_popcount(s) == 1) {
    r.kind = CORRECTED;
    return r;
  }
  for (unsigned j = 0; j < kDataW; ++j) {
    if (col(j) == s) {
      r.kind = CORRECTED;
      r.data = d ^ (1u << j);
      return r;
    }
  }
  r.kind = UNCORRECTABLE;
  return r;
}

// Syndrome and kind of a word whose stored bits differ from its code word by the 39-bit mask
// `flip` (the syndrome of a flip mask is the XOR of the columns of its bits, whatever the data)
inline uint8_t flip_syn(uint64_t flip) {
  uint8_t s = 0;
  for (unsigned k = 0; k < kCwW; ++k) {
    if ((flip >> k) & 1u) s ^= col(k);
  }
  return s;
}

inline Kind syn_kind(uint8_t s) {
  if (s == 0) return CLEAN;
  if (__builtin_popcount(s) == 1) return CORRECTED;
  for (unsigned j = 0; j < kDataW; ++j) {
    if (col(j) == s) return CORRECTED;
  }
  return UNCORRECTABLE;
}

inline Kind flip_kind(uint64_t flip) { return syn_kind(flip_syn(flip)); }

}  // namespace ecc
}  // namespace od_ref

#endif  // OD_REF_ECC_H
