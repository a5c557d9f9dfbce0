// RVC expansion for RV32C: each 16-bit form is rewritten into the 32-bit instruction it stands
// for, which then executes through the 32-bit path (link and fall-through use length 2).
// Reserved encodings, RV64/D-only forms and, without the FPU, the F forms expand to 0, which
// the caller turns into illegal instruction with mtval = the 16 instruction bits.
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

namespace {

constexpr uint32_t enc_i(uint32_t imm, unsigned rs1, unsigned f3, unsigned rd, uint32_t opc) {
  return ((imm & 0xFFFu) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}
constexpr uint32_t enc_r(unsigned f7, unsigned rs2, unsigned rs1, unsigned f3, unsigned rd,
                         uint32_t opc) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}
constexpr uint32_t enc_s(uint32_t imm, unsigned rs2, unsigned rs1, unsigned f3, uint32_t opc) {
  return (bits(imm, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         (bits(imm, 4, 0) << 7) | opc;
}
constexpr uint32_t enc_b(uint32_t imm, unsigned rs2, unsigned rs1, unsigned f3) {
  return (bit(imm, 12) << 31) | (bits(imm, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) |
         (f3 << 12) | (bits(imm, 4, 1) << 8) | (bit(imm, 11) << 7) | OPC_BRANCH;
}
constexpr uint32_t enc_j(uint32_t imm, unsigned rd) {
  return (bit(imm, 20) << 31) | (bits(imm, 10, 1) << 21) | (bit(imm, 11) << 20) |
         (bits(imm, 19, 12) << 12) | (rd << 7) | OPC_JAL;
}
constexpr unsigned creg(uint32_t x) { return 8u + x; }

// CJ-format offset: [12|11|10:9|8|7|6|5:3|2] = offset[11|4|9:8|10|6|7|3:1|5]
uint32_t cj_offset(uint32_t c) {
  uint32_t o = (bit(c, 12) << 11) | (bit(c, 11) << 4) | (bits(c, 10, 9) << 8) |
               (bit(c, 8) << 10) | (bit(c, 7) << 6) | (bit(c, 6) << 7) |
               (bits(c, 5, 3) << 1) | (bit(c, 2) << 5);
  return static_cast<uint32_t>(sext(o, 12));
}

// CB-format branch offset: [12|11:10|6:5|4:3|2] = offset[8|4:3|7:6|2:1|5]
uint32_t cb_offset(uint32_t c) {
  uint32_t o = (bit(c, 12) << 8) | (bits(c, 11, 10) << 3) | (bits(c, 6, 5) << 6) |
               (bits(c, 4, 3) << 1) | (bit(c, 2) << 5);
  return static_cast<uint32_t>(sext(o, 9));
}

uint32_t ci_imm6(uint32_t c) { return static_cast<uint32_t>(sext((bit(c, 12) << 5) |
                                                                bits(c, 6, 2), 6)); }

}  // namespace

uint32_t Model::expand_rvc(uint32_t c) const {
  const unsigned op = bits(c, 1, 0);
  const unsigned f3 = bits(c, 15, 13);
  const unsigned rd = bits(c, 11, 7);
  const unsigned rs2 = bits(c, 6, 2);
  const unsigned rdp = creg(bits(c, 4, 2));
  const unsigned rs1p = creg(bits(c, 9, 7));
  if (op == 0) {
    // C.LW/C.SW/C.FLW/C.FSW offset: [12:10] = uimm[5:3], [6] = uimm[2], [5] = uimm[6]
    const uint32_t uimm_w = (bits(c, 12, 10) << 3) | (bit(c, 6) << 2) | (bit(c, 5) << 6);
    switch (f3) {
      case 0: {  // C.ADDI4SPN: [12:11] nzuimm[5:4], [10:7] [9:6], [6] [2], [5] [3]
        uint32_t nz = (bits(c, 12, 11) << 4) | (bits(c, 10, 7) << 6) | (bit(c, 6) << 2) |
                      (bit(c, 5) << 3);
        if (nz == 0) return 0;  // includes the all-zero instruction
        return enc_i(nz, 2, 0, rdp, OPC_OP_IMM);
      }
      case 2:  // C.LW
        return enc_i(uimm_w, rs1p, 2, rdp, OPC_LOAD);
      case 3:  // C.FLW
        if (!cfg_.has_fpu) return 0;
        return enc_i(uimm_w, rs1p, 2, rdp, OPC_LOAD_FP);
      case 6:  // C.SW
        return enc_s(uimm_w, rdp, rs1p, 2, OPC_STORE);
      case 7:  // C.FSW
        if (!cfg_.has_fpu) return 0;
        return enc_s(uimm_w, rdp, rs1p, 2, OPC_STORE_FP);
      default:  // C.FLD, C.FSD (no D), reserved
        return 0;
    }
  }
  if (op == 1) {
    switch (f3) {
      case 0:  // C.ADDI (C.NOP, HINTs included)
        return enc_i(ci_imm6(c), rd, 0, rd, OPC_OP_IMM);
      case 1:  // C.JAL
        return enc_j(cj_offset(c), 1);
      case 2:  // C.LI
        return enc_i(ci_imm6(c), 0, 0, rd, OPC_OP_IMM);
      case 3: {
        if (rd == 2) {  // C.ADDI16SP: [12] nzimm[9], [6] [4], [5] [6], [4:3] [8:7], [2] [5]
          uint32_t o = (bit(c, 12) << 9) | (bit(c, 6) << 4) | (bit(c, 5) << 6) |
                       (bits(c, 4, 3) << 7) | (bit(c, 2) << 5);
          if (o == 0) return 0;
          return enc_i(static_cast<uint32_t>(sext(o, 10)), 2, 0, 2, OPC_OP_IMM);
        }
        // C.LUI: [12] nzimm[17], [6:2] nzimm[16:12]
        uint32_t o = (bit(c, 12) << 5) | bits(c, 6, 2);
        if (o == 0) return 0;
        uint32_t imm = static_cast<uint32_t>(sext(o, 6)) << 12;
        return (imm & 0xFFFFF000u) | (rd << 7) | OPC_LUI;
      }
      case 4: {
        const unsigned sub = bits(c, 11, 10);
        if (sub == 0 || sub == 1) {  // C.SRLI, C.SRAI; shamt[5] = 1 is reserved on RV32
          if (bit(c, 12)) return 0;
          uint32_t f7 = (sub == 1) ? 0x20u : 0u;
          return enc_r(f7, rs2, rs1p, 5, rs1p, OPC_OP_IMM);
        }
        if (sub == 2) return enc_i(ci_imm6(c), rs1p, 7, rs1p, OPC_OP_IMM);  // C.ANDI
        if (bit(c, 12)) return 0;  // C.SUBW, C.ADDW (RV64) and reserved
        switch (bits(c, 6, 5)) {
          case 0: return enc_r(0x20, rdp, rs1p, 0, rs1p, OPC_OP);  // C.SUB
          case 1: return enc_r(0, rdp, rs1p, 4, rs1p, OPC_OP);     // C.XOR
          case 2: return enc_r(0, rdp, rs1p, 6, rs1p, OPC_OP);     // C.OR
          default: return enc_r(0, rdp, rs1p, 7, rs1p, OPC_OP);    // C.AND
        }
      }
      case 5:  // C.J
        return enc_j(cj_offset(c), 0);
      case 6:  // C.BEQZ
        return enc_b(cb_offset(c), 0, rs1p, 0);
      default:  // C.BNEZ
        return enc_b(cb_offset(c), 0, rs1p, 1);
    }
  }
  if (op == 2) {
    // C.LWSP/C.FLWSP offset: [12] uimm[5], [6:4] [4:2], [3:2] [7:6]
    const uint32_t uimm_lsp = (bit(c, 12) << 5) | (bits(c, 6, 4) << 2) | (bits(c, 3, 2) << 6);
    // C.SWSP/C.FSWSP offset: [12:9] uimm[5:2], [8:7] [7:6]
    const uint32_t uimm_ssp = (bits(c, 12, 9) << 2) | (bits(c, 8, 7) << 6);
    switch (f3) {
      case 0:  // C.SLLI; shamt[5] = 1 is reserved on RV32
        if (bit(c, 12)) return 0;
        return enc_r(0, rs2, rd, 1, rd, OPC_OP_IMM);
      case 2:  // C.LWSP; rd = x0 reserved
        if (rd == 0) return 0;
        return enc_i(uimm_lsp, 2, 2, rd, OPC_LOAD);
      case 3:  // C.FLWSP
        if (!cfg_.has_fpu) return 0;
        return enc_i(uimm_lsp, 2, 2, rd, OPC_LOAD_FP);
      case 4:
        if (!bit(c, 12)) {
          if (rs2 == 0) {  // C.JR; rs1 = x0 reserved
            if (rd == 0) return 0;
            return enc_i(0, rd, 0, 0, OPC_JALR);
          }
          return enc_r(0, rs2, 0, 0, rd, OPC_OP);  // C.MV
        }
        if (rs2 == 0) {
          if (rd == 0) return 0x00100073u;          // C.EBREAK
          return enc_i(0, rd, 0, 1, OPC_JALR);      // C.JALR
        }
        return enc_r(0, rs2, rd, 0, rd, OPC_OP);   // C.ADD
      case 6:  // C.SWSP
        return enc_s(uimm_ssp, rs2, 2, 2, OPC_STORE);
      case 7:  // C.FSWSP
        if (!cfg_.has_fpu) return 0;
        return enc_s(uimm_ssp, rs2, 2, 2, OPC_STORE_FP);
      default:  // C.FLDSP, C.FSDSP (no D)
        return 0;
    }
  }
  return 0;  // op == 3 is a 32-bit instruction, never passed here
}

}  // namespace od_ref
