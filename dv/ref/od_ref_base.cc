// RV32IM execution: OP, OP-IMM, loads, stores, branches, MISC-MEM and the non-CSR SYSTEM
// instructions (ECALL, EBREAK, MRET, WFI). Every encoding outside RV32IM/Zifencei is illegal.
#include "od_ref.h"
#include "od_ref_defs.h"

namespace od_ref {

void Model::exec_op_imm(uint32_t in) {
  const unsigned f3 = f_funct3(in);
  const uint32_t a = x_[f_rs1(in)];
  const uint32_t imm = static_cast<uint32_t>(sext(bits(in, 31, 20), 12));
  const unsigned sh = bits(in, 24, 20);
  const unsigned f7 = f_funct7(in);
  uint32_t v;
  switch (f3) {
    case 0: v = a + imm; break;
    case 2: v = (static_cast<int32_t>(a) < static_cast<int32_t>(imm)) ? 1u : 0u; break;
    case 3: v = (a < imm) ? 1u : 0u; break;
    case 4: v = a ^ imm; break;
    case 6: v = a | imm; break;
    case 7: v = a & imm; break;
    case 1:
      if (f7 != 0) {
        illegal();
        return;
      }
      v = a << sh;
      break;
    default:  // 5
      if (f7 == 0) {
        v = a >> sh;
      } else if (f7 == 0x20) {
        v = static_cast<uint32_t>(static_cast<int32_t>(a) >> sh);
      } else {
        illegal();
        return;
      }
      break;
  }
  wr_gpr(f_rd(in), v, false);
}

namespace {

uint32_t mulh_ss(uint32_t a, uint32_t b) {
  int64_t p = static_cast<int64_t>(static_cast<int32_t>(a)) * static_cast<int32_t>(b);
  return static_cast<uint32_t>(static_cast<uint64_t>(p) >> 32);
}
uint32_t mulh_su(uint32_t a, uint32_t b) {
  int64_t p = static_cast<int64_t>(static_cast<int32_t>(a)) * static_cast<int64_t>(b);
  return static_cast<uint32_t>(static_cast<uint64_t>(p) >> 32);
}
uint32_t mulh_uu(uint32_t a, uint32_t b) {
  uint64_t p = static_cast<uint64_t>(a) * b;
  return static_cast<uint32_t>(p >> 32);
}

}  // namespace

void Model::exec_op(uint32_t in) {
  const unsigned f3 = f_funct3(in);
  const unsigned f7 = f_funct7(in);
  const uint32_t a = x_[f_rs1(in)];
  const uint32_t b = x_[f_rs2(in)];
  const int32_t sa = static_cast<int32_t>(a);
  const int32_t sb = static_cast<int32_t>(b);
  uint32_t v;
  if (f7 == 0x01) {
    switch (f3) {
      case 0: v = a * b; break;
      case 1: v = mulh_ss(a, b); break;
      case 2: v = mulh_su(a, b); break;
      case 3: v = mulh_uu(a, b); break;
      case 4:  // DIV
        if (b == 0) v = 0xFFFFFFFFu;
        else if (a == 0x80000000u && b == 0xFFFFFFFFu) v = a;
        else v = static_cast<uint32_t>(sa / sb);
        break;
      case 5: v = (b == 0) ? 0xFFFFFFFFu : a / b; break;
      case 6:  // REM
        if (b == 0) v = a;
        else if (a == 0x80000000u && b == 0xFFFFFFFFu) v = 0;
        else v = static_cast<uint32_t>(sa % sb);
        break;
      default: v = (b == 0) ? a : a % b; break;
    }
  } else if (f7 == 0x00) {
    switch (f3) {
      case 0: v = a + b; break;
      case 1: v = a << (b & 31u); break;
      case 2: v = (sa < sb) ? 1u : 0u; break;
      case 3: v = (a < b) ? 1u : 0u; break;
      case 4: v = a ^ b; break;
      case 5: v = a >> (b & 31u); break;
      case 6: v = a | b; break;
      default: v = a & b; break;
    }
  } else if (f7 == 0x20 && (f3 == 0 || f3 == 5)) {
    v = (f3 == 0) ? a - b : static_cast<uint32_t>(sa >> (b & 31u));
  } else {
    illegal();
    return;
  }
  wr_gpr(f_rd(in), v, false);
}

void Model::exec_load(uint32_t in) {
  const unsigned f3 = f_funct3(in);
  unsigned bytes;
  switch (f3) {
    case 0: case 4: bytes = 1; break;
    case 1: case 5: bytes = 2; break;
    case 2: bytes = 4; break;
    default:
      illegal();
      return;
  }
  const uint32_t addr = x_[f_rs1(in)] + static_cast<uint32_t>(sext(bits(in, 31, 20), 12));
  // LW (and C.LW, C.LWSP): a 32-bit load, its upper halfword at addr + 2
  int fault = (bytes == 4) ? ld32_fault(addr, addr + 2) : data_fault(addr, bytes, false);
  if (fault >= 0) {
    raise(static_cast<uint8_t>(fault), addr);
    return;
  }
  uint32_t v = (bytes == 4) ? ld32(addr, addr + 2) : load(addr, bytes);
  if (f3 == 0) v = static_cast<uint32_t>(sext(v, 8));
  if (f3 == 1) v = static_cast<uint32_t>(sext(v, 16));
  rec_mem(0, MEMK_LOAD, addr, bytes, 0, v);
  wr_gpr(f_rd(in), v, false);
}

void Model::exec_store(uint32_t in) {
  const unsigned f3 = f_funct3(in);
  if (f3 > 2) {
    illegal();
    return;
  }
  const unsigned bytes = 1u << f3;
  const uint32_t off = (bits(in, 31, 25) << 5) | bits(in, 11, 7);
  const uint32_t addr = x_[f_rs1(in)] + static_cast<uint32_t>(sext(off, 12));
  int fault = data_fault(addr, bytes, true);
  if (fault >= 0) {
    raise(static_cast<uint8_t>(fault), addr);
    return;
  }
  uint32_t d = x_[f_rs2(in)];
  if (bytes < 4) d &= (1u << (8 * bytes)) - 1u;
  store_mem(addr, bytes, d);
  store_periph(addr, d);
  rec_mem(0, MEMK_STORE, addr, bytes, d, 0);
}

void Model::exec_branch(uint32_t in) {
  const unsigned f3 = f_funct3(in);
  const uint32_t a = x_[f_rs1(in)];
  const uint32_t b = x_[f_rs2(in)];
  bool t;
  switch (f3) {
    case 0: t = a == b; break;
    case 1: t = a != b; break;
    case 4: t = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
    case 5: t = static_cast<int32_t>(a) >= static_cast<int32_t>(b); break;
    case 6: t = a < b; break;
    case 7: t = a >= b; break;
    default:
      illegal();
      return;
  }
  if (t) {
    uint32_t off = (bit(in, 31) << 12) | (bit(in, 7) << 11) | (bits(in, 30, 25) << 5) |
                   (bits(in, 11, 8) << 1);
    jump(r_.pc + static_cast<uint32_t>(sext(off, 13)));
  }
}

// FENCE (any fm/pred/succ, rs1 and rd ignored as the base ISA requires) and FENCE.I
// (imm, rs1, rd ignored). Neither has an architectural effect in the model: memory is always
// coherent with fetch here.
void Model::exec_misc_mem(uint32_t in) {
  const unsigned f3 = f_funct3(in);
  if (f3 != 0 && f3 != 1) illegal();
}

void Model::exec_system(uint32_t in) {
  if (f_funct3(in) != 0) {
    if (f_funct3(in) == 4) {
      illegal();
      return;
    }
    exec_csr(in);
    return;
  }
  switch (in) {
    case 0x00000073u:  // ECALL
      raise(priv_ == PRIV_M ? EXC_ECALL_M : EXC_ECALL_U, 0);
      return;
    case 0x00100073u:  // EBREAK (mtval = address of the breakpoint)
      raise(EXC_BREAKPOINT, r_.pc);
      return;
    case 0x30200073u:  // MRET: exception return, interrupt return or tail chain, underflow
      if (priv_ != PRIV_M) {
        illegal();
        return;
      }
      exec_mret();
      return;
    case 0x10500073u:  // WFI: retires as a no-op (TW reads 0); the model has no time
      return;
    default:
      illegal();
      return;
  }
}

}  // namespace od_ref
