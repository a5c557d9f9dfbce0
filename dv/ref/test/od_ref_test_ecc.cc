// Self-test of the (39,32) SECDED code of od_ref_ecc.h against doc/tcm.rst (ECC, Code): the
// columns equal the page's printed table, the encoder's per-check-bit data counts and the word
// 0, every single-bit error of random code words is corrected, every double-bit error is
// detected, the poison pattern decodes as uncorrectable with syndrome 0x03.
#include <cstdint>
#include <random>

#include "../od_ref_ecc.h"
#include "od_ref_test.h"

namespace {
using namespace od_ref::ecc;

constexpr uint8_t kPrinted[32] = {0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16, 0x19,
                                  0x1A, 0x1C, 0x23, 0x25, 0x26, 0x29, 0x2A, 0x2C,
                                  0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49,
                                  0x4A, 0x4C, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62};

TEST_CASE(ecc_columns) {
  for (unsigned j = 0; j < 32; ++j) CHECK_EQ(col(j), kPrinted[j]);
  for (unsigned i = 0; i < 7; ++i) CHECK_EQ(col(32 + i), 1u << i);
  // data bits per check bit: 15, 15, 14, 14, 14, 12, 12
  const unsigned n_exp[7] = {15, 15, 14, 14, 14, 12, 12};
  for (unsigned i = 0; i < 7; ++i) {
    unsigned n = 0;
    for (unsigned j = 0; j < 32; ++j) n += (col(j) >> i) & 1u;
    CHECK_EQ(n, n_exp[i]);
  }
  CHECK_EQ(enc(0), 0);
  // all 39 columns distinct and non-zero
  for (unsigned a = 0; a < 39; ++a) {
    CHECK(col(a) != 0);
    for (unsigned b = a + 1; b < 39; ++b) CHECK(col(a) != col(b));
  }
}

TEST_CASE(ecc_single_double) {
  std::mt19937 rng(0x39u);
  unsigned bad_single = 0;
  unsigned bad_double = 0;
  for (unsigned n = 0; n < 200; ++n) {
    const uint32_t d = (n == 0) ? 0u : (n == 1) ? 0xFFFFFFFFu : rng();
    const uint64_t cw = codeword(d);
    Result r = decode(cw);
    if (r.kind != CLEAN || r.data != d || r.syn != 0) ++bad_single;
    for (unsigned a = 0; a < kCwW; ++a) {
      r = decode(cw ^ (1ull << a));
      if (r.kind != CORRECTED || r.data != d || r.syn != col(a)) ++bad_single;
      if (flip_kind(1ull << a) != CORRECTED) ++bad_single;
      for (unsigned b = a + 1; b < kCwW; ++b) {
        const uint64_t m = (1ull << a) | (1ull << b);
        r = decode(cw ^ m);
        if (r.kind != UNCORRECTABLE || r.syn != (col(a) ^ col(b))) ++bad_double;
        if (flip_kind(m) != UNCORRECTABLE) ++bad_double;
      }
    }
    r = decode(cw ^ (static_cast<uint64_t>(kPoison) << 32));
    if (r.kind != UNCORRECTABLE || r.syn != kPoison) ++bad_double;
  }
  CHECK_EQ(bad_single, 0);
  CHECK_EQ(bad_double, 0);
}

}  // namespace

// Model behaviour (doc/tcm.rst, ECC): injection through ECCINJ into the next core store of the
// selected bank, corrected loads, the load access fault of an uncorrectable word, a partial
// store into it (poisoned, stays uncorrectable), a full store (clean), the check disabled (data
// as stored), the ECC registers the model predicts.
namespace {
using odt::Rig;
namespace rv = odt::rv;
constexpr uint32_t kPer = 0x00040000u;
constexpr uint32_t kX = 0x00020000u;

// x10 = periph base, x11 = X DTCM base; x5 = value written to a register
void inj(Rig& t, uint32_t lo, uint32_t hi, uint32_t ctl) {
  t.m.set_gpr(5, lo);
  t.op(rv::sw(5, 10, 0x134));  // ECCINJLO (offset 0x3134 from x10 = per + 0x3000)
  t.m.step();
  t.m.set_gpr(5, hi);
  t.op(rv::sw(5, 10, 0x138));
  t.m.step();
  t.m.set_gpr(5, ctl);
  t.op(rv::sw(5, 10, 0x130));
  t.m.step();
}

TEST_CASE(ecc_model_inject_load) {
  Rig t;
  t.m.set_csr(0x305, 0x800);  // mtvec
  t.m.set_gpr(10, kPer + 0x3000u);
  t.m.set_gpr(11, kX);
  // single error into X DTCM bank 1 (word kX + 4): arm, then store there
  inj(t, 1u << 7, 0, 1u | (1u << 1) | (1u << 3));
  t.m.set_gpr(6, 0x12345678u);
  t.op(rv::sw(6, 11, 4));
  t.m.step();
  t.op(rv::lw(7, 11, 4));
  const od_ref::Retire& r1 = t.m.step();
  CHECK(!r1.trap);
  CHECK_EQ(r1.gpr_wdata, 0x12345678u);  // corrected
  // double error into bank 0 (word kX + 8): a store to bank 1 first does not take it
  inj(t, 3u, 0, 1u | (1u << 1));
  t.op(rv::sw(6, 11, 12));  // bank 1
  t.m.step();
  t.op(rv::sw(6, 11, 8));  // bank 0: injected
  t.m.step();
  t.op(rv::lw(7, 11, 12));
  CHECK(!t.m.step().trap);
  t.op(rv::lw(7, 11, 8));
  const od_ref::Retire& r2 = t.m.step();
  CHECK(r2.trap);
  CHECK_EQ(r2.trap_cause, 5);
  CHECK_EQ(r2.trap_tval, kX + 8);
  // a byte load of the word faults too; a halfword-aligned 32-bit load whose upper half is in
  // the word faults with mtval its access address
  t.at = 0x100;
  t.m.set_pc(0x100);
  t.op(rv::i(2, 11, 4, 7, 0x03));  // lbu x7, 2(x11): word kX, clean
  CHECK(!t.m.step().trap);
  t.m.set_gpr(12, kX + 6);
  t.op(rv::lw(7, 12, 0));  // halves at kX + 6 (word kX + 4) and kX + 8 (uncorrectable)
  const od_ref::Retire& r3 = t.m.step();
  CHECK(r3.trap);
  CHECK_EQ(r3.trap_tval, kX + 6);
  // partial store into the uncorrectable word: poisoned, still faults
  t.at = 0x200;
  t.m.set_pc(0x200);
  t.op(rv::s(8, 6, 11, 0, 0x23));  // sb x6, 8(x11)
  t.m.step();
  t.op(rv::lw(7, 11, 8));
  CHECK(t.m.step().trap);
  // full store: clean again
  t.at = 0x300;
  t.m.set_pc(0x300);
  t.op(rv::sw(6, 11, 8));
  t.m.step();
  t.op(rv::lw(7, 11, 8));
  CHECK(!t.m.step().trap);
  // check disabled: a single data-bit error reads as stored
  inj(t, 1u << 4, 0, 1u | (1u << 1) | (1u << 3));
  t.op(rv::sw(6, 11, 20));  // bank 1
  t.m.step();
  t.m.set_gpr(5, 0x5);      // ECCCTRL: X DTCM check off
  t.op(rv::sw(5, 10, 0x100));
  t.m.step();
  t.op(rv::lw(7, 11, 20));
  const od_ref::Retire& r4 = t.m.step();
  CHECK(!r4.trap);
  CHECK_EQ(r4.gpr_wdata, 0x12345678u ^ (1u << 4));
  t.op(rv::lw(7, 10, 0x100));  // ECCCTRL predicted
  CHECK_EQ(t.m.step().gpr_wdata, 5u);
  t.op(rv::lw(7, 10, 0x134));  // ECCINJLO predicted
  CHECK_EQ(t.m.step().gpr_wdata, 1u << 4);
  od_ref::StepIn in;
  in.load_rdata = 0xFFFFFFFFu;
  t.op(rv::lw(7, 10, 0x130));  // ECCINJ: fields predicted, ARM the design's
  CHECK_EQ(t.m.step(in).gpr_wdata, 0xBu);
}

}  // namespace
