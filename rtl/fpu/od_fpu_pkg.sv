// od_fpu_pkg: types, latencies and helpers of the floating-point unit (doc/fpu.rst).
// Function: the E1 request struct od_fpu_req_t that od_core presents to od_fpu, the operation and
// rounding-mode encodings, the fixed latencies the scoreboard uses, the records passed between
// the FPU stages, the request builder fpu_req_from_instr() and the decode helpers. No logic.
// Number format: IEEE 754 binary32. Internal exponents are biased and signed (FPU_EXP_W bits).
package od_fpu_pkg;

  import od_pkg::*;

  // The constants are shared by the FPU modules, od_core and the assertions; no single module
  // uses every one of them.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------------------------
  // Latencies (issue distance: a consumer may enter E1 this many cycles after the producer did)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FPU_LAT_FPR = 4;  // FPR results: E1, E2, W, FW; FPR write end of FW
  localparam int unsigned FPU_LAT_GPR = 2;  // GPR results: end of E2, forwarded from W
  localparam int unsigned FPU_DS_CYCLES = 30;  // FDIV/FSQRT E1 occupancy, operand independent
  localparam int unsigned FPU_DS_ITERS = 27;  // result bits of the recurrence (2^0 .. 2^-26)

  // ---------------------------------------------------------------------------------------------
  // Widths and constants of binary32 and of the internal window
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FP_EXP_W = 8;
  localparam int unsigned FP_FRAC_W = 23;
  localparam int unsigned FP_MANT_W = FP_FRAC_W + 1;  // significand with the hidden bit
  localparam int unsigned FPU_EXP_W = 10;  // signed internal exponent
  localparam int unsigned FPU_WIN_W = 76;  // normalization window [75:0]
  localparam int unsigned FPU_LIM_W = 7;  // saturated left-shift limit
  localparam int unsigned FPU_PROD_W = 2 * FP_MANT_W;  // 48-bit product
  localparam int unsigned FPU_FLAGS_W = 5;

  localparam word_t FP_CANON_NAN = 32'h7FC0_0000;
  localparam logic [FP_EXP_W-1:0] FP_EXP_MAX = 8'hFF;

  typedef logic [FPU_EXP_W-1:0] fpu_exp_t;
  typedef logic [FPU_WIN_W-1:0] fpu_win_t;
  typedef logic [FPU_LIM_W-1:0] fpu_lim_t;
  typedef logic [FP_MANT_W-1:0] fpu_mant_t;

  // Exception flags in fflags order: {NV, DZ, OF, UF, NX}
  typedef struct packed {
    logic nv;  // invalid operation
    logic dz;  // divide by zero
    logic of;  // overflow
    logic uf;  // underflow
    logic nx;  // inexact
  } od_fpu_flags_t;

  // ---------------------------------------------------------------------------------------------
  // Operation and rounding-mode encodings
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    FOP_ADD       = 5'h00,
    FOP_SUB       = 5'h01,
    FOP_MUL       = 5'h02,
    FOP_MADD      = 5'h03,
    FOP_MSUB      = 5'h04,
    FOP_NMSUB     = 5'h05,
    FOP_NMADD     = 5'h06,
    FOP_DIV       = 5'h07,
    FOP_SQRT      = 5'h08,
    FOP_SGNJ      = 5'h09,
    FOP_SGNJN     = 5'h0A,
    FOP_SGNJX     = 5'h0B,
    FOP_MIN       = 5'h0C,
    FOP_MAX       = 5'h0D,
    FOP_EQ        = 5'h0E,
    FOP_LT        = 5'h0F,
    FOP_LE        = 5'h10,
    FOP_CLASS     = 5'h11,
    FOP_CVT_W_S   = 5'h12,
    FOP_CVT_WU_S  = 5'h13,
    FOP_CVT_S_W   = 5'h14,
    FOP_CVT_S_WU  = 5'h15,
    FOP_MV_X_W    = 5'h16,
    FOP_MV_W_X    = 5'h17,
    FOP_BFDOT     = 5'h18,  // fd = fd + a.hi * b.hi + a.lo * b.lo (a, b GPRs of packed BF16)
    FOP_BFCVT_BS  = 5'h19,  // BFCVT.BF16.S: rd = {bf16(b), bf16(a)}
    FOP_BFCVT_SBL = 5'h1A,  // BFCVT.S.BF16 of x[rs1][15:0]
    FOP_BFCVT_SBH = 5'h1B   // BFCVT.S.BF16 of x[rs1][31:16]
  } od_fpu_op_e;

  localparam od_fpu_op_e FOP_LAST = FOP_BFCVT_SBH;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [2:0] {
    RM_RNE = 3'b000,  // to nearest, ties to even
    RM_RTZ = 3'b001,  // toward zero
    RM_RDN = 3'b010,  // toward minus infinity
    RM_RUP = 3'b011,  // toward plus infinity
    RM_RMM = 3'b100,  // to nearest, ties away from zero
    RM_DYN = 3'b111   // instruction field only: use frm
  } od_fpu_rm_e;

  // ---------------------------------------------------------------------------------------------
  // E1 request (od_core to od_fpu), presented while the instruction is in E1
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;  // slot 1 in E1 holds an FP instruction (not masked with the kills)
    od_fpu_op_e op;     // operation
    od_fpu_rm_e rm;     // resolved rounding mode (RNE .. RMM)
    reg_idx_t   rd;     // destination register
    word_t      a;      // f[rs1], or x[rs1] for FCVT.S.W(U) and FMV.W.X
    word_t      b;      // f[rs2]
    word_t      c;      // f[rs3]
  } od_fpu_req_t;

  // ---------------------------------------------------------------------------------------------
  // Operand class (od_fpu_classify)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                sign;
    logic [FP_EXP_W-1:0] exp;   // effective exponent: max(biased exponent, 1)
    fpu_mant_t           mant;  // significand with the hidden bit (exponent != 0)
    logic                zero;
    logic                sub;   // subnormal
    logic                norm;
    logic infinite;
    logic                nan;   // either kind
    logic                snan;
    logic                qnan;
  } od_fpu_class_t;

  // ---------------------------------------------------------------------------------------------
  // Records between the stages
  // ---------------------------------------------------------------------------------------------
  // Window handed to the normalizer (E2 output of od_fma, W input of od_fpu_round): the value is
  // (-1)^sign * win * 2^(eb - 127) per bit 0, plus a nonzero amount below bit 0 when sticky.
  typedef struct packed {
    fpu_win_t   win;        // magnitude
    logic       sticky;     // nonzero bits below the window
    fpu_exp_t   eb;         // biased exponent of window bit 0
    fpu_lim_t   lim;        // left shift that gives the minimum exponent (saturated)
    logic       sign;       // sign of a nonzero result
    logic       zero_sign;  // sign of an exact zero result
    od_fpu_rm_e rm;
  } od_fpu_win_rec_t;

  // Special or bypass result decided before rounding (NaN, infinity, exact zero, moves)
  typedef struct packed {
    logic          valid;  // use value and flags instead of the rounded result
    word_t         value;
    od_fpu_flags_t flags;
  } od_fpu_bypass_t;

  // ---------------------------------------------------------------------------------------------
  // Carry-save helpers
  // ---------------------------------------------------------------------------------------------
  function automatic logic [FPU_WIN_W:0] csa_sum(logic [FPU_WIN_W:0] x, logic [FPU_WIN_W:0] y,
                                                 logic [FPU_WIN_W:0] z);
    return x ^ y ^ z;
  endfunction

  function automatic logic [FPU_WIN_W:0] csa_carry(logic [FPU_WIN_W:0] x, logic [FPU_WIN_W:0] y,
                                                   logic [FPU_WIN_W:0] z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // Rounding increment of a truncated magnitude: the rounding mode, the sign, the kept lsb, the
  // guard bit and the sticky bit (bits below the guard). Used by the BF16 conversion.
  function automatic logic fpu_round_up(od_fpu_rm_e rm, logic sign, logic lsb, logic g, logic s);
    logic up;
    unique case (rm)
      RM_RNE:  up = g & (s | lsb);
      RM_RTZ:  up = 1'b0;
      RM_RDN:  up = sign & (g | s);
      RM_RUP:  up = ~sign & (g | s);
      RM_RMM:  up = g;
      default: up = 1'b0;
    endcase
    return up;
  endfunction

  // Overflow gives infinity (else the largest finite value) in this rounding mode
  function automatic logic fpu_ovf_inf(od_fpu_rm_e rm, logic sign);
    logic to_inf;
    unique case (rm)
      RM_RTZ:  to_inf = 1'b0;
      RM_RDN:  to_inf = sign;
      RM_RUP:  to_inf = ~sign;
      default: to_inf = 1'b1;
    endcase
    return to_inf;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Decode helpers
  // ---------------------------------------------------------------------------------------------
  // The operation of an OP-FP, MADD, MSUB, NMSUB or NMADD instruction (legality is decode's; an
  // unknown encoding gives FOP_ADD). The helper reads the opcode and function fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic od_fpu_op_e fpu_op_from_instr(logic [31:0] instr);
    od_fpu_op_e       op;
    logic       [2:0] f3;
    logic             rs2_lsb;
    f3      = instr[14:12];
    rs2_lsb = instr[20];
    op      = FOP_ADD;
    unique case (instr[6:0])
      // custom-0 f3 = 101: f2 = 01 BFDOT, 10 BFCVT.BF16.S, 11 BFCVT.S.BF16 (rs2 field: half)
      od_isa_pkg::OPC_CUSTOM0: begin
        unique case (instr[26:25])
          2'b01:   op = FOP_BFDOT;
          2'b10:   op = FOP_BFCVT_BS;
          default: op = rs2_lsb ? FOP_BFCVT_SBH : FOP_BFCVT_SBL;
        endcase
      end
      od_isa_pkg::OPC_MADD:  op = FOP_MADD;
      od_isa_pkg::OPC_MSUB:  op = FOP_MSUB;
      od_isa_pkg::OPC_NMSUB: op = FOP_NMSUB;
      od_isa_pkg::OPC_NMADD: op = FOP_NMADD;
      default: begin
        unique case (instr[31:25])
          7'b0000000: op = FOP_ADD;
          7'b0000100: op = FOP_SUB;
          7'b0001000: op = FOP_MUL;
          7'b0001100: op = FOP_DIV;
          7'b0101100: op = FOP_SQRT;
          7'b0010000: op = (f3 == 3'b000) ? FOP_SGNJ : (f3 == 3'b001) ? FOP_SGNJN : FOP_SGNJX;
          7'b0010100: op = (f3 == 3'b000) ? FOP_MIN : FOP_MAX;
          7'b1010000: op = (f3 == 3'b010) ? FOP_EQ : (f3 == 3'b001) ? FOP_LT : FOP_LE;
          7'b1100000: op = rs2_lsb ? FOP_CVT_WU_S : FOP_CVT_W_S;
          7'b1101000: op = rs2_lsb ? FOP_CVT_S_WU : FOP_CVT_S_W;
          7'b1110000: op = (f3 == 3'b001) ? FOP_CLASS : FOP_MV_X_W;
          7'b1111000: op = FOP_MV_W_X;
          default:    op = FOP_ADD;
        endcase
      end
    endcase
    return op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // GPR destination (FEQ, FLT, FLE, FCLASS, FMV.X.W, FCVT.W.S, FCVT.WU.S)
  function automatic logic fpu_dst_gpr(od_fpu_op_e op);
    return op inside {FOP_EQ, FOP_LT, FOP_LE, FOP_CLASS, FOP_MV_X_W, FOP_CVT_W_S, FOP_CVT_WU_S,
                      FOP_BFCVT_BS};
  endfunction

  // Operand a comes from the GPR file (FCVT.S.W, FCVT.S.WU, FMV.W.X, BFDOT, BFCVT.S.BF16)
  function automatic logic fpu_src_gpr(od_fpu_op_e op);
    return op inside {FOP_CVT_S_W, FOP_CVT_S_WU, FOP_MV_W_X, FOP_BFDOT, FOP_BFCVT_SBL,
                      FOP_BFCVT_SBH};
  endfunction

  // Operand b comes from the GPR file (BFDOT)
  function automatic logic fpu_src_gpr_b(od_fpu_op_e op);
    return op == FOP_BFDOT;
  endfunction

  // BF16 operations: they round by frm (the instruction has no rounding-mode field)
  function automatic logic fpu_is_bf16(od_fpu_op_e op);
    return op inside {FOP_BFDOT, FOP_BFCVT_BS, FOP_BFCVT_SBL, FOP_BFCVT_SBH};
  endfunction

  // FPR operand b (rs2) is read
  function automatic logic fpu_reads_b(od_fpu_op_e op);
    return op inside {FOP_ADD, FOP_SUB, FOP_MUL, FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD,
                      FOP_DIV, FOP_SGNJ, FOP_SGNJN, FOP_SGNJX, FOP_MIN, FOP_MAX, FOP_EQ,
                      FOP_LT, FOP_LE, FOP_BFCVT_BS};
  endfunction

  // FPR operand c (rs3; fd of BFDOT) is read
  function automatic logic fpu_reads_c(od_fpu_op_e op);
    return op inside {FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD, FOP_BFDOT};
  endfunction

  // Iterative divide or square root (holds E1 for FPU_DS_CYCLES)
  function automatic logic fpu_is_ds(od_fpu_op_e op);
    return (op == FOP_DIV) || (op == FOP_SQRT);
  endfunction

  // The instruction's funct3 is a rounding mode (DYN with a reserved frm is illegal)
  function automatic logic fpu_uses_rm(od_fpu_op_e op);
    return op inside {FOP_ADD, FOP_SUB, FOP_MUL, FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD,
                      FOP_DIV, FOP_SQRT, FOP_CVT_W_S, FOP_CVT_WU_S, FOP_CVT_S_W, FOP_CVT_S_WU,
                      FOP_BFDOT, FOP_BFCVT_BS};
  endfunction

  // Issue distance to a consumer (FDIV/FSQRT: counted from their last E1 cycle)
  function automatic int unsigned fpu_latency(od_fpu_op_e op);
    return fpu_dst_gpr(op) ? FPU_LAT_GPR : FPU_LAT_FPR;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request builder: the 32-bit FP instruction, the committed frm and the forwarded operands.
  // The rounding mode is resolved here: DYN takes frm, and so do the BF16 operations (whose
  // funct3 is an opcode field); operations without rounding get RNE.
  // ---------------------------------------------------------------------------------------------
  function automatic od_fpu_req_t fpu_req_from_instr(
      logic valid, logic [31:0] instr, logic [2:0] frm, word_t rs1, word_t rs2, word_t rs3);
    od_fpu_req_t       r;
    logic        [2:0] rm_field;
    r.valid  = valid;
    r.op     = fpu_op_from_instr(instr);
    rm_field = ((instr[14:12] == RM_DYN) || fpu_is_bf16(r.op)) ? frm : instr[14:12];
    r.rm     = fpu_uses_rm(r.op) ? od_fpu_rm_e'(rm_field) : RM_RNE;
    r.rd     = instr[11:7];
    r.a      = rs1;
    r.b      = rs2;
    r.c      = rs3;
    return r;
  endfunction

endpackage
