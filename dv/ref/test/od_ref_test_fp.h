// Unit-test support for the F extension: OP-FP and R4 encoders written from the RISC-V F
// specification's instruction formats (independent of the model's decoder), the encoding of
// each fp::Op with fixed registers, and a rig that executes one F instruction on given operands
// through Model::step().
#ifndef OD_REF_TEST_FP_H
#define OD_REF_TEST_FP_H

#include <cstdint>

#include "od_ref_test.h"

namespace odt {
namespace fpt {

using od_ref::fp::Op;

// fflags bits
enum : uint32_t { NX = 1, UF = 2, OF = 4, DZ = 8, NV = 16 };
// rm field values
enum : unsigned { RNE = 0, RTZ = 1, RDN = 2, RUP = 3, RMM = 4, DYN = 7 };

constexpr uint32_t CSR_FFLAGS = 0x001;
constexpr uint32_t CSR_FRM = 0x002;
constexpr uint32_t CSR_FCSR = 0x003;

// Frequently used values
enum : uint32_t {
  PZERO = 0x00000000u,
  NZERO = 0x80000000u,
  ONE = 0x3F800000u,
  NONE = 0xBF800000u,  // -1
  TWO = 0x40000000u,
  HALF = 0x3F000000u,
  THREE = 0x40400000u,
  PINF = 0x7F800000u,
  NINF = 0xFF800000u,
  CNAN = 0x7FC00000u,   // canonical quiet NaN
  QNANP = 0x7FC12345u,  // quiet NaN with a payload
  SIGNAN = 0x7F800001u,
  NSIGNAN = 0xFFA00000u,  // negative signaling NaN
  MAXF = 0x7F7FFFFFu,
  NMAXF = 0xFF7FFFFFu,
  MINN = 0x00800000u,  // smallest normal 2^-126
  MINS = 0x00000001u,  // smallest subnormal 2^-149
  NMINS = 0x80000001u,
  MAXS = 0x007FFFFFu   // largest subnormal
};

// OP-FP: funct5 [31:27], fmt [26:25], rs2, rs1, funct3 (rm), rd, opcode 1010011
constexpr uint32_t opfp(unsigned f5, unsigned rs2, unsigned rs1, unsigned f3, unsigned rd,
                        unsigned fmt = 0) {
  return (f5 << 27) | (fmt << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | 0x53u;
}
// R4: rs3 [31:27], fmt [26:25], rs2, rs1, rm, rd, opcode (FMADD 1000011, FMSUB 1000111,
// FNMSUB 1001011, FNMADD 1001111)
constexpr uint32_t r4(unsigned opc, unsigned rs3, unsigned rs2, unsigned rs1, unsigned rm,
                      unsigned rd, unsigned fmt = 0) {
  return (rs3 << 27) | (fmt << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | opc;
}
enum : unsigned { OPC_FMADD = 0x43, OPC_FMSUB = 0x47, OPC_FNMSUB = 0x4B, OPC_FNMADD = 0x4F };

// Operand registers of the rig: f1 (or x1), f2, f4; result in f3 or x3.
constexpr unsigned RS1 = 1;
constexpr unsigned RS2 = 2;
constexpr unsigned RS3 = 4;
constexpr unsigned RD = 3;

inline bool int_src(Op op) { return op == od_ref::fp::OP_CVT_S_W || op == od_ref::fp::OP_CVT_S_WU; }
inline bool int_dest(Op op) {
  switch (op) {
    case od_ref::fp::OP_EQ:
    case od_ref::fp::OP_LT:
    case od_ref::fp::OP_LE:
    case od_ref::fp::OP_CLASS:
    case od_ref::fp::OP_CVT_W_S:
    case od_ref::fp::OP_CVT_WU_S:
      return true;
    default:
      return false;
  }
}
// True when the instruction has an rm field.
inline bool has_rm(Op op) {
  switch (op) {
    case od_ref::fp::OP_SGNJ:
    case od_ref::fp::OP_SGNJN:
    case od_ref::fp::OP_SGNJX:
    case od_ref::fp::OP_MIN:
    case od_ref::fp::OP_MAX:
    case od_ref::fp::OP_EQ:
    case od_ref::fp::OP_LT:
    case od_ref::fp::OP_LE:
    case od_ref::fp::OP_CLASS:
      return false;
    default:
      return true;
  }
}

// The instruction of op with the rig's registers; rm is the rm field where the format has one.
inline uint32_t enc(Op op, unsigned rm) {
  namespace f = od_ref::fp;
  switch (op) {
    case f::OP_ADD: return opfp(0x00, RS2, RS1, rm, RD);
    case f::OP_SUB: return opfp(0x01, RS2, RS1, rm, RD);
    case f::OP_MUL: return opfp(0x02, RS2, RS1, rm, RD);
    case f::OP_DIV: return opfp(0x03, RS2, RS1, rm, RD);
    case f::OP_SQRT: return opfp(0x0B, 0, RS1, rm, RD);
    case f::OP_MADD: return r4(OPC_FMADD, RS3, RS2, RS1, rm, RD);
    case f::OP_MSUB: return r4(OPC_FMSUB, RS3, RS2, RS1, rm, RD);
    case f::OP_NMSUB: return r4(OPC_FNMSUB, RS3, RS2, RS1, rm, RD);
    case f::OP_NMADD: return r4(OPC_FNMADD, RS3, RS2, RS1, rm, RD);
    case f::OP_SGNJ: return opfp(0x04, RS2, RS1, 0, RD);
    case f::OP_SGNJN: return opfp(0x04, RS2, RS1, 1, RD);
    case f::OP_SGNJX: return opfp(0x04, RS2, RS1, 2, RD);
    case f::OP_MIN: return opfp(0x05, RS2, RS1, 0, RD);
    case f::OP_MAX: return opfp(0x05, RS2, RS1, 1, RD);
    case f::OP_EQ: return opfp(0x14, RS2, RS1, 2, RD);
    case f::OP_LT: return opfp(0x14, RS2, RS1, 1, RD);
    case f::OP_LE: return opfp(0x14, RS2, RS1, 0, RD);
    case f::OP_CLASS: return opfp(0x1C, 0, RS1, 1, RD);
    case f::OP_CVT_W_S: return opfp(0x18, 0, RS1, rm, RD);
    case f::OP_CVT_WU_S: return opfp(0x18, 1, RS1, rm, RD);
    case f::OP_CVT_S_W: return opfp(0x1A, 0, RS1, rm, RD);
    case f::OP_CVT_S_WU: return opfp(0x1A, 1, RS1, rm, RD);
    default: return 0;
  }
}

inline od_ref::Config fpu_cfg() {
  od_ref::Config c = npu_cfg();
  c.has_fpu = true;
  return c;
}

// Executes one F instruction at address 0 (followed by a jump back to 0), with fflags cleared
// before it and, for rm = DYN, frm set to frm_value.
struct FpRig {
  Rig t;
  FpRig() : t(fpu_cfg()) { t.put32(4, rv::jal(0, -4)); }

  struct Out {
    od_ref::Retire r;
    uint32_t value;   // destination register after the instruction
    uint32_t fflags;  // fflags after the instruction
  };

  Out run_insn(uint32_t insn, Op op, uint32_t a, uint32_t b, uint32_t c) {
    t.put32(0, insn);
    if (int_src(op)) t.m.set_gpr(RS1, a);
    else t.m.set_fpr(RS1, a);
    t.m.set_fpr(RS2, b);
    t.m.set_fpr(RS3, c);
    t.m.set_fpr(RD, 0xDEADBEEFu);
    t.m.set_gpr(RD, 0xDEADBEEFu);
    t.m.set_csr(CSR_FFLAGS, 0);
    Out o;
    o.r = t.step();
    o.value = int_dest(op) ? t.m.gpr(RD) : t.m.fpr(RD);
    o.fflags = t.m.csr(CSR_FFLAGS);
    if (!o.r.trap) t.step();  // the jump back; a trap already returned to mtvec = 0
    return o;
  }

  Out run(Op op, uint32_t a, uint32_t b, uint32_t c, unsigned rm, unsigned frm_value = 0) {
    t.m.set_csr(CSR_FRM, frm_value);
    return run_insn(enc(op, rm), op, a, b, c);
  }
};

}  // namespace fpt
}  // namespace odt

#endif  // OD_REF_TEST_FP_H
