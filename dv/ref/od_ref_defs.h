// Internal definitions of the reference model: field extraction, encodings and CSR numbers.
// The values repeat those of rtl/pkg/od_isa_pkg.sv; doc/isa.rst is normative.
#ifndef OD_REF_DEFS_H
#define OD_REF_DEFS_H

#include <cstdint>

namespace od_ref {

// Bits [hi:lo] of x.
constexpr uint32_t bits(uint32_t x, unsigned hi, unsigned lo) {
  return (x >> lo) & ((hi - lo == 31) ? 0xFFFFFFFFu : ((1u << (hi - lo + 1)) - 1u));
}
constexpr uint32_t bit(uint32_t x, unsigned b) { return (x >> b) & 1u; }
// Sign-extends the low n bits of x.
constexpr int32_t sext(uint32_t x, unsigned n) {
  return static_cast<int32_t>(x << (32 - n)) >> (32 - n);
}
constexpr int64_t sext64(uint64_t x, unsigned n) {
  return static_cast<int64_t>(x << (64 - n)) >> (64 - n);
}

constexpr unsigned f_rd(uint32_t i) { return bits(i, 11, 7); }
constexpr unsigned f_rs1(uint32_t i) { return bits(i, 19, 15); }
constexpr unsigned f_rs2(uint32_t i) { return bits(i, 24, 20); }
constexpr unsigned f_funct3(uint32_t i) { return bits(i, 14, 12); }
constexpr unsigned f_funct2(uint32_t i) { return bits(i, 26, 25); }
constexpr unsigned f_funct7(uint32_t i) { return bits(i, 31, 25); }
constexpr unsigned f_pred(uint32_t i) { return bits(i, 31, 27); }

// Major opcodes
enum : uint32_t {
  OPC_LOAD = 0x03,
  OPC_LOAD_FP = 0x07,
  OPC_CUSTOM0 = 0x0B,
  OPC_MISC_MEM = 0x0F,
  OPC_OP_IMM = 0x13,
  OPC_AUIPC = 0x17,
  OPC_STORE = 0x23,
  OPC_STORE_FP = 0x27,
  OPC_CUSTOM1 = 0x2B,
  OPC_OP = 0x33,
  OPC_LUI = 0x37,
  OPC_MADD = 0x43,
  OPC_MSUB = 0x47,
  OPC_NMSUB = 0x4B,
  OPC_NMADD = 0x4F,
  OPC_OP_FP = 0x53,
  OPC_CUSTOM2 = 0x5B,
  OPC_BRANCH = 0x63,
  OPC_JALR = 0x67,
  OPC_JAL = 0x6F,
  OPC_SYSTEM = 0x73,
  OPC_CUSTOM3 = 0x7B
};

// Exception codes
enum : uint8_t {
  EXC_INSTR_ACCESS = 1,
  EXC_ILLEGAL = 2,
  EXC_BREAKPOINT = 3,
  EXC_LOAD_MISALIGNED = 4,
  EXC_LOAD_ACCESS = 5,
  EXC_STORE_MISALIGNED = 6,
  EXC_STORE_ACCESS = 7,
  EXC_ECALL_U = 8,
  EXC_ECALL_M = 11,
  EXC_SS_OVERFLOW = 24,   // shadow-stack overflow (interrupt entry refused, stack full)
  EXC_SS_UNDERFLOW = 25   // shadow-stack underflow (MRET with only spilled entries)
};

// CSR numbers
enum : uint16_t {
  CSR_FFLAGS = 0x001,
  CSR_FRM = 0x002,
  CSR_FCSR = 0x003,
  CSR_ODCFG = 0x7C0,
  CSR_ODLEVEL = 0x7C1,
  CSR_ODTHRESH = 0x7C2,
  CSR_ODSSCTL = 0x7C3,
  CSR_ODVTAB = 0x7C4,
  CSR_ODSSIDX = 0x7C5,
  CSR_ODSSDATA = 0x7C6,
  CSR_ODICCTL = 0x7C8,   // instruction cache (doc/icache.rst, Register and CSR map)
  CSR_ODICINVA = 0x7C9,
  CSR_ODICINVL = 0x7CA,
  CSR_ODICPF = 0x7CB,
  CSR_ODICNCB = 0x7CC,
  CSR_ODICNCM = 0x7CD,
  CSR_MSTATUS = 0x300,
  CSR_MISA = 0x301,
  CSR_MIE = 0x304,
  CSR_MTVEC = 0x305,
  CSR_MCOUNTEREN = 0x306,
  CSR_MSTATUSH = 0x310,
  CSR_MCOUNTINHIBIT = 0x320,
  CSR_MHPMEVENT3 = 0x323,
  CSR_MHPMEVENT31 = 0x33F,
  CSR_MSCRATCH = 0x340,
  CSR_MEPC = 0x341,
  CSR_MCAUSE = 0x342,
  CSR_MTVAL = 0x343,
  CSR_MIP = 0x344,
  CSR_ODFLAGS = 0x800,
  CSR_ODGPRSAT = 0x801,
  CSR_LP0START = 0x802,
  CSR_LP1COUNT = 0x807,
  CSR_ODARMODE = 0x808,
  CSR_ODLBCTL = 0x809,
  CSR_AR_A0 = 0x810,
  CSR_AR_M0 = 0x818,
  CSR_AR_B0 = 0x820,
  CSR_AR_L0 = 0x828,
  CSR_ACC0L = 0x830,
  CSR_ACC3H = 0x837,
  CSR_MCYCLE = 0xB00,
  CSR_MINSTRET = 0xB02,
  CSR_MHPMCOUNTER3 = 0xB03,
  CSR_MHPMCOUNTER31 = 0xB1F,
  CSR_MCYCLEH = 0xB80,
  CSR_MINSTRETH = 0xB82,
  CSR_MHPMCOUNTER3H = 0xB83,
  CSR_MHPMCOUNTER31H = 0xB9F,
  CSR_CYCLE = 0xC00,
  CSR_TIME = 0xC01,
  CSR_INSTRET = 0xC02,
  CSR_HPMCOUNTER31 = 0xC1F,
  CSR_CYCLEH = 0xC80,
  CSR_TIMEH = 0xC81,
  CSR_HPMCOUNTER31H = 0xC9F,
  CSR_MVENDORID = 0xF11,
  CSR_MARCHID = 0xF12,
  CSR_MIMPID = 0xF13,
  CSR_MHARTID = 0xF14,
  CSR_MCONFIGPTR = 0xF15
};

// mstatus fields implemented
enum : uint32_t {
  MSTATUS_MIE = 1u << 3,
  MSTATUS_MPIE = 1u << 7,
  MSTATUS_MPP_SHIFT = 11,
  MSTATUS_MPP = 3u << 11,
  MSTATUS_FS_SHIFT = 13,
  MSTATUS_SD = 1u << 31
};

constexpr uint32_t MIE_MASK = 0x888u;          // MSIE, MTIE, MEIE
constexpr uint32_t MIE_MSIE = 1u << 3;         // software class
constexpr uint32_t MIE_MTIE = 1u << 7;         // timer class
constexpr uint32_t MIE_MEIE = 1u << 11;        // external class (bus error included)
constexpr uint32_t MCAUSE_MASK = 0x8000007Fu;  // interrupt bit and a 7-bit code
constexpr uint32_t MCAUSE_INTR = 0x80000000u;
constexpr unsigned IRQ_CAUSE_BASE = 16;        // interrupt code = 16 + source ID
constexpr unsigned IRQ_NUM_INT = 5;  // bus error N, timer N+1, software N+2, ECC N+3 and N+4

// odssctl fields
constexpr unsigned SSCTL_COUNT = 0;    // [3:0]
constexpr unsigned SSCTL_DEPTH = 4;    // [7:4]
constexpr unsigned SSCTL_SPILLED = 8;  // [15:8]
constexpr unsigned SSCTL_EXC = 16;
constexpr unsigned SSCTL_SPILL = 24;
constexpr unsigned SSCTL_FILL = 25;

// Shadow-stack entry words and the fields of the status word
enum : unsigned {
  SSW_RET_PC = 0,
  SSW_MEPC = 1,
  SSW_MCAUSE = 2,
  SSW_STATUS = 3,
  SSW_LP0START = 4,  // lp0start, lp0end, lp0count, lp1start, lp1end, lp1count
  SSW_GPR_V = 10,
  SSW_GPR_Z = 11,
  SSW_GPR_S = 12,
  SSW_ACC0L = 13     // acc i bits [31:0] at 13 + 2i, bits [39:32] at 14 + 2i
};
constexpr unsigned SSS_ID = 0;       // [6:0]
constexpr unsigned SSS_LEVEL = 8;    // [11:8]
constexpr unsigned SSS_PRIV = 12;    // [13:12]
constexpr unsigned SSS_MPIE = 14;
constexpr unsigned SSS_MPP = 15;     // [16:15]
constexpr unsigned SSS_EXC = 17;
constexpr unsigned SSS_LOCK = 18;
constexpr unsigned SSS_ACCV = 20;    // [23:20]
constexpr unsigned SSS_SFLAGS = 24;  // [31:24]

// Core-local register map (doc/irq.rst, Register map): offsets in the region
enum : uint32_t {
  PER_CTRL = 0x0000,      // + 4 * ID
  PER_MINT = 0x0400,      // + 4 * ID
  PER_PEND = 0x0800,      // + 4 * w
  PER_PCLR = 0x0880,      // + 4 * w
  PER_INSERV = 0x0900,    // + 4 * w
  PER_INFO = 0x0C00,
  PER_CAND = 0x0C04,
  PER_BERRST = 0x1000,
  PER_BERRADDR = 0x1004,
  PER_MSIP = 0x2000,
  PER_MTIMECMP_LO = 0x2008,
  PER_MTIMECMP_HI = 0x200C,
  PER_MTIME_LO = 0x2010,
  PER_MTIME_HI = 0x2014,
  PER_TCMSTARVE = 0x3000,
  PER_ECCCTRL = 0x3100,
  PER_ECCSTAT = 0x3104,
  PER_ECCINIT = 0x3108,
  PER_ECCCNT = 0x3110,  // + 4 * t, t = 0..2
  PER_ECCREC = 0x3120,
  PER_ECCRECOFF = 0x3124,
  PER_ECCINJ = 0x3130,
  PER_ECCINJLO = 0x3134,
  PER_ECCINJHI = 0x3138,
  // Instruction cache (doc/icache.rst, Register and CSR map)
  PER_ICINFO = 0x3200,
  PER_ICPERRCNT = 0x3204,
  PER_ICPREC = 0x3208,
  PER_ICPRECADDR = 0x320C,
  PER_ICINJ = 0x3210,
  // Trace encoder (doc/trace.rst, Registers): TRCTRL .. TRRDATA, and the trace RAM window
  PER_TRACE = 0x3300,
  PER_TRACE_LAST = 0x332C,
  PER_TRRAMSZ = 0x3324,
  PER_TRWIN = 0x8000,
  PER_TRWIN_END = 0xA000
};
constexpr uint32_t COUNTER_MASK = 0x3FDu;      // CY, IR, HPM3..9 (mcounteren, mcountinhibit)
constexpr uint32_t COUNTER_MASK_IC = 0x3FFDu;  // ... and HPM10..13 with the instruction cache
constexpr unsigned NUM_HPM = 7;                // mhpmcounter3..9 implemented
constexpr unsigned NUM_HPM_IC = 11;            // mhpmcounter3..13 with the instruction cache

// odicctl fields (doc/icache.rst): EN [0], PFEN [1], PCHK [2], ALLOC [5:4], LOCK [9:8] written
// by software; PFBUSY [16] and FILLBUSY [17] read-only and set by the hardware
constexpr uint32_t ICCTL_RESET = 0x34u;
constexpr uint32_t ICCTL_WMASK = 0x337u;
constexpr uint32_t ICCTL_BUSY = 0x30000u;
constexpr uint32_t ICNCB_MASK = 0xFFFFFFE1u;  // [31:5] base, [0] window enable
constexpr uint32_t ICNCM_MASK = 0xFFFFFFE0u;  // [31:5] mask
constexpr uint32_t IC_WAYS = 2;
constexpr uint32_t IC_LINE_LOG2 = 5;          // 32-byte lines

constexpr int64_t ACC_MAX = (1ll << 39) - 1;
constexpr int64_t ACC_MIN = -(1ll << 39);

}  // namespace od_ref

#endif  // OD_REF_DEFS_H
