// F extension: corner values worked out by hand from the RISC-V F specification and IEEE 754
// (signed zeros, infinities, NaN propagation, every rounding mode on halfway cases, overflow
// and underflow thresholds with tininess after rounding, subnormal results, conversion
// saturation), checked through fp::compute and through the instructions with static and
// dynamic rounding modes; then decoding, reserved encodings and rounding modes, fflags
// accumulation, the fflags/frm/fcsr CSRs and the retire record.
#include <chrono>
#include <ctime>
#include <cstdio>

#include "od_ref_test_fp.h"

using namespace odt;
using namespace odt::fpt;
namespace f = od_ref::fp;

extern "C" {
unsigned od_ref_fp_result(unsigned op, unsigned a, unsigned b, unsigned c, unsigned rm);
unsigned od_ref_fp_flags(unsigned op, unsigned a, unsigned b, unsigned c, unsigned rm);
void* od_ref_new_opt(unsigned itcm_base, unsigned itcm_bytes, unsigned xdtcm_base,
                     unsigned xdtcm_bytes, unsigned ydtcm_base, unsigned ydtcm_bytes,
                     unsigned periph_base, unsigned periph_bytes, unsigned boot_pc,
                     unsigned hart_id, unsigned has_fpu, unsigned axi_data, unsigned axi_fetch);
void od_ref_free(void* h);
void od_ref_set_fpr(void* h, unsigned i, unsigned v);
unsigned od_ref_get_fpr(void* h, unsigned i);
}

namespace {

constexpr unsigned ALL = 8;  // the same result in every rounding mode

struct Corner {
  Op op;
  uint32_t a;
  uint32_t b;
  uint32_t c;
  unsigned rm;  // RNE..RMM or ALL
  uint32_t expect;
  uint32_t flags;
};

// Halfway cases in every mode: 2^-24 is half an ulp of 1.0 (0x33800000).
const Corner kAdd[] = {
    // 1 + 2^-24: tie between 1 (even) and 1 + 2^-23
    {f::OP_ADD, ONE, 0x33800000u, 0, RNE, 0x3F800000u, NX},
    {f::OP_ADD, ONE, 0x33800000u, 0, RTZ, 0x3F800000u, NX},
    {f::OP_ADD, ONE, 0x33800000u, 0, RDN, 0x3F800000u, NX},
    {f::OP_ADD, ONE, 0x33800000u, 0, RUP, 0x3F800001u, NX},
    {f::OP_ADD, ONE, 0x33800000u, 0, RMM, 0x3F800001u, NX},
    // (1 + 2^-23) + 2^-24: tie between odd 0x3F800001 and even 0x3F800002
    {f::OP_ADD, 0x3F800001u, 0x33800000u, 0, RNE, 0x3F800002u, NX},
    {f::OP_ADD, 0x3F800001u, 0x33800000u, 0, RTZ, 0x3F800001u, NX},
    {f::OP_ADD, 0x3F800001u, 0x33800000u, 0, RDN, 0x3F800001u, NX},
    {f::OP_ADD, 0x3F800001u, 0x33800000u, 0, RUP, 0x3F800002u, NX},
    {f::OP_ADD, 0x3F800001u, 0x33800000u, 0, RMM, 0x3F800002u, NX},
    // negative ties
    {f::OP_ADD, NONE, 0xB3800000u, 0, RNE, 0xBF800000u, NX},
    {f::OP_ADD, NONE, 0xB3800000u, 0, RTZ, 0xBF800000u, NX},
    {f::OP_ADD, NONE, 0xB3800000u, 0, RDN, 0xBF800001u, NX},
    {f::OP_ADD, NONE, 0xB3800000u, 0, RUP, 0xBF800000u, NX},
    {f::OP_ADD, NONE, 0xB3800000u, 0, RMM, 0xBF800001u, NX},
    {f::OP_ADD, 0xBF800001u, 0xB3800000u, 0, RNE, 0xBF800002u, NX},
    {f::OP_ADD, 0xBF800001u, 0xB3800000u, 0, RTZ, 0xBF800001u, NX},
    {f::OP_ADD, 0xBF800001u, 0xB3800000u, 0, RDN, 0xBF800002u, NX},
    {f::OP_ADD, 0xBF800001u, 0xB3800000u, 0, RUP, 0xBF800001u, NX},
    {f::OP_ADD, 0xBF800001u, 0xB3800000u, 0, RMM, 0xBF800002u, NX},
    // 1 + 2^-25 (below half an ulp)
    {f::OP_ADD, ONE, 0x33000000u, 0, RNE, ONE, NX},
    {f::OP_ADD, ONE, 0x33000000u, 0, RMM, ONE, NX},
    {f::OP_ADD, ONE, 0x33000000u, 0, RUP, 0x3F800001u, NX},
    // signed zeros: x + (-x) is +0 except when rounding down
    {f::OP_ADD, ONE, NONE, 0, RNE, PZERO, 0},
    {f::OP_ADD, ONE, NONE, 0, RTZ, PZERO, 0},
    {f::OP_ADD, ONE, NONE, 0, RDN, NZERO, 0},
    {f::OP_ADD, ONE, NONE, 0, RUP, PZERO, 0},
    {f::OP_ADD, ONE, NONE, 0, RMM, PZERO, 0},
    {f::OP_ADD, PZERO, NZERO, 0, RNE, PZERO, 0},
    {f::OP_ADD, PZERO, NZERO, 0, RDN, NZERO, 0},
    {f::OP_ADD, NZERO, PZERO, 0, RUP, PZERO, 0},
    {f::OP_ADD, NZERO, NZERO, 0, ALL, NZERO, 0},
    {f::OP_ADD, PZERO, PZERO, 0, ALL, PZERO, 0},
    {f::OP_SUB, PZERO, PZERO, 0, RNE, PZERO, 0},
    {f::OP_SUB, PZERO, PZERO, 0, RDN, NZERO, 0},
    {f::OP_SUB, NZERO, PZERO, 0, ALL, NZERO, 0},
    {f::OP_SUB, MINS, MINS, 0, RDN, NZERO, 0},
    {f::OP_ADD, MINS, NZERO, 0, ALL, MINS, 0},
    {f::OP_ADD, NZERO, NMINS, 0, ALL, NMINS, 0},
    // infinities
    {f::OP_ADD, PINF, NINF, 0, ALL, CNAN, NV},
    {f::OP_SUB, PINF, PINF, 0, ALL, CNAN, NV},
    {f::OP_ADD, PINF, MAXF, 0, ALL, PINF, 0},
    {f::OP_ADD, NINF, ONE, 0, ALL, NINF, 0},
    {f::OP_SUB, ONE, NINF, 0, ALL, PINF, 0},
    {f::OP_ADD, NINF, NINF, 0, ALL, NINF, 0},
    // NaN propagation: canonical result, NV only for a signaling operand
    {f::OP_ADD, QNANP, ONE, 0, ALL, CNAN, 0},
    {f::OP_ADD, ONE, 0xFFC00000u, 0, ALL, CNAN, 0},
    {f::OP_ADD, SIGNAN, ONE, 0, ALL, CNAN, NV},
    {f::OP_ADD, ONE, NSIGNAN, 0, ALL, CNAN, NV},
    {f::OP_ADD, QNANP, SIGNAN, 0, ALL, CNAN, NV},
    {f::OP_SUB, PINF, QNANP, 0, ALL, CNAN, 0},
    // overflow threshold: MAXF + 2^103 is exactly MAXF + half an ulp
    {f::OP_ADD, MAXF, 0x73000000u, 0, RNE, PINF, OF | NX},
    {f::OP_ADD, MAXF, 0x73000000u, 0, RTZ, MAXF, NX},
    {f::OP_ADD, MAXF, 0x73000000u, 0, RDN, MAXF, NX},
    {f::OP_ADD, MAXF, 0x73000000u, 0, RUP, PINF, OF | NX},
    {f::OP_ADD, MAXF, 0x73000000u, 0, RMM, PINF, OF | NX},
    {f::OP_ADD, NMAXF, 0xF3000000u, 0, RNE, NINF, OF | NX},
    {f::OP_ADD, NMAXF, 0xF3000000u, 0, RTZ, NMAXF, NX},
    {f::OP_ADD, NMAXF, 0xF3000000u, 0, RDN, NINF, OF | NX},
    {f::OP_ADD, NMAXF, 0xF3000000u, 0, RUP, NMAXF, NX},
    {f::OP_ADD, NMAXF, 0xF3000000u, 0, RMM, NINF, OF | NX},
    // MAXF + 2^102: a quarter ulp, overflows only when rounding up
    {f::OP_ADD, MAXF, 0x72800000u, 0, RNE, MAXF, NX},
    {f::OP_ADD, MAXF, 0x72800000u, 0, RMM, MAXF, NX},
    {f::OP_ADD, MAXF, 0x72800000u, 0, RUP, PINF, OF | NX},
    {f::OP_ADD, MAXF, 0x72800000u, 0, RTZ, MAXF, NX},
    // MAXF + MAXF = 2^129 - 2^105 overflows in every mode
    {f::OP_ADD, MAXF, MAXF, 0, RNE, PINF, OF | NX},
    {f::OP_ADD, MAXF, MAXF, 0, RTZ, MAXF, OF | NX},
    {f::OP_ADD, MAXF, MAXF, 0, RDN, MAXF, OF | NX},
    {f::OP_ADD, MAXF, MAXF, 0, RUP, PINF, OF | NX},
    {f::OP_ADD, MAXF, MAXF, 0, RMM, PINF, OF | NX},
    {f::OP_ADD, NMAXF, NMAXF, 0, RUP, NMAXF, OF | NX},
    // exact subnormal sums: tiny but exact raises nothing
    {f::OP_ADD, MINS, MINS, 0, ALL, 0x00000002u, 0},
    {f::OP_SUB, MINN, MINS, 0, ALL, MAXS, 0},
    {f::OP_ADD, MAXS, MINS, 0, ALL, MINN, 0},
    {f::OP_SUB, 0x3F800001u, ONE, 0, ALL, 0x34000000u, 0},
    {f::OP_SUB, 0x00800001u, MINN, 0, ALL, MINS, 0},
};

const Corner kMul[] = {
    {f::OP_MUL, THREE, THREE, 0, ALL, 0x41100000u, 0},
    {f::OP_MUL, NZERO, 0x40A00000u, 0, ALL, NZERO, 0},
    {f::OP_MUL, NZERO, NZERO, 0, ALL, PZERO, 0},
    {f::OP_MUL, PINF, PZERO, 0, ALL, CNAN, NV},
    {f::OP_MUL, NZERO, NINF, 0, ALL, CNAN, NV},
    {f::OP_MUL, NINF, NINF, 0, ALL, PINF, 0},
    {f::OP_MUL, NINF, MINS, 0, ALL, NINF, 0},
    {f::OP_MUL, QNANP, PZERO, 0, ALL, CNAN, 0},
    {f::OP_MUL, SIGNAN, PINF, 0, ALL, CNAN, NV},
    // overflow
    {f::OP_MUL, MAXF, TWO, 0, RNE, PINF, OF | NX},
    {f::OP_MUL, MAXF, TWO, 0, RTZ, MAXF, OF | NX},
    {f::OP_MUL, MAXF, TWO, 0, RDN, MAXF, OF | NX},
    {f::OP_MUL, MAXF, TWO, 0, RUP, PINF, OF | NX},
    {f::OP_MUL, MAXF, TWO, 0, RMM, PINF, OF | NX},
    {f::OP_MUL, NMAXF, TWO, 0, RNE, NINF, OF | NX},
    {f::OP_MUL, NMAXF, TWO, 0, RTZ, NMAXF, OF | NX},
    {f::OP_MUL, NMAXF, TWO, 0, RDN, NINF, OF | NX},
    {f::OP_MUL, NMAXF, TWO, 0, RUP, NMAXF, OF | NX},
    {f::OP_MUL, NMAXF, TWO, 0, RMM, NINF, OF | NX},
    // 2^-150: tie between 0 and the smallest subnormal
    {f::OP_MUL, MINS, HALF, 0, RNE, PZERO, UF | NX},
    {f::OP_MUL, MINS, HALF, 0, RTZ, PZERO, UF | NX},
    {f::OP_MUL, MINS, HALF, 0, RDN, PZERO, UF | NX},
    {f::OP_MUL, MINS, HALF, 0, RUP, MINS, UF | NX},
    {f::OP_MUL, MINS, HALF, 0, RMM, MINS, UF | NX},
    {f::OP_MUL, NMINS, HALF, 0, RNE, NZERO, UF | NX},
    {f::OP_MUL, NMINS, HALF, 0, RTZ, NZERO, UF | NX},
    {f::OP_MUL, NMINS, HALF, 0, RDN, NMINS, UF | NX},
    {f::OP_MUL, NMINS, HALF, 0, RUP, NZERO, UF | NX},
    {f::OP_MUL, NMINS, HALF, 0, RMM, NMINS, UF | NX},
    // 0.75 * 2^-149
    {f::OP_MUL, MINS, 0x3F400000u, 0, RNE, MINS, UF | NX},
    {f::OP_MUL, MINS, 0x3F400000u, 0, RTZ, PZERO, UF | NX},
    {f::OP_MUL, MINS, 0x3F400000u, 0, RDN, PZERO, UF | NX},
    {f::OP_MUL, MINS, 0x3F400000u, 0, RUP, MINS, UF | NX},
    {f::OP_MUL, MINS, 0x3F400000u, 0, RMM, MINS, UF | NX},
    // 2^-298
    {f::OP_MUL, MINS, MINS, 0, RNE, PZERO, UF | NX},
    {f::OP_MUL, MINS, MINS, 0, RUP, MINS, UF | NX},
    {f::OP_MUL, NMINS, MINS, 0, RDN, NMINS, UF | NX},
    {f::OP_MUL, NMINS, MINS, 0, RUP, NZERO, UF | NX},
    // exact subnormal product: no flags
    {f::OP_MUL, MINN, HALF, 0, ALL, 0x00400000u, 0},
    {f::OP_MUL, 0x00000003u, 0x41000000u, 0, ALL, 0x00000018u, 0},
    // (2^24 - 1) * 2^-150: 24 significant bits, exact with an unbounded exponent and so tiny
    // after rounding; in the subnormal format a tie between 0x7FFFFF and 0x800000.
    {f::OP_MUL, MINN, 0x3F7FFFFFu, 0, RNE, MINN, UF | NX},
    {f::OP_MUL, MINN, 0x3F7FFFFFu, 0, RTZ, MAXS, UF | NX},
    {f::OP_MUL, MINN, 0x3F7FFFFFu, 0, RDN, MAXS, UF | NX},
    {f::OP_MUL, MINN, 0x3F7FFFFFu, 0, RUP, MINN, UF | NX},
    {f::OP_MUL, MINN, 0x3F7FFFFFu, 0, RMM, MINN, UF | NX},
    // (2^25 - 1) * 2^-151 = (18631 * 2^-75) * (1801 * 2^-76): at 24 bits a tie that RNE, RUP
    // and RMM round up to 2^-126 (not tiny after rounding: no UF); RTZ and RDN stay tiny.
    {f::OP_MUL, 0x21118E00u, 0x1EE12000u, 0, RNE, MINN, NX},
    {f::OP_MUL, 0x21118E00u, 0x1EE12000u, 0, RTZ, MAXS, UF | NX},
    {f::OP_MUL, 0x21118E00u, 0x1EE12000u, 0, RDN, MAXS, UF | NX},
    {f::OP_MUL, 0x21118E00u, 0x1EE12000u, 0, RUP, MINN, NX},
    {f::OP_MUL, 0x21118E00u, 0x1EE12000u, 0, RMM, MINN, NX},
    {f::OP_MUL, 0xA1118E00u, 0x1EE12000u, 0, RDN, 0x80800000u, NX},
    {f::OP_MUL, 0xA1118E00u, 0x1EE12000u, 0, RUP, 0x807FFFFFu, UF | NX},
};

const Corner kDiv[] = {
    // 1/3 = 1.0101...b * 2^-2: the bits after the 23rd fraction bit are 1010...
    {f::OP_DIV, ONE, THREE, 0, RNE, 0x3EAAAAABu, NX},
    {f::OP_DIV, ONE, THREE, 0, RTZ, 0x3EAAAAAAu, NX},
    {f::OP_DIV, ONE, THREE, 0, RDN, 0x3EAAAAAAu, NX},
    {f::OP_DIV, ONE, THREE, 0, RUP, 0x3EAAAAABu, NX},
    {f::OP_DIV, ONE, THREE, 0, RMM, 0x3EAAAAABu, NX},
    {f::OP_DIV, NONE, THREE, 0, RNE, 0xBEAAAAABu, NX},
    {f::OP_DIV, NONE, THREE, 0, RTZ, 0xBEAAAAAAu, NX},
    {f::OP_DIV, NONE, THREE, 0, RDN, 0xBEAAAAABu, NX},
    {f::OP_DIV, NONE, THREE, 0, RUP, 0xBEAAAAAAu, NX},
    {f::OP_DIV, NONE, THREE, 0, RMM, 0xBEAAAAABu, NX},
    {f::OP_DIV, ONE, PZERO, 0, ALL, PINF, DZ},
    {f::OP_DIV, ONE, NZERO, 0, ALL, NINF, DZ},
    {f::OP_DIV, NMINS, PZERO, 0, ALL, NINF, DZ},
    {f::OP_DIV, NZERO, NZERO, 0, ALL, CNAN, NV},
    {f::OP_DIV, PINF, NINF, 0, ALL, CNAN, NV},
    {f::OP_DIV, PZERO, THREE, 0, ALL, PZERO, 0},
    {f::OP_DIV, PZERO, NINF, 0, ALL, NZERO, 0},
    {f::OP_DIV, PINF, NZERO, 0, ALL, NINF, 0},
    {f::OP_DIV, ONE, PINF, 0, ALL, PZERO, 0},
    {f::OP_DIV, QNANP, PZERO, 0, ALL, CNAN, 0},
    {f::OP_DIV, SIGNAN, ONE, 0, ALL, CNAN, NV},
    {f::OP_DIV, 0x41100000u, THREE, 0, ALL, THREE, 0},
    // 2^-126 / 2^24 = 2^-150: a tie in the subnormal range
    {f::OP_DIV, MINN, 0x4B800000u, 0, RNE, PZERO, UF | NX},
    {f::OP_DIV, MINN, 0x4B800000u, 0, RTZ, PZERO, UF | NX},
    {f::OP_DIV, MINN, 0x4B800000u, 0, RDN, PZERO, UF | NX},
    {f::OP_DIV, MINN, 0x4B800000u, 0, RUP, MINS, UF | NX},
    {f::OP_DIV, MINN, 0x4B800000u, 0, RMM, MINS, UF | NX},
    {f::OP_DIV, MINN, TWO, 0, ALL, 0x00400000u, 0},
    {f::OP_DIV, MINS, HALF, 0, ALL, 0x00000002u, 0},
    {f::OP_DIV, MAXF, HALF, 0, RNE, PINF, OF | NX},
    {f::OP_DIV, MAXF, HALF, 0, RTZ, MAXF, OF | NX},
    {f::OP_DIV, MAXF, 0xBF000000u, 0, RUP, NMAXF, OF | NX},
    {f::OP_DIV, MAXF, 0xBF000000u, 0, RDN, NINF, OF | NX},
};

const Corner kSqrt[] = {
    {f::OP_SQRT, 0x40800000u, 0, 0, ALL, TWO, 0},
    {f::OP_SQRT, 0x41100000u, 0, 0, ALL, THREE, 0},
    // sqrt(2) = 1.41421356...: 0x3FB504F3 = 1.41421353..., 0x3FB504F4 = 1.41421365...
    {f::OP_SQRT, TWO, 0, 0, RNE, 0x3FB504F3u, NX},
    {f::OP_SQRT, TWO, 0, 0, RTZ, 0x3FB504F3u, NX},
    {f::OP_SQRT, TWO, 0, 0, RDN, 0x3FB504F3u, NX},
    {f::OP_SQRT, TWO, 0, 0, RUP, 0x3FB504F4u, NX},
    {f::OP_SQRT, TWO, 0, 0, RMM, 0x3FB504F3u, NX},
    {f::OP_SQRT, NZERO, 0, 0, ALL, NZERO, 0},
    {f::OP_SQRT, PZERO, 0, 0, ALL, PZERO, 0},
    {f::OP_SQRT, PINF, 0, 0, ALL, PINF, 0},
    {f::OP_SQRT, NINF, 0, 0, ALL, CNAN, NV},
    {f::OP_SQRT, NONE, 0, 0, ALL, CNAN, NV},
    {f::OP_SQRT, NMINS, 0, 0, ALL, CNAN, NV},
    {f::OP_SQRT, SIGNAN, 0, 0, ALL, CNAN, NV},
    {f::OP_SQRT, QNANP, 0, 0, ALL, CNAN, 0},
    {f::OP_SQRT, 0xFFC00000u, 0, 0, ALL, CNAN, 0},
    // sqrt(2^-149) = 2^-75 * sqrt(2); sqrt(2^-127) = 2^-64 * sqrt(2)
    {f::OP_SQRT, MINS, 0, 0, RNE, 0x1A3504F3u, NX},
    {f::OP_SQRT, MINS, 0, 0, RUP, 0x1A3504F4u, NX},
    {f::OP_SQRT, 0x00400000u, 0, 0, RNE, 0x1FB504F3u, NX},
    // sqrt((2^24 - 1) * 2^104) = 2^64 * (1 - 2^-25 - ...): just below the tie
    {f::OP_SQRT, MAXF, 0, 0, RNE, 0x5F7FFFFFu, NX},
    {f::OP_SQRT, MAXF, 0, 0, RMM, 0x5F7FFFFFu, NX},
    {f::OP_SQRT, MAXF, 0, 0, RTZ, 0x5F7FFFFFu, NX},
    {f::OP_SQRT, MAXF, 0, 0, RUP, 0x5F800000u, NX},
};

const Corner kFma[] = {
    // (1 + 2^-12)^2 - 1 = 2^-11 + 2^-24 exactly (a separate product rounding would lose 2^-24)
    {f::OP_MADD, 0x3F800800u, 0x3F800800u, NONE, ALL, 0x3A000400u, 0},
    // (1 + 2^-23)^2 - (1 + 2^-22) = 2^-46
    {f::OP_MADD, 0x3F800001u, 0x3F800001u, 0xBF800002u, ALL, 0x28800000u, 0},
    // 2 * MAXF - MAXF = MAXF: the product alone would overflow
    {f::OP_MADD, MAXF, TWO, NMAXF, ALL, MAXF, 0},
    // 1 + 2^-298
    {f::OP_MADD, MINS, MINS, ONE, RNE, ONE, NX},
    {f::OP_MADD, MINS, MINS, ONE, RTZ, ONE, NX},
    {f::OP_MADD, MINS, MINS, ONE, RDN, ONE, NX},
    {f::OP_MADD, MINS, MINS, ONE, RUP, 0x3F800001u, NX},
    {f::OP_MADD, MINS, MINS, ONE, RMM, ONE, NX},
    // 2^-298 - 1
    {f::OP_MSUB, MINS, MINS, ONE, RNE, NONE, NX},
    {f::OP_MSUB, MINS, MINS, ONE, RTZ, 0xBF7FFFFFu, NX},
    {f::OP_MSUB, MINS, MINS, ONE, RDN, NONE, NX},
    {f::OP_MSUB, MINS, MINS, ONE, RUP, 0xBF7FFFFFu, NX},
    {f::OP_MSUB, MINS, MINS, ONE, RMM, NONE, NX},
    // 2^-127 - 2^-149 exactly
    {f::OP_MADD, MINN, HALF, NMINS, ALL, 0x003FFFFFu, 0},
    // signed zeros
    {f::OP_MADD, PZERO, THREE, NZERO, RNE, PZERO, 0},
    {f::OP_MADD, PZERO, THREE, NZERO, RDN, NZERO, 0},
    {f::OP_MADD, NZERO, THREE, NZERO, ALL, NZERO, 0},
    {f::OP_MADD, NZERO, NZERO, NZERO, RNE, PZERO, 0},
    {f::OP_NMADD, ONE, ONE, NONE, RNE, PZERO, 0},  // -(1) - (-1)
    {f::OP_NMADD, ONE, ONE, NONE, RDN, NZERO, 0},
    {f::OP_NMSUB, ONE, ONE, ONE, RNE, PZERO, 0},  // -(1) + 1
    {f::OP_NMSUB, ONE, ONE, ONE, RDN, NZERO, 0},
    {f::OP_MSUB, ONE, ONE, ONE, RUP, PZERO, 0},
    {f::OP_NMADD, PZERO, ONE, PZERO, ALL, NZERO, 0},  // -(+0) - (+0)
    {f::OP_NMSUB, PZERO, ONE, PZERO, RNE, PZERO, 0},  // -(+0) + (+0)
    {f::OP_NMSUB, PZERO, ONE, NZERO, ALL, NZERO, 0},
    {f::OP_MSUB, PZERO, ONE, PZERO, RDN, NZERO, 0},
    // zero product: the addend is the exact result
    {f::OP_MADD, ONE, PZERO, MINS, ALL, MINS, 0},
    {f::OP_MSUB, ONE, PZERO, MINS, ALL, NMINS, 0},
    {f::OP_NMADD, ONE, PZERO, MAXF, ALL, NMAXF, 0},
    // zero addend: the product rounded once, a zero result keeps the product's sign
    {f::OP_MADD, ONE, THREE, PZERO, ALL, THREE, 0},
    {f::OP_MADD, MINS, HALF, PZERO, RNE, PZERO, UF | NX},
    {f::OP_MADD, MINS, HALF, NZERO, RNE, PZERO, UF | NX},
    {f::OP_MADD, MINS, HALF, NZERO, RDN, PZERO, UF | NX},
    {f::OP_MADD, NMINS, HALF, PZERO, RNE, NZERO, UF | NX},
    {f::OP_MADD, NMINS, HALF, PZERO, RUP, NZERO, UF | NX},
    {f::OP_NMSUB, MINS, HALF, PZERO, RNE, NZERO, UF | NX},
    {f::OP_MADD, MINN, 0x3F7FFFFFu, PZERO, RNE, MINN, UF | NX},
    {f::OP_MADD, 0x21118E00u, 0x1EE12000u, NZERO, RNE, MINN, NX},
    {f::OP_MADD, MAXF, TWO, PZERO, RTZ, MAXF, OF | NX},
    {f::OP_MADD, MAXF, TWO, PZERO, RNE, PINF, OF | NX},
    // infinities and invalid operations
    {f::OP_MADD, PINF, PZERO, QNANP, ALL, CNAN, NV},  // NV even with a quiet NaN addend
    {f::OP_MADD, PZERO, NINF, ONE, ALL, CNAN, NV},
    {f::OP_MADD, NZERO, PINF, SIGNAN, ALL, CNAN, NV},
    {f::OP_MADD, PINF, ONE, NINF, ALL, CNAN, NV},
    {f::OP_MADD, PINF, ONE, PINF, ALL, PINF, 0},
    {f::OP_MSUB, PINF, ONE, PINF, ALL, CNAN, NV},
    {f::OP_NMADD, PINF, ONE, NINF, ALL, CNAN, NV},
    {f::OP_NMSUB, PINF, ONE, PINF, ALL, CNAN, NV},
    {f::OP_NMADD, PINF, ONE, PINF, ALL, NINF, 0},
    {f::OP_NMSUB, NINF, ONE, NINF, ALL, CNAN, NV},  // -(-inf) + (-inf)
    {f::OP_MADD, ONE, ONE, NINF, ALL, NINF, 0},
    {f::OP_MSUB, ONE, ONE, NINF, ALL, PINF, 0},
    {f::OP_MADD, MAXF, MAXF, NINF, ALL, NINF, 0},
    {f::OP_MADD, NINF, MAXF, ONE, ALL, NINF, 0},
    // NaN operands
    {f::OP_MADD, QNANP, ONE, ONE, ALL, CNAN, 0},
    {f::OP_MADD, ONE, ONE, QNANP, ALL, CNAN, 0},
    {f::OP_MADD, ONE, ONE, SIGNAN, ALL, CNAN, NV},
    {f::OP_NMADD, ONE, NSIGNAN, ONE, ALL, CNAN, NV},
    {f::OP_MADD, QNANP, PINF, NINF, ALL, CNAN, 0},
};

const Corner kMinMaxCmp[] = {
    {f::OP_MIN, NZERO, PZERO, 0, ALL, NZERO, 0},
    {f::OP_MIN, PZERO, NZERO, 0, ALL, NZERO, 0},
    {f::OP_MAX, NZERO, PZERO, 0, ALL, PZERO, 0},
    {f::OP_MAX, PZERO, NZERO, 0, ALL, PZERO, 0},
    {f::OP_MIN, QNANP, ONE, 0, ALL, ONE, 0},
    {f::OP_MIN, ONE, QNANP, 0, ALL, ONE, 0},
    {f::OP_MAX, SIGNAN, ONE, 0, ALL, ONE, NV},
    {f::OP_MIN, NONE, NSIGNAN, 0, ALL, NONE, NV},
    {f::OP_MIN, QNANP, QNANP, 0, ALL, CNAN, 0},
    {f::OP_MAX, SIGNAN, QNANP, 0, ALL, CNAN, NV},
    {f::OP_MIN, NINF, MAXF, 0, ALL, NINF, 0},
    {f::OP_MAX, NINF, PINF, 0, ALL, PINF, 0},
    {f::OP_MAX, NONE, 0xC0000000u, 0, ALL, NONE, 0},
    {f::OP_MIN, NONE, 0xC0000000u, 0, ALL, 0xC0000000u, 0},
    {f::OP_MIN, MINS, NMINS, 0, ALL, NMINS, 0},
    {f::OP_MAX, MINS, 0x00000002u, 0, ALL, 0x00000002u, 0},
    {f::OP_MIN, ONE, ONE, 0, ALL, ONE, 0},
    // sign injection: no canonicalization, no flags
    {f::OP_SGNJ, ONE, NZERO, 0, ALL, NONE, 0},
    {f::OP_SGNJN, ONE, NZERO, 0, ALL, ONE, 0},
    {f::OP_SGNJX, NONE, NZERO, 0, ALL, ONE, 0},
    {f::OP_SGNJX, NONE, PZERO, 0, ALL, NONE, 0},
    {f::OP_SGNJ, SIGNAN, NZERO, 0, ALL, 0xFF800001u, 0},
    {f::OP_SGNJN, QNANP, QNANP, 0, ALL, 0xFFC12345u, 0},
    {f::OP_SGNJX, NSIGNAN, ONE, 0, ALL, NSIGNAN, 0},
    {f::OP_SGNJ, PINF, NSIGNAN, 0, ALL, NINF, 0},
    // compares: FEQ quiet, FLT/FLE signaling; +0 == -0
    {f::OP_EQ, PZERO, NZERO, 0, ALL, 1, 0},
    {f::OP_LT, NZERO, PZERO, 0, ALL, 0, 0},
    {f::OP_LE, PZERO, NZERO, 0, ALL, 1, 0},
    {f::OP_LE, NZERO, PZERO, 0, ALL, 1, 0},
    {f::OP_EQ, QNANP, QNANP, 0, ALL, 0, 0},
    {f::OP_EQ, ONE, QNANP, 0, ALL, 0, 0},
    {f::OP_EQ, SIGNAN, ONE, 0, ALL, 0, NV},
    {f::OP_EQ, ONE, NSIGNAN, 0, ALL, 0, NV},
    {f::OP_LT, QNANP, ONE, 0, ALL, 0, NV},
    {f::OP_LE, ONE, QNANP, 0, ALL, 0, NV},
    {f::OP_LE, SIGNAN, SIGNAN, 0, ALL, 0, NV},
    {f::OP_LT, NINF, PINF, 0, ALL, 1, 0},
    {f::OP_LT, 0xC0000000u, NONE, 0, ALL, 1, 0},
    {f::OP_LT, NONE, 0xC0000000u, 0, ALL, 0, 0},
    {f::OP_LE, ONE, ONE, 0, ALL, 1, 0},
    {f::OP_LT, ONE, ONE, 0, ALL, 0, 0},
    {f::OP_EQ, ONE, 0x3F800001u, 0, ALL, 0, 0},
    {f::OP_EQ, PINF, PINF, 0, ALL, 1, 0},
    {f::OP_LT, NMINS, MINS, 0, ALL, 1, 0},
    {f::OP_LT, NZERO, MINS, 0, ALL, 1, 0},
    {f::OP_LE, MAXF, PINF, 0, ALL, 1, 0},
    // classify
    {f::OP_CLASS, NINF, 0, 0, ALL, 1u << 0, 0},
    {f::OP_CLASS, NONE, 0, 0, ALL, 1u << 1, 0},
    {f::OP_CLASS, NMINS, 0, 0, ALL, 1u << 2, 0},
    {f::OP_CLASS, NZERO, 0, 0, ALL, 1u << 3, 0},
    {f::OP_CLASS, PZERO, 0, 0, ALL, 1u << 4, 0},
    {f::OP_CLASS, MAXS, 0, 0, ALL, 1u << 5, 0},
    {f::OP_CLASS, MINN, 0, 0, ALL, 1u << 6, 0},
    {f::OP_CLASS, PINF, 0, 0, ALL, 1u << 7, 0},
    {f::OP_CLASS, SIGNAN, 0, 0, ALL, 1u << 8, 0},
    {f::OP_CLASS, NSIGNAN, 0, 0, ALL, 1u << 8, 0},
    {f::OP_CLASS, CNAN, 0, 0, ALL, 1u << 9, 0},
    {f::OP_CLASS, 0xFFC00001u, 0, 0, ALL, 1u << 9, 0},
    {f::OP_CLASS, MAXF, 0, 0, ALL, 1u << 6, 0},
};

const Corner kCvt[] = {
    // float to int32: range [-2^31, 2^31 - 1] after rounding
    {f::OP_CVT_W_S, 0x4F000000u, 0, 0, ALL, 0x7FFFFFFFu, NV},  // 2^31
    {f::OP_CVT_W_S, 0xCF000000u, 0, 0, ALL, 0x80000000u, 0},   // -2^31
    {f::OP_CVT_W_S, 0xCF000001u, 0, 0, ALL, 0x80000000u, NV},  // -2^31 - 256
    {f::OP_CVT_W_S, 0x4EFFFFFFu, 0, 0, ALL, 0x7FFFFF80u, 0},
    {f::OP_CVT_W_S, CNAN, 0, 0, ALL, 0x7FFFFFFFu, NV},
    {f::OP_CVT_W_S, 0xFFC00000u, 0, 0, ALL, 0x7FFFFFFFu, NV},
    {f::OP_CVT_W_S, NSIGNAN, 0, 0, ALL, 0x7FFFFFFFu, NV},
    {f::OP_CVT_W_S, PINF, 0, 0, ALL, 0x7FFFFFFFu, NV},
    {f::OP_CVT_W_S, NINF, 0, 0, ALL, 0x80000000u, NV},
    {f::OP_CVT_W_S, MAXF, 0, 0, ALL, 0x7FFFFFFFu, NV},
    {f::OP_CVT_W_S, NMAXF, 0, 0, ALL, 0x80000000u, NV},
    {f::OP_CVT_W_S, NZERO, 0, 0, ALL, 0, 0},
    {f::OP_CVT_W_S, 0x40200000u, 0, 0, RNE, 2, NX},  // 2.5
    {f::OP_CVT_W_S, 0x40200000u, 0, 0, RTZ, 2, NX},
    {f::OP_CVT_W_S, 0x40200000u, 0, 0, RDN, 2, NX},
    {f::OP_CVT_W_S, 0x40200000u, 0, 0, RUP, 3, NX},
    {f::OP_CVT_W_S, 0x40200000u, 0, 0, RMM, 3, NX},
    {f::OP_CVT_W_S, 0xC0200000u, 0, 0, RNE, 0xFFFFFFFEu, NX},  // -2.5
    {f::OP_CVT_W_S, 0xC0200000u, 0, 0, RTZ, 0xFFFFFFFEu, NX},
    {f::OP_CVT_W_S, 0xC0200000u, 0, 0, RDN, 0xFFFFFFFDu, NX},
    {f::OP_CVT_W_S, 0xC0200000u, 0, 0, RUP, 0xFFFFFFFEu, NX},
    {f::OP_CVT_W_S, 0xC0200000u, 0, 0, RMM, 0xFFFFFFFDu, NX},
    {f::OP_CVT_W_S, HALF, 0, 0, RNE, 0, NX},
    {f::OP_CVT_W_S, 0x3FC00000u, 0, 0, RNE, 2, NX},  // 1.5
    {f::OP_CVT_W_S, 0xBF000000u, 0, 0, RNE, 0, NX},  // -0.5
    {f::OP_CVT_W_S, 0xBF000000u, 0, 0, RDN, 0xFFFFFFFFu, NX},
    {f::OP_CVT_W_S, 0xBF000000u, 0, 0, RMM, 0xFFFFFFFFu, NX},
    {f::OP_CVT_W_S, MINS, 0, 0, RUP, 1, NX},
    {f::OP_CVT_W_S, MINS, 0, 0, RNE, 0, NX},
    {f::OP_CVT_W_S, NMINS, 0, 0, RDN, 0xFFFFFFFFu, NX},
    {f::OP_CVT_W_S, NMINS, 0, 0, RTZ, 0, NX},
    {f::OP_CVT_W_S, 0x4EFFFFFFu, 0, 0, RUP, 0x7FFFFF80u, 0},
    // float to uint32: range [0, 2^32 - 1] after rounding
    {f::OP_CVT_WU_S, NONE, 0, 0, ALL, 0, NV},
    {f::OP_CVT_WU_S, 0xBF000000u, 0, 0, RNE, 0, NX},  // -0.5 rounds to -0: in range
    {f::OP_CVT_WU_S, 0xBF000000u, 0, 0, RTZ, 0, NX},
    {f::OP_CVT_WU_S, 0xBF000000u, 0, 0, RUP, 0, NX},
    {f::OP_CVT_WU_S, 0xBF000000u, 0, 0, RDN, 0, NV},  // rounds to -1
    {f::OP_CVT_WU_S, 0xBF000000u, 0, 0, RMM, 0, NV},
    {f::OP_CVT_WU_S, NMINS, 0, 0, RTZ, 0, NX},
    {f::OP_CVT_WU_S, NMINS, 0, 0, RDN, 0, NV},
    {f::OP_CVT_WU_S, 0x4F800000u, 0, 0, ALL, 0xFFFFFFFFu, NV},  // 2^32
    {f::OP_CVT_WU_S, 0x4F7FFFFFu, 0, 0, ALL, 0xFFFFFF00u, 0},
    {f::OP_CVT_WU_S, 0x4F000000u, 0, 0, ALL, 0x80000000u, 0},
    {f::OP_CVT_WU_S, CNAN, 0, 0, ALL, 0xFFFFFFFFu, NV},
    {f::OP_CVT_WU_S, 0xFFC00000u, 0, 0, ALL, 0xFFFFFFFFu, NV},
    {f::OP_CVT_WU_S, PINF, 0, 0, ALL, 0xFFFFFFFFu, NV},
    {f::OP_CVT_WU_S, NINF, 0, 0, ALL, 0, NV},
    {f::OP_CVT_WU_S, NZERO, 0, 0, ALL, 0, 0},
    {f::OP_CVT_WU_S, 0x40200000u, 0, 0, RMM, 3, NX},
    // int32 to float
    {f::OP_CVT_S_W, 0x7FFFFFFFu, 0, 0, RNE, 0x4F000000u, NX},
    {f::OP_CVT_S_W, 0x7FFFFFFFu, 0, 0, RTZ, 0x4EFFFFFFu, NX},
    {f::OP_CVT_S_W, 0x7FFFFFFFu, 0, 0, RDN, 0x4EFFFFFFu, NX},
    {f::OP_CVT_S_W, 0x7FFFFFFFu, 0, 0, RUP, 0x4F000000u, NX},
    {f::OP_CVT_S_W, 0x7FFFFFFFu, 0, 0, RMM, 0x4F000000u, NX},
    {f::OP_CVT_S_W, 0x01000001u, 0, 0, RNE, 0x4B800000u, NX},  // 2^24 + 1: tie
    {f::OP_CVT_S_W, 0x01000001u, 0, 0, RTZ, 0x4B800000u, NX},
    {f::OP_CVT_S_W, 0x01000001u, 0, 0, RDN, 0x4B800000u, NX},
    {f::OP_CVT_S_W, 0x01000001u, 0, 0, RUP, 0x4B800001u, NX},
    {f::OP_CVT_S_W, 0x01000001u, 0, 0, RMM, 0x4B800001u, NX},
    {f::OP_CVT_S_W, 0xFEFFFFFFu, 0, 0, RNE, 0xCB800000u, NX},  // -(2^24 + 1)
    {f::OP_CVT_S_W, 0xFEFFFFFFu, 0, 0, RTZ, 0xCB800000u, NX},
    {f::OP_CVT_S_W, 0xFEFFFFFFu, 0, 0, RDN, 0xCB800001u, NX},
    {f::OP_CVT_S_W, 0xFEFFFFFFu, 0, 0, RUP, 0xCB800000u, NX},
    {f::OP_CVT_S_W, 0xFEFFFFFFu, 0, 0, RMM, 0xCB800001u, NX},
    {f::OP_CVT_S_W, 0x01000003u, 0, 0, RNE, 0x4B800002u, NX},  // 2^24 + 3: tie, even above
    {f::OP_CVT_S_W, 0x01000003u, 0, 0, RTZ, 0x4B800001u, NX},
    {f::OP_CVT_S_W, 0x01000003u, 0, 0, RMM, 0x4B800002u, NX},
    {f::OP_CVT_S_W, 0, 0, 0, ALL, PZERO, 0},
    {f::OP_CVT_S_W, 0x80000000u, 0, 0, ALL, 0xCF000000u, 0},
    {f::OP_CVT_S_W, 1, 0, 0, ALL, ONE, 0},
    {f::OP_CVT_S_W, 0xFFFFFFFFu, 0, 0, ALL, NONE, 0},
    {f::OP_CVT_S_W, 0x00FFFFFFu, 0, 0, ALL, 0x4B7FFFFFu, 0},
    // uint32 to float
    {f::OP_CVT_S_WU, 0xFFFFFFFFu, 0, 0, RNE, 0x4F800000u, NX},
    {f::OP_CVT_S_WU, 0xFFFFFFFFu, 0, 0, RTZ, 0x4F7FFFFFu, NX},
    {f::OP_CVT_S_WU, 0xFFFFFFFFu, 0, 0, RDN, 0x4F7FFFFFu, NX},
    {f::OP_CVT_S_WU, 0xFFFFFFFFu, 0, 0, RUP, 0x4F800000u, NX},
    {f::OP_CVT_S_WU, 0xFFFFFFFFu, 0, 0, RMM, 0x4F800000u, NX},
    {f::OP_CVT_S_WU, 0x80000000u, 0, 0, ALL, 0x4F000000u, 0},
    {f::OP_CVT_S_WU, 0, 0, 0, ALL, PZERO, 0},
    {f::OP_CVT_S_WU, 0x01000001u, 0, 0, RMM, 0x4B800001u, NX},
};

// Checks one table through fp::compute and through the instruction with a static rm and with
// rm = DYN and frm set (instructions without an rm field run once).
void check_table(const Corner* t, unsigned n, const char* name) {
  FpRig rig;
  unsigned bad = 0;
  for (unsigned i = 0; i < n; ++i) {
    const Corner& c = t[i];
    for (unsigned rm = 0; rm <= RMM; ++rm) {
      if (c.rm != ALL && c.rm != rm) continue;
      const f::Result r = f::compute(c.op, c.a, c.b, c.c, rm);
      bool ok = r.value == c.expect && r.flags == c.flags;
      FpRig::Out s = rig.run(c.op, c.a, c.b, c.c, has_rm(c.op) ? rm : 0);
      ok = ok && !s.r.trap && s.value == c.expect && s.fflags == c.flags;
      if (has_rm(c.op)) {
        FpRig::Out d = rig.run(c.op, c.a, c.b, c.c, DYN, rm);
        ok = ok && !d.r.trap && d.value == c.expect && d.fflags == c.flags;
      }
      if (!ok) {
        ++bad;
        std::printf("  %s[%u] op %u a %08x b %08x c %08x rm %u: compute %08x/%02x insn %08x/%02x,"
                    " expected %08x/%02x\n",
                    name, i, static_cast<unsigned>(c.op), c.a, c.b, c.c, rm, r.value, r.flags,
                    s.value, s.fflags, c.expect, c.flags);
      }
    }
  }
  CHECK_EQ(bad, 0u);
}

template <unsigned N>
void check_table(const Corner (&t)[N], const char* name) {
  check_table(t, N, name);
}

}  // namespace

TEST_CASE(fp_corner_add_sub) { check_table(kAdd, "add"); }
TEST_CASE(fp_corner_mul) { check_table(kMul, "mul"); }
TEST_CASE(fp_corner_div) { check_table(kDiv, "div"); }
TEST_CASE(fp_corner_sqrt) { check_table(kSqrt, "sqrt"); }
TEST_CASE(fp_corner_fma) { check_table(kFma, "fma"); }
TEST_CASE(fp_corner_minmax_sgnj_cmp_class) { check_table(kMinMaxCmp, "minmax"); }
TEST_CASE(fp_corner_cvt) { check_table(kCvt, "cvt"); }

// Retire record of each destination kind; fflags updates are not reported as CSR writes.
TEST_CASE(fp_retire_fields) {
  Rig t(fpu_cfg());
  t.m.set_fpr(1, ONE);
  t.m.set_fpr(2, PZERO);
  t.m.set_fpr(5, QNANP);
  t.m.set_gpr(6, 0xFFA00001u);
  t.m.set_gpr(7, 0xFFFFFFFDu);
  t.op(opfp(0x03, 2, 1, RNE, 3));  // fdiv.s f3, f1, f2: +inf, DZ
  t.op(opfp(0x1C, 0, 5, 0, 8));    // fmv.x.w x8, f5: payload kept
  t.op(opfp(0x1E, 0, 6, 0, 9));    // fmv.w.x f9, x6: signaling NaN bits kept
  t.op(opfp(0x14, 1, 1, 2, 10));   // feq.s x10, f1, f1
  t.op(opfp(0x14, 1, 1, 2, 0));    // feq.s x0, f1, f1: no register write
  t.op(opfp(0x1A, 0, 7, RNE, 11)); // fcvt.s.w f11, x7: -3.0
  t.op(opfp(0x18, 0, 11, RTZ, 12)); // fcvt.w.s x12, f11
  t.op(opfp(0x1C, 0, 3, 1, 13));   // fclass.s x13, f3
  t.op(rv::csrr(14, CSR_FFLAGS));
  const od_ref::Retire& r0 = t.step();
  CHECK(!r0.trap);
  CHECK(r0.fpr_we);
  CHECK_EQ(r0.fpr_waddr, 3);
  CHECK_EQ(r0.fpr_wdata, PINF);
  CHECK(!r0.gpr_we);
  CHECK(!r0.csr_we);  // fflags accrual has no record field
  CHECK_EQ(r0.mem[0].kind, od_ref::MEMK_NONE);
  CHECK_EQ(r0.next_pc, 4u);
  CHECK_EQ(t.m.csr(CSR_FFLAGS), DZ);
  const od_ref::Retire& r1 = t.step();
  CHECK(r1.gpr_we && !r1.fpr_we);
  CHECK_EQ(r1.gpr_waddr, 8);
  CHECK_EQ(r1.gpr_wdata, QNANP);
  const od_ref::Retire& r2 = t.step();
  CHECK(r2.fpr_we && !r2.gpr_we);
  CHECK_EQ(r2.fpr_waddr, 9);
  CHECK_EQ(r2.fpr_wdata, 0xFFA00001u);
  CHECK_EQ(t.m.fpr(9), 0xFFA00001u);
  const od_ref::Retire& r3 = t.step();
  CHECK(r3.gpr_we && !r3.fpr_we);
  CHECK_EQ(r3.gpr_waddr, 10);
  CHECK_EQ(r3.gpr_wdata, 1u);
  const od_ref::Retire& r4x = t.step();
  CHECK(!r4x.gpr_we && !r4x.fpr_we && !r4x.trap);
  const od_ref::Retire& r5 = t.step();
  CHECK(r5.fpr_we);
  CHECK_EQ(r5.fpr_wdata, 0xC0400000u);
  const od_ref::Retire& r6 = t.step();
  CHECK(r6.gpr_we);
  CHECK_EQ(r6.gpr_wdata, 0xFFFFFFFDu);
  const od_ref::Retire& r7 = t.step();
  CHECK_EQ(r7.gpr_wdata, 1u << 7);
  const od_ref::Retire& r8 = t.step();
  CHECK_EQ(r8.gpr_wdata, DZ);
  CHECK(!r8.csr_we);  // a read-only access
}

// Flags accrue (or) across instructions; CSR instructions on fflags/frm/fcsr report csr_*.
TEST_CASE(fp_fflags_accrue_and_csrs) {
  Rig t(fpu_cfg());
  t.m.set_fpr(1, ONE);
  t.m.set_fpr(2, THREE);
  t.m.set_fpr(3, PZERO);
  t.m.set_gpr(5, 0xFFu);
  t.op(opfp(0x03, 2, 1, RNE, 4));   // 1/3: NX
  t.op(opfp(0x03, 3, 1, RNE, 4));   // 1/0: DZ
  t.op(opfp(0x00, 1, 1, RNE, 4));   // exact: nothing new
  t.op(rv::csrrw(6, CSR_FFLAGS, 5)); // x6 = 0x09, fflags = 0x1F
  t.op(rv::csrr(7, CSR_FCSR));
  t.op(rv::csrrwi(8, CSR_FRM, 3));   // frm = RUP
  t.op(rv::csrrw(9, CSR_FCSR, 0));   // x9 = 0x7F, fcsr = 0
  t.op(rv::csrrwi(0, CSR_FCSR, 0x1F));
  t.op(rv::csrr(10, CSR_FCSR));
  t.step();
  CHECK_EQ(t.m.csr(CSR_FFLAGS), NX);
  t.step();
  CHECK_EQ(t.m.csr(CSR_FFLAGS), NX | DZ);
  CHECK(!t.step().csr_we);
  CHECK_EQ(t.m.csr(CSR_FFLAGS), NX | DZ);
  const od_ref::Retire& w = t.step();
  CHECK(w.csr_we);
  CHECK_EQ(w.csr_addr, CSR_FFLAGS);
  CHECK_EQ(w.csr_wdata, 0x1Fu);
  CHECK_EQ(w.gpr_wdata, NX | DZ);
  CHECK_EQ(t.step().gpr_wdata, 0x1Fu);
  const od_ref::Retire& m = t.step();
  CHECK(m.csr_we);
  CHECK_EQ(m.csr_addr, CSR_FRM);
  CHECK_EQ(m.csr_wdata, 3u);
  CHECK_EQ(t.m.csr(CSR_FCSR), 0x7Fu);
  const od_ref::Retire& c = t.step();
  CHECK_EQ(c.gpr_wdata, 0x7Fu);
  CHECK_EQ(c.csr_wdata, 0u);
  CHECK_EQ(t.m.csr(CSR_FRM), 0u);
  t.step();
  CHECK_EQ(t.step().gpr_wdata, 0x1Fu);
  // Write semantics: fflags keeps 5 bits, frm 3, fcsr 8 (bits 31:8 read 0).
  CHECK(t.m.set_csr(CSR_FCSR, 0xFFFFFFFFu));
  CHECK_EQ(t.m.csr(CSR_FCSR), 0xFFu);
  CHECK_EQ(t.m.csr(CSR_FRM), 7u);
  CHECK_EQ(t.m.csr(CSR_FFLAGS), 0x1Fu);
  // The F CSRs are user read/write.
  Rig u(fpu_cfg());
  u.m.set_csr(0x300, 1u << 13);  // MPP = U, FS = Initial
  pmp_allow_all(u.m);
  u.m.set_csr(0x341, 0x10);
  u.op(rv::MRET);
  u.put32(0x10, rv::csrrwi(3, CSR_FRM, 2));
  u.put32(0x14, opfp(0x00, 0, 0, DYN, 1));
  u.step();
  CHECK_EQ(u.m.priv(), od_ref::Model::PRIV_U);
  CHECK(!u.step().trap);
  CHECK(!u.step().trap);
}

// Dynamic rounding: rm = 7 takes frm; frm 5, 6, 7 and static rm 5, 6 are illegal instruction.
TEST_CASE(fp_rounding_mode_field) {
  FpRig rig;
  // 1 + 2^-24 under each frm value
  for (unsigned frm = 0; frm <= RMM; ++frm) {
    FpRig::Out o = rig.run(f::OP_ADD, ONE, 0x33800000u, 0, DYN, frm);
    CHECK(!o.r.trap);
    CHECK_EQ(o.value, (frm == RUP || frm == RMM) ? 0x3F800001u : ONE);
  }
  const Op rounding_ops[] = {f::OP_ADD, f::OP_SUB, f::OP_MUL, f::OP_DIV, f::OP_SQRT,
                             f::OP_MADD, f::OP_MSUB, f::OP_NMSUB, f::OP_NMADD,
                             f::OP_CVT_W_S, f::OP_CVT_WU_S, f::OP_CVT_S_W, f::OP_CVT_S_WU};
  for (Op op : rounding_ops) {
    for (unsigned rm = 5; rm <= 6; ++rm) {
      FpRig::Out o = rig.run(op, ONE, THREE, ONE, rm);
      CHECK(o.r.trap);
      CHECK_EQ(o.r.trap_cause, 2);
      CHECK_EQ(o.r.trap_tval, enc(op, rm));
      CHECK_EQ(o.value, 0xDEADBEEFu);
      CHECK(!o.r.fpr_we && !o.r.gpr_we);
    }
    for (unsigned frm = 5; frm <= 7; ++frm) {
      rig.t.m.set_csr(CSR_FFLAGS, 0);
      FpRig::Out o = rig.run(op, ONE, THREE, ONE, DYN, frm);
      CHECK(o.r.trap);
      CHECK_EQ(o.r.trap_tval, enc(op, DYN));
      CHECK_EQ(o.fflags, 0u);  // a trapping instruction accrues nothing
    }
    FpRig::Out ok = rig.run(op, ONE, THREE, ONE, DYN, RTZ);
    CHECK(!ok.r.trap);
  }
  // Operations without an rm field ignore frm, even a reserved one.
  const Op plain_ops[] = {f::OP_SGNJ, f::OP_MIN, f::OP_MAX, f::OP_EQ, f::OP_LT,
                          f::OP_LE, f::OP_CLASS};
  for (Op op : plain_ops) {
    FpRig::Out o = rig.run(op, ONE, THREE, 0, 0, 7);
    CHECK(!o.r.trap);
  }
  FpRig::Out mv = rig.run_insn(opfp(0x1C, 0, 1, 0, 3), f::OP_CLASS, QNANP, 0, 0);
  CHECK(!mv.r.trap);
  CHECK_EQ(mv.value, QNANP);
}

TEST_CASE(fp_reserved_encodings) {
  const uint32_t bad[] = {
      opfp(0x00, 2, 1, RNE, 3, 1),   // fadd.d
      opfp(0x00, 2, 1, RNE, 3, 2),   // fadd.h
      opfp(0x00, 2, 1, RNE, 3, 3),   // fadd.q
      r4(OPC_FMADD, 4, 2, 1, RNE, 3, 1),   // fmadd.d
      r4(OPC_FNMADD, 4, 2, 1, RNE, 3, 2),  // fnmadd.h
      opfp(0x0B, 1, 1, RNE, 3),      // fsqrt.s with rs2 != 0
      opfp(0x04, 2, 1, 3, 3),        // fsgnj funct3 011
      opfp(0x04, 2, 1, 7, 3),
      opfp(0x05, 2, 1, 2, 3),        // fmin/fmax funct3 010
      opfp(0x14, 2, 1, 3, 3),        // compare funct3 011
      opfp(0x18, 2, 1, RNE, 3),      // fcvt.l.s (RV64)
      opfp(0x18, 3, 1, RNE, 3),      // fcvt.lu.s (RV64)
      opfp(0x1A, 2, 1, RNE, 3),      // fcvt.s.l (RV64)
      opfp(0x1C, 1, 1, 0, 3),        // fmv.x.w with rs2 != 0
      opfp(0x1C, 0, 1, 2, 3),        // funct5 11100 funct3 010
      opfp(0x1C, 1, 1, 1, 3),        // fclass with rs2 != 0
      opfp(0x1E, 0, 1, 1, 3),        // fmv.w.x funct3 001
      opfp(0x08, 1, 1, RNE, 3),      // fcvt.s.d
      opfp(0x08, 0, 1, RNE, 3, 1),   // fcvt.d.s
      opfp(0x06, 2, 1, 0, 3),
      opfp(0x07, 2, 1, 0, 3),
      opfp(0x1F, 0, 1, 0, 3),
      opfp(0x1D, 0, 1, 0, 3),
      opfp(0x1E, 1, 1, 0, 3),        // fli.s (Zfa, not in F)
      opfp(0x14, 2, 1, 4, 3),        // fleq.s (Zfa, not in F)
  };
  for (uint32_t b : bad) {
    Rig t(fpu_cfg());
    t.m.set_csr(0x305, 0x80);
    t.op(b);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, b);
    CHECK_EQ(r.next_pc, 0x80u);
  }
  // Without the FPU every F encoding, with every rm, is illegal (and fcsr does not exist).
  for (unsigned op = 0; op < f::NUM_OPS; ++op) {
    Rig t;
    t.m.set_csr(0x305, 0x80);
    t.op(enc(static_cast<Op>(op), RNE));
    CHECK(t.step().trap);
    CHECK_EQ(t.m.csr(0x342), 2u);
  }
  const uint32_t moves[] = {opfp(0x1C, 0, 1, 0, 3), opfp(0x1E, 0, 1, 0, 3),
                            r4(OPC_FMSUB, 4, 2, 1, DYN, 3)};
  for (uint32_t b : moves) {
    Rig t;
    t.op(b);
    CHECK(t.step().trap);
  }
}

// mstatus.FS (doc/registers.rst, Standard CSRs): resets to Off; all four values written as
// they are; SD = (FS == Dirty), read-only; misa.F.
TEST_CASE(fp_mstatus_fs_field) {
  od_ref::Model fresh(fpu_cfg());
  CHECK_EQ(fresh.csr(0x300), 3u << 11);            // reset: MPP = M, FS = Off, SD = 0
  CHECK_EQ(fresh.csr(0x301) & (1u << 5), 1u << 5);  // misa.F
  Rig t(fpu_cfg());
  const uint32_t vals[] = {0u, 1u, 2u, 3u};
  for (uint32_t fs : vals) {
    t.m.set_gpr(5 + fs, (fs << 13) | (1u << 31) | (3u << 11));  // SD written too: ignored
    t.op(rv::csrrw(0, 0x300, 5 + fs));
    t.op(rv::csrr(10, 0x300));
  }
  for (uint32_t fs : vals) {
    const od_ref::Retire& w = t.step();
    CHECK(!w.trap);
    CHECK_EQ(w.csr_wdata, (fs << 13) | (3u << 11) | (fs == 3 ? (1u << 31) : 0u));
    const od_ref::Retire& r = t.step();
    CHECK_EQ(r.gpr_wdata, (fs << 13) | (3u << 11) | (fs == 3 ? (1u << 31) : 0u));
  }
  // Without the FPU the field reads 0 whatever is written.
  Rig u;
  u.m.set_gpr(5, 3u << 13);
  u.op(rv::csrrs(6, 0x300, 5));
  u.op(rv::csrr(7, 0x300));
  u.step();
  CHECK_EQ(u.step().gpr_wdata & 0x80006000u, 0u);
}

// FS = Off: every F instruction (32-bit and compressed) and every access of fflags, frm and
// fcsr, reads included, is illegal with mtval = the instruction bits; nothing is written and
// FS stays Off.
TEST_CASE(fp_mstatus_fs_off_illegal) {
  const uint32_t insns[] = {
      opfp(0x00, 2, 1, RNE, 3),            // fadd.s
      opfp(0x14, 2, 1, 2, 3),              // feq.s (GPR destination)
      opfp(0x1C, 0, 1, 0, 3),              // fmv.x.w
      opfp(0x1E, 0, 1, 0, 3),              // fmv.w.x
      opfp(0x1C, 0, 1, 1, 3),              // fclass.s
      r4(OPC_FMADD, 4, 2, 1, RNE, 3),      // fmadd.s
      rv::i(0x004, 2, 2, 5, 0x07),         // flw f5, 4(x2)
      rv::s(0x008, 5, 2, 2, 0x27),         // fsw f5, 8(x2)
      rv::csrr(3, 0x001),                  // frflags
      rv::csrr(3, 0x002),                  // frrm
      rv::csrr(3, 0x003),                  // frcsr
      rv::csrrw(0, 0x001, 5),              // fsflags
      rv::csrrwi(0, 0x002, 1),             // fsrmi
  };
  for (uint32_t in : insns) {
    Rig t(fpu_cfg());
    t.m.set_csr(0x300, 3u << 11);  // FS = Off
    t.m.set_csr(0x305, 0x80);
    t.m.set_gpr(2, 0x00020000u);
    t.op(in);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, in);
    CHECK(!r.fpr_we);
    CHECK(!r.gpr_we);
    CHECK_EQ(r.mem[0].kind, 0);
    CHECK_EQ(t.m.csr(0x300) & 0x6000u, 0u);
  }
  const uint32_t cinsns[] = {0x60C0u, 0xE480u, 0xE80Eu, 0x6202u};  // c.flw c.fsw c.fswsp c.flwsp
  for (uint32_t c : cinsns) {
    Rig t(fpu_cfg());
    t.m.set_csr(0x300, 3u << 11);
    t.m.set_csr(0x305, 0x80);
    t.m.set_gpr(9, 0x00020000u);
    t.m.set_gpr(2, 0x00020100u);
    t.c(c);
    const od_ref::Retire& r = t.step();
    CHECK(r.trap);
    CHECK(r.rvc);
    CHECK_EQ(r.trap_cause, 2);
    CHECK_EQ(r.trap_tval, c);
  }
}

// FS becomes Dirty when an FPU instruction (any destination), an FLW or a write of an FP CSR
// commits; FSW, CSR reads and trapping F instructions leave it as it was.
TEST_CASE(fp_mstatus_fs_dirty) {
  struct Case {
    uint32_t insn;
    bool dirty;
  };
  const Case cases[] = {
      {opfp(0x00, 2, 1, RNE, 3), true},        // fadd.s
      {opfp(0x14, 2, 1, 2, 3), true},          // feq.s: GPR destination
      {opfp(0x14, 2, 1, 1, 0), true},          // flt.s x0: no register written
      {opfp(0x1C, 0, 1, 1, 3), true},          // fclass.s
      {opfp(0x1C, 0, 1, 0, 3), true},          // fmv.x.w
      {opfp(0x18, 0, 1, RTZ, 3), true},        // fcvt.w.s
      {opfp(0x04, 1, 1, 0, 3), true},          // fsgnj.s (no flags)
      {r4(OPC_FNMADD, 4, 2, 1, RNE, 3), true}, // fnmadd.s
      {rv::i(0x004, 2, 2, 5, 0x07), true},     // flw
      {rv::s(0x008, 5, 2, 2, 0x27), false},    // fsw
      {rv::csrr(3, 0x003), false},             // frcsr
      {rv::csrrs(3, 0x001, 0), false},         // csrrs with x0: a read
      {rv::csrrsi(3, 0x002, 0), false},        // csrrsi with 0: a read
      {rv::csrrw(0, 0x001, 5), true},          // fsflags
      {rv::csrrs(3, 0x002, 5), true},          // csrrs frm with a source: a write
      {rv::csrrci(3, 0x003, 1), true},         // csrrci fcsr, 1
      {opfp(0x00, 2, 1, 5, 3), false},         // rm = 5: illegal, traps
      {rv::i(0x003, 2, 2, 5, 0x07), false},    // misaligned flw (odd address): traps
  };
  const uint32_t start_fs[] = {1u, 2u};
  for (uint32_t fs : start_fs) {
    for (const Case& k : cases) {
      Rig t(fpu_cfg());
      t.m.set_csr(0x300, (3u << 11) | (fs << 13));
      t.m.set_csr(0x305, 0x80);
      t.m.set_gpr(2, 0x00020000u);
      t.m.set_gpr(5, 0u);
      t.m.set_fpr(1, ONE);
      t.m.set_fpr(2, TWO);
      t.m.set_fpr(4, THREE);
      t.op(k.insn);
      t.step();
      const uint32_t want = k.dirty ? 3u : fs;
      CHECK_EQ((t.m.csr(0x300) >> 13) & 3u, want);
      CHECK_EQ(t.m.csr(0x300) >> 31, want == 3u ? 1u : 0u);
    }
  }
  // A trap and MRET leave FS unchanged; a CSR write of mstatus sets what it writes.
  Rig t(fpu_cfg());
  t.m.set_csr(0x300, (3u << 11) | (2u << 13));
  t.m.set_csr(0x305, 0x80);
  t.op(0x00000073u);  // ecall
  t.step();
  CHECK_EQ((t.m.csr(0x300) >> 13) & 3u, 2u);
  t.at = 0x80;
  t.m.set_csr(0x341, 0x100);
  t.op(0x30200073u);  // mret
  t.step();
  CHECK_EQ(t.m.pc(), 0x100u);
  CHECK_EQ((t.m.csr(0x300) >> 13) & 3u, 2u);
}

// The fflags fields of the retire record: fflags_we for every committed FPU instruction
// (GPR destinations and flagless operations included), with the whole accrued fflags; never for
// FLW, FSW, CSR instructions or a trapping F instruction.
TEST_CASE(fp_retire_fflags) {
  Rig t(fpu_cfg());
  t.m.set_csr(0x305, 0x80);
  t.m.set_gpr(2, 0x00020000u);
  t.m.set_fpr(1, ONE);
  t.m.set_fpr(2, THREE);
  t.m.set_fpr(3, SIGNAN);
  t.op(opfp(0x03, 2, 1, RNE, 4));       // fdiv.s f4, f1, f2: NX
  t.op(opfp(0x14, 3, 1, 2, 5));         // feq.s x5, f1, f3: NV (signaling operand)
  t.op(opfp(0x1C, 0, 4, 0, 6));         // fmv.x.w x6, f4: no flag
  t.op(rv::i(0x000, 2, 2, 7, 0x07));    // flw f7, 0(x2)
  t.op(rv::s(0x004, 4, 2, 2, 0x27));    // fsw f4, 4(x2)
  t.op(rv::csrrwi(8, CSR_FFLAGS, 0));   // clear
  t.op(opfp(0x04, 2, 1, 0, 9));         // fsgnj.s f9, f1, f2: no flag
  t.op(opfp(0x00, 2, 1, 5, 10));        // rm = 5: illegal
  const struct {
    bool we;
    uint32_t v;
  } want[] = {{true, NX}, {true, NX | NV}, {true, NX | NV}, {false, 0}, {false, 0},
              {false, 0}, {true, 0},       {false, 0}};
  for (const auto& w : want) {
    const od_ref::Retire& r = t.step();
    CHECK_EQ(r.fflags_we, w.we);
    if (w.we) CHECK_EQ(r.fflags_wdata, w.v);
  }
  CHECK_EQ(t.m.csr(0x342), 2u);
}

// The register-write flags of the branch file: an F result in a GPR clears its V flag.
TEST_CASE(fp_gpr_write_clears_v) {
  Rig t(fpu_cfg());
  t.m.set_csr(0x801, 1u << 3);  // odgprsat: V of x3
  t.m.set_fpr(1, ONE);
  t.op(opfp(0x14, 1, 1, 2, 3));  // feq.s x3, f1, f1
  t.step();
  CHECK_EQ(t.m.gpr(3), 1u);
  CHECK_EQ(t.m.csr(0x801) & (1u << 3), 0u);
}

// The stateless DPI-C functions and od_ref_set_fpr.
TEST_CASE(fp_dpi_functions) {
  CHECK_EQ(od_ref_fp_result(f::OP_DIV, ONE, THREE, 0, RUP), 0x3EAAAAABu);
  CHECK_EQ(od_ref_fp_flags(f::OP_DIV, ONE, THREE, 0, RUP), NX);
  CHECK_EQ(od_ref_fp_result(f::OP_MADD, MAXF, TWO, NMAXF, RNE), MAXF);
  CHECK_EQ(od_ref_fp_flags(f::OP_CVT_W_S, PINF, 0, 0, RNE), NV);
  CHECK_EQ(od_ref_fp_result(f::NUM_OPS, ONE, ONE, 0, RNE), 0u);
  CHECK_EQ(od_ref_fp_flags(f::NUM_OPS, ONE, ONE, 0, RNE), 0xFFFFFFFFu);
  CHECK_EQ(od_ref_fp_flags(f::OP_ADD, ONE, ONE, 0, 5), 0xFFFFFFFFu);
  CHECK_EQ(od_ref_fp_flags(f::OP_ADD, ONE, ONE, 0, DYN), 0xFFFFFFFFu);
  const od_ref::Config c = fpu_cfg();
  void* h = od_ref_new_opt(c.itcm_base, c.itcm_bytes, c.xdtcm_base, c.xdtcm_bytes, c.ydtcm_base,
                           c.ydtcm_bytes, c.periph_base, c.periph_bytes, 0, 0, 1, 0, 0);
  CHECK(h != nullptr);
  od_ref_set_fpr(h, 17, 0x12345678u);
  CHECK_EQ(od_ref_get_fpr(h, 17), 0x12345678u);
  od_ref_free(h);
}

// Throughput with F instructions: a hardware loop over arithmetic, fused, divide, square root,
// conversions and a compare (operands fixed, so every iteration computes the same finite
// values) must step at least two million instructions per second.
TEST_CASE(perf_fp_steps_per_second) {
  Rig t(fpu_cfg());
  const uint32_t iterations = 250000;
  t.m.set_gpr(4, iterations);
  t.m.set_fpr(1, ONE);
  t.m.set_fpr(2, 0x3F800008u);
  t.op(dsp::lpsetup(0, 4, 40));               // 0: body [4, 40)
  t.op(opfp(0x00, 2, 1, RNE, 3));             // 4: fadd.s f3, f1, f2
  t.op(opfp(0x02, 2, 3, RUP, 5));             // 8: fmul.s f5, f3, f2
  t.op(r4(OPC_FMADD, 1, 2, 5, DYN, 6));       // 12: fmadd.s f6, f5, f2, f1
  t.op(opfp(0x03, 2, 6, RTZ, 7));             // 16: fdiv.s f7, f6, f2
  t.op(opfp(0x0B, 0, 7, RNE, 8));             // 20: fsqrt.s f8, f7
  t.op(opfp(0x18, 0, 8, RMM, 5));             // 24: fcvt.w.s x5, f8
  t.op(opfp(0x1A, 0, 5, RNE, 9));             // 28: fcvt.s.w f9, x5
  t.op(opfp(0x14, 8, 9, 1, 6));               // 32: flt.s x6, f9, f8
  t.op(rv::addi(14, 14, 1));                  // 36
  const uint64_t n = 1 + 9ull * iterations;
  // Processor time of this process, not wall-clock time: the check is of the model's speed,
  // not of the load that other jobs put on the machine.
  const std::clock_t t0 = std::clock();
  for (uint64_t k = 0; k < n; ++k) t.m.step(0);
  const std::clock_t t1 = std::clock();
  const double s = static_cast<double>(t1 - t0) / CLOCKS_PER_SEC;
  const double rate = static_cast<double>(n) / s;
  std::printf("  perf (F): %.1f million instructions per second\n", rate / 1e6);
  CHECK_EQ(t.m.pc(), 40u);
  CHECK_EQ(t.m.gpr(14), iterations);
  // f6 is about 2 * 1 + 1 = 3, f8 about sqrt(3) = 1.73, which rounds to 2; 2.0 < 1.73 is false
  CHECK_EQ(t.m.gpr(5), 2u);
  CHECK_EQ(t.m.gpr(6), 0u);
  CHECK_EQ(t.m.fpr(9), TWO);
  CHECK(rate >= 2.0e6);
}
