// Unit-test support for the reference model: a minimal check framework, instruction encoders
// written from the field layouts of doc/isa.rst and the RISC-V specification (independent of
// the model's decoder), and a rig that loads a program into the ITCM and steps the model.
#ifndef OD_REF_TEST_H
#define OD_REF_TEST_H

#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "../od_ref.h"

namespace odt {

// ---------------------------------------------------------------------------------------------
// Framework: a test case is a named function; it fails when any of its checks fails.
// ---------------------------------------------------------------------------------------------
struct Case {
  const char* name;
  std::function<void()> fn;
};
std::vector<Case>& registry();
struct Register {
  Register(const char* n, std::function<void()> f) { registry().push_back({n, f}); }
};
void fail_check(const char* file, int line, const std::string& msg);

#define ODT_CAT2(a, b) a##b
#define ODT_CAT(a, b) ODT_CAT2(a, b)
#define TEST_CASE(name)                                                  \
  static void ODT_CAT(test_, name)();                                    \
  static ::odt::Register ODT_CAT(reg_, name)(#name, ODT_CAT(test_, name)); \
  static void ODT_CAT(test_, name)()

#define CHECK(cond)                                                      \
  do {                                                                   \
    if (!(cond)) ::odt::fail_check(__FILE__, __LINE__, "CHECK(" #cond ")"); \
  } while (0)

#define CHECK_EQ(a, b)                                                             \
  do {                                                                             \
    const unsigned long long odt_a = static_cast<unsigned long long>(a);           \
    const unsigned long long odt_b = static_cast<unsigned long long>(b);           \
    if (odt_a != odt_b) {                                                          \
      char odt_buf[256];                                                           \
      std::snprintf(odt_buf, sizeof(odt_buf), "%s == %s: 0x%llx != 0x%llx", #a, #b, \
                    odt_a, odt_b);                                                 \
      ::odt::fail_check(__FILE__, __LINE__, odt_buf);                              \
    }                                                                              \
  } while (0)

// ---------------------------------------------------------------------------------------------
// Encoders
// ---------------------------------------------------------------------------------------------
namespace rv {
constexpr uint32_t r(unsigned f7, unsigned rs2, unsigned rs1, unsigned f3, unsigned rd,
                     unsigned opc) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}
constexpr uint32_t i(int32_t imm, unsigned rs1, unsigned f3, unsigned rd, unsigned opc) {
  return ((static_cast<uint32_t>(imm) & 0xFFFu) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) |
         opc;
}
constexpr uint32_t s(int32_t imm, unsigned rs2, unsigned rs1, unsigned f3, unsigned opc) {
  return (((static_cast<uint32_t>(imm) >> 5) & 0x7Fu) << 25) | (rs2 << 20) | (rs1 << 15) |
         (f3 << 12) | ((static_cast<uint32_t>(imm) & 0x1Fu) << 7) | opc;
}
constexpr uint32_t b(int32_t imm, unsigned rs2, unsigned rs1, unsigned f3) {
  const uint32_t u = static_cast<uint32_t>(imm);
  return (((u >> 12) & 1u) << 31) | (((u >> 5) & 0x3Fu) << 25) | (rs2 << 20) | (rs1 << 15) |
         (f3 << 12) | (((u >> 1) & 0xFu) << 8) | (((u >> 11) & 1u) << 7) | 0x63u;
}
constexpr uint32_t jal(unsigned rd, int32_t imm) {
  const uint32_t u = static_cast<uint32_t>(imm);
  return (((u >> 20) & 1u) << 31) | (((u >> 1) & 0x3FFu) << 21) | (((u >> 11) & 1u) << 20) |
         (((u >> 12) & 0xFFu) << 12) | (rd << 7) | 0x6Fu;
}
constexpr uint32_t addi(unsigned rd, unsigned rs1, int32_t imm) { return i(imm, rs1, 0, rd, 0x13); }
constexpr uint32_t lui(unsigned rd, uint32_t imm20) { return (imm20 << 12) | (rd << 7) | 0x37u; }
constexpr uint32_t add(unsigned rd, unsigned a, unsigned b2) { return r(0, b2, a, 0, rd, 0x33); }
constexpr uint32_t lw(unsigned rd, unsigned rs1, int32_t imm) { return i(imm, rs1, 2, rd, 0x03); }
constexpr uint32_t sw(unsigned rs2, unsigned rs1, int32_t imm) { return s(imm, rs2, rs1, 2, 0x23); }
constexpr uint32_t jalr(unsigned rd, unsigned rs1, int32_t imm) {
  return i(imm, rs1, 0, rd, 0x67);
}
constexpr uint32_t csrrw(unsigned rd, unsigned csr, unsigned rs1) {
  return (csr << 20) | (rs1 << 15) | (1u << 12) | (rd << 7) | 0x73u;
}
constexpr uint32_t csrrs(unsigned rd, unsigned csr, unsigned rs1) {
  return (csr << 20) | (rs1 << 15) | (2u << 12) | (rd << 7) | 0x73u;
}
constexpr uint32_t csrrc(unsigned rd, unsigned csr, unsigned rs1) {
  return (csr << 20) | (rs1 << 15) | (3u << 12) | (rd << 7) | 0x73u;
}
constexpr uint32_t csrrwi(unsigned rd, unsigned csr, unsigned z) {
  return (csr << 20) | (z << 15) | (5u << 12) | (rd << 7) | 0x73u;
}
constexpr uint32_t csrrsi(unsigned rd, unsigned csr, unsigned z) {
  return (csr << 20) | (z << 15) | (6u << 12) | (rd << 7) | 0x73u;
}
constexpr uint32_t csrrci(unsigned rd, unsigned csr, unsigned z) {
  return (csr << 20) | (z << 15) | (7u << 12) | (rd << 7) | 0x73u;
}
constexpr uint32_t csrr(unsigned rd, unsigned csr) { return csrrs(rd, csr, 0); }
constexpr uint32_t csrw(unsigned csr, unsigned rs1) { return csrrw(0, csr, rs1); }
constexpr uint32_t ECALL = 0x00000073u;
constexpr uint32_t EBREAK = 0x00100073u;
constexpr uint32_t MRET = 0x30200073u;
constexpr uint32_t WFI = 0x10500073u;
constexpr uint32_t NOP = 0x00000013u;
}  // namespace rv

// Extension (doc/isa.rst). Predicate helpers give the 5-bit pred field.
namespace dsp {
constexpr unsigned PS(unsigned flag, bool inv = false) { return 0x10u | (inv ? 8u : 0u) | flag; }
enum : unsigned { DZ = 1, DS = 2, DV = 3, DP = 4 };
constexpr unsigned PD(unsigned cond, bool inv = false) { return (inv ? 8u : 0u) | cond; }

constexpr uint32_t ext(unsigned pred, unsigned f2, unsigned rs2, unsigned rs1, unsigned f3,
                       unsigned rd, unsigned opc) {
  return (pred << 27) | (f2 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}
// custom-0 SIMD: f3, f2 select the operation; unary ops put the selector in rs2
constexpr uint32_t simd(unsigned f3, unsigned f2, unsigned rd, unsigned rs1, unsigned rs2,
                        unsigned pred = 0) {
  return ext(pred, f2, rs2, rs1, f3, rd, 0x0B);
}
// custom-1 dual load: [24:20] rd_y, [17:15] ar_y, [14:12] ar_x, [11:7] rd_x
constexpr uint32_t dload(unsigned rdx, unsigned rdy, unsigned arx, unsigned ary,
                         unsigned pred = 0) {
  return (pred << 27) | (rdy << 20) | (ary << 15) | (arx << 12) | (rdx << 7) | 0x2Bu;
}
// custom-2 AR load: off6 = signed offset field or index register; mode 3 bits
constexpr uint32_t arld(unsigned f3, unsigned rd, unsigned ar, unsigned mode, int off6,
                        unsigned pred = 0) {
  const uint32_t o = static_cast<uint32_t>(off6) & 0x3Fu;
  return (pred << 27) | ((o >> 5) << 26) | ((mode >> 2) << 25) | ((o & 31u) << 20) |
         ((mode & 3u) << 18) | (ar << 15) | (f3 << 12) | (rd << 7) | 0x5Bu;
}
constexpr uint32_t arst(unsigned f3, unsigned rs2, unsigned ar, unsigned mode, int off6,
                        unsigned pred = 0) {
  const uint32_t o = static_cast<uint32_t>(off6) & 0x3Fu;
  return (pred << 27) | ((o >> 5) << 26) | ((mode >> 2) << 25) | (rs2 << 20) |
         ((mode & 3u) << 18) | (ar << 15) | (f3 << 12) | ((o & 31u) << 7) | 0x5Bu;
}
enum : unsigned { LB = 0, LH = 1, LW = 2, SB = 3, LBU = 4, LHU = 5, SH = 6, SW = 7 };
enum : unsigned { POSTM = 0, POSTI = 1, PREM = 2, PREI = 3, IDXR = 4, IDXI = 5 };
// custom-3
constexpr uint32_t c3(unsigned pred, unsigned f2, unsigned rs2, unsigned rs1, unsigned f3,
                      unsigned rd) {
  return ext(pred, f2, rs2, rs1, f3, rd, 0x7B);
}
constexpr uint32_t cmp(unsigned fd, unsigned op4, unsigned rs1, unsigned rs2, unsigned pred = 0) {
  return c3(pred, op4 >> 2, rs2 & 31u, rs1, 0, ((op4 & 3u) << 3) | fd);
}
constexpr uint32_t flog(unsigned fd, unsigned op3, unsigned fs1, unsigned fs2, unsigned pred = 0) {
  return c3(pred, op3 >> 2, fs2, fs1, 1, ((op3 & 3u) << 3) | fd);
}
constexpr uint32_t brf(unsigned rt, int off, unsigned pred) {
  const uint32_t o = (static_cast<uint32_t>(off) >> 1) & 0xFFFu;
  return (pred << 27) | (o << 15) | (2u << 12) | (rt << 7) | 0x7Bu;
}
// LPSETUP: end offset (bytes, even) = {[26:20],[11:8],0}
constexpr uint32_t lpsetup(unsigned lid, unsigned rs1, unsigned endoff, unsigned pred = 0) {
  return (pred << 27) | (((endoff >> 5) & 0x7Fu) << 20) | (rs1 << 15) | (3u << 12) |
         (((endoff >> 1) & 0xFu) << 8) | (lid << 7) | 0x7Bu;
}
// LPSETUPI: end offset = {[26:25],[11:8],0}; count [24:15]
constexpr uint32_t lpsetupi(unsigned lid, unsigned count, unsigned endoff, unsigned pred = 0) {
  return (pred << 27) | (((endoff >> 5) & 3u) << 25) | ((count & 0x3FFu) << 15) | (4u << 12) |
         (((endoff >> 1) & 0xFu) << 8) | (lid << 7) | 0x7Bu;
}
enum : unsigned { SEL_A = 0, SEL_M = 1, SEL_B = 2, SEL_L = 3 };
constexpr uint32_t arwr(unsigned ar, unsigned sel, unsigned rs1, unsigned pred = 0) {
  return c3(pred, 0, 0, rs1, 5, (sel << 3) | ar);
}
constexpr uint32_t arrd(unsigned rd, unsigned ar, unsigned sel, unsigned pred = 0) {
  return c3(pred, 1, 0, (sel << 3) | ar, 5, rd);
}
constexpr uint32_t araddi(unsigned ar, int imm10, unsigned pred = 0) {
  return (pred << 27) | (2u << 25) | ((static_cast<uint32_t>(imm10) & 0x3FFu) << 15) |
         (5u << 12) | (ar << 7) | 0x7Bu;
}
constexpr uint32_t lbctl(unsigned op, unsigned pred = 0) { return c3(pred, 3, op, 0, 5, 0); }
// MAC: op4 = {[25],[11:9]}, acc [8:7], frac [26]
constexpr uint32_t mac(unsigned op4, unsigned acc, unsigned rs1, unsigned rs2, bool frac,
                       unsigned pred = 0) {
  return (pred << 27) | ((frac ? 1u : 0u) << 26) | ((op4 >> 3) << 25) | (rs2 << 20) |
         (rs1 << 15) | (6u << 12) | ((op4 & 7u) << 9) | (acc << 7) | 0x7Bu;
}
enum : unsigned { MACD = 0, MSUD, MULD, MACS, MSUS, MULS, MACXS, MACL, DOTSS, DOTUU, DOTSU };
// EXTR family: f2 0 EXTR, 1 EXTRH, 2 EXTRP; s [16:15], rnd [18:17], sat [19], sh [24:20]
constexpr uint32_t extr(unsigned f2, unsigned rd, unsigned s, unsigned sh, unsigned rnd, bool sat,
                        unsigned pred = 0) {
  return c3(pred, f2, sh, ((sat ? 1u : 0u) << 4) | (rnd << 2) | s, 7, rd);
}
enum : unsigned { ACCRL = 0, ACCRH, ACCWL, ACCWH, ACCCLR, ACCMV };
// ACCMOV reads: rd, s; writes: d in [8:7], rs1 source, s for ACCMV
constexpr uint32_t accrd(unsigned op, unsigned rd, unsigned s, unsigned pred = 0) {
  return c3(pred, 3, op, s, 7, rd);
}
constexpr uint32_t accwr(unsigned op, unsigned d, unsigned rs1_or_s, unsigned pred = 0) {
  return c3(pred, 3, op, rs1_or_s, 7, d);
}
}  // namespace dsp

// ---------------------------------------------------------------------------------------------
// Rig: npu-control memory map, program at ITCM address 0
// ---------------------------------------------------------------------------------------------
od_ref::Config npu_cfg();

struct Rig {
  od_ref::Model m;
  uint32_t at = 0;  // next program address
  // With the FPU, FS is set to Initial (it resets to Off, where every F instruction is
  // illegal); the mstatus.FS cases set it themselves.
  explicit Rig(const od_ref::Config& c = npu_cfg()) : m(c) {
    if (c.has_fpu) m.set_csr(0x300, (3u << 11) | (1u << 13));
  }
  void put32(uint32_t addr, uint32_t v) {
    for (unsigned k = 0; k < 4; ++k) m.write_byte(addr + k, static_cast<uint8_t>(v >> (8 * k)));
  }
  void put16(uint32_t addr, uint32_t v) {
    m.write_byte(addr, static_cast<uint8_t>(v));
    m.write_byte(addr + 1, static_cast<uint8_t>(v >> 8));
  }
  uint32_t get32(uint32_t addr) const {
    uint32_t v = 0;
    for (unsigned k = 0; k < 4; ++k) v |= static_cast<uint32_t>(m.read_byte(addr + k)) << (8 * k);
    return v;
  }
  // Appends instructions at the program pointer.
  Rig& op(uint32_t insn) {
    put32(at, insn);
    at += 4;
    return *this;
  }
  Rig& c(uint32_t insn16) {
    put16(at, insn16);
    at += 2;
    return *this;
  }
  Rig& ops(std::initializer_list<uint32_t> l) {
    for (uint32_t v : l) op(v);
    return *this;
  }
  const od_ref::Retire& step(uint32_t dut = 0) { return m.step(dut); }
  void run(unsigned n) {
    for (unsigned k = 0; k < n; ++k) m.step(0);
  }
  // Runs one instruction of two operands in x1, x2 (result rd), returning the retire record.
  const od_ref::Retire& exec2(uint32_t insn, uint32_t a, uint32_t b2);
};

// PMP entry 0 over the whole address space with R, W and X, for tests that run user code (the
// reset state of the PMP denies every user access).
inline void pmp_allow_all(od_ref::Model& m) {
  m.set_csr(0x3B0, 0xFFFFFFFFu);  // pmpaddr0: NAPOT, every address
  m.set_csr(0x3A0, 0x1Fu);        // pmp0cfg: NAPOT, X W R
}

// Executes one SIMD-class instruction with x1 = a, x2 = b, writing x3; returns x3 and V(x3).
struct Res {
  uint32_t v;
  bool sat;
};
Res run_alu(uint32_t insn_rd3_rs1_rs2, uint32_t a, uint32_t b);

}  // namespace odt

#endif  // OD_REF_TEST_H
