// Reference model of the integer execute operations, written from doc/isa.rst (SIMD ALU
// operations, compares, RV32I ALU and RV32M). Plain integer arithmetic on wide types: lanes are
// extracted, computed exactly and clamped or truncated as the formulas say. It knows nothing of
// the RTL structure.
#ifndef EXEC_REF_H
#define EXEC_REF_H

#include <cstdint>

namespace exec_ref {

// Operation list of the unit test; the index is the harness code (od_exec_tb.sv maps it by name).
enum AluOp : int {
  ADD, SUB, SLL, SLT, SLTU, XOR, SRL, SRA, OR, AND, PASSB,
  ADD16, SUB16, ADDS16, SUBS16, ADD8, SUB8, ADDS8, SUBS8,
  MIN16, MAX16, MIN8, MAX8,
  PKLL16, PKHH16, SRAR16, SRAR,
  BFEXT, BFEXTU, BFINS,
  ABS16, ABS8, ABS, CLS, CLS16,
  UNPKL8, UNPKH8, UNPKL8U, UNPKH8U, SWAP16,
  SLL16, SRA16,
  CLIP, CLIPU, QNT8, QNT16,
  CMPEQ, CMPNE, CMPLT, CMPGE, CMPLTU, CMPGEU,
  NUM_ALU_OPS
};

const char *alu_op_name(int op);

struct AluResult {
  uint32_t value;  // rd
  bool cmp;        // compare result (compares only)
  bool sat;        // V flag
};

AluResult alu(int op, uint32_t a, uint32_t b);

enum MulOp : int { MUL = 0, MULH = 1, MULHSU = 2, MULHU = 3 };
uint32_t mul(int op, uint32_t a, uint32_t b);

enum DivOp : int { DIV = 0, DIVU = 1, REM = 2, REMU = 3 };
uint32_t div(int op, uint32_t a, uint32_t b);

}  // namespace exec_ref

#endif
