// od_fpu_instr: one FP instruction of the FPU unit testbench: its RISC-V encoding (chapter "F"
// of the unprivileged specification), the request the floating-point unit page derives from it
// (operation, resolved rounding mode, destination, operands after forwarding), and its result
// and flags from the reference arithmetic. It also carries the bookkeeping of the test: a tag,
// the cycle it entered E1 and whether any stage held it.
class od_fpu_instr;
  bit          valid;     // 0: an empty E1 slot whose request fields are junk
  od_fpu_op_e  op;
  bit [2:0]    rm_field;  // funct3 of a rounding operation (7 = DYN); unused otherwise
  bit [2:0]    rm;        // resolved mode carried by the request (0 to 4)
  bit [4:0]    rd;
  bit [4:0]    rs1;
  bit [4:0]    rs2;
  bit [4:0]    rs3;
  bit [31:0]   a;
  bit [31:0]   b;
  bit [31:0]   c;
  // Reference result (calc)
  bit [31:0]   res;
  bit [4:0]    flags;
  // Bookkeeping
  int          tag;
  longint      t_e1;      // first cycle in E1
  longint      t_leave;   // last cycle in E1 (it moved to E2 at the end of it)
  bit          held;      // some stage held or stalled it
  bit          replay;    // presented again after a cancel, in the next cycle

  function new();
    valid    = 1'b0;
    op       = FOP_ADD;
    rm_field = 3'd0;
    rm       = 3'd0;
    rd       = 5'd0;
    rs1      = 5'd0;
    rs2      = 5'd0;
    rs3      = 5'd0;
    a        = 32'd0;
    b        = 32'd0;
    c        = 32'd0;
    res      = 32'd0;
    flags    = 5'd0;
    tag      = -1;
    t_e1     = -1;
    t_leave  = -1;
    held     = 1'b0;
    replay   = 1'b0;
  endfunction

  function od_fpu_instr copy();
    od_fpu_instr n;
    n = new();
    n.valid    = valid;
    n.op       = op;
    n.rm_field = rm_field;
    n.rm       = rm;
    n.rd       = rd;
    n.rs1      = rs1;
    n.rs2      = rs2;
    n.rs3      = rs3;
    n.a        = a;
    n.b        = b;
    n.c        = c;
    n.tag      = tag;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operation properties as the floating-point unit page lists them
  // ---------------------------------------------------------------------------------------------
  static function bit uses_rm(od_fpu_op_e o);
    return o inside {FOP_ADD, FOP_SUB, FOP_MUL, FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD,
                     FOP_DIV, FOP_SQRT, FOP_CVT_W_S, FOP_CVT_WU_S, FOP_CVT_S_W, FOP_CVT_S_WU};
  endfunction

  static function bit dst_gpr(od_fpu_op_e o);
    return o inside {FOP_EQ, FOP_LT, FOP_LE, FOP_CLASS, FOP_MV_X_W, FOP_CVT_W_S, FOP_CVT_WU_S};
  endfunction

  static function bit is_ds(od_fpu_op_e o);
    return o inside {FOP_DIV, FOP_SQRT};
  endfunction

  static function bit reads_b(od_fpu_op_e o);
    return o inside {FOP_ADD, FOP_SUB, FOP_MUL, FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD,
                     FOP_DIV, FOP_SGNJ, FOP_SGNJN, FOP_SGNJX, FOP_MIN, FOP_MAX, FOP_EQ,
                     FOP_LT, FOP_LE};
  endfunction

  static function bit reads_c(od_fpu_op_e o);
    return o inside {FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD};
  endfunction

  static function string op_name(od_fpu_op_e o);
    case (o)
      FOP_ADD:      return "FADD.S";
      FOP_SUB:      return "FSUB.S";
      FOP_MUL:      return "FMUL.S";
      FOP_MADD:     return "FMADD.S";
      FOP_MSUB:     return "FMSUB.S";
      FOP_NMSUB:    return "FNMSUB.S";
      FOP_NMADD:    return "FNMADD.S";
      FOP_DIV:      return "FDIV.S";
      FOP_SQRT:     return "FSQRT.S";
      FOP_SGNJ:     return "FSGNJ.S";
      FOP_SGNJN:    return "FSGNJN.S";
      FOP_SGNJX:    return "FSGNJX.S";
      FOP_MIN:      return "FMIN.S";
      FOP_MAX:      return "FMAX.S";
      FOP_EQ:       return "FEQ.S";
      FOP_LT:       return "FLT.S";
      FOP_LE:       return "FLE.S";
      FOP_CLASS:    return "FCLASS.S";
      FOP_CVT_W_S:  return "FCVT.W.S";
      FOP_CVT_WU_S: return "FCVT.WU.S";
      FOP_CVT_S_W:  return "FCVT.S.W";
      FOP_CVT_S_WU: return "FCVT.S.WU";
      FOP_MV_X_W:   return "FMV.X.W";
      FOP_MV_W_X:   return "FMV.W.X";
      default:      return "?";
    endcase
  endfunction

  static function string rm_name(bit [2:0] m);
    case (m)
      3'd0:    return "RNE";
      3'd1:    return "RTZ";
      3'd2:    return "RDN";
      3'd3:    return "RUP";
      3'd4:    return "RMM";
      3'd7:    return "DYN";
      default: return "rsv";
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Encoding (OP-FP and the four R4 opcodes)
  // ---------------------------------------------------------------------------------------------
  function bit [31:0] encode();
    bit [6:0] f7;
    bit [4:0] r2;
    bit [2:0] f3;
    bit [6:0] opc;
    opc = 7'b1010011;
    f7  = 7'd0;
    r2  = rs2;
    f3  = rm_field;
    case (op)
      FOP_MADD:  opc = 7'b1000011;
      FOP_MSUB:  opc = 7'b1000111;
      FOP_NMSUB: opc = 7'b1001011;
      FOP_NMADD: opc = 7'b1001111;
      default:   opc = 7'b1010011;
    endcase
    case (op)
      FOP_ADD:      f7 = 7'b0000000;
      FOP_SUB:      f7 = 7'b0000100;
      FOP_MUL:      f7 = 7'b0001000;
      FOP_DIV:      f7 = 7'b0001100;
      FOP_SQRT: begin
        f7 = 7'b0101100;
        r2 = 5'd0;
      end
      FOP_SGNJ: begin
        f7 = 7'b0010000;
        f3 = 3'b000;
      end
      FOP_SGNJN: begin
        f7 = 7'b0010000;
        f3 = 3'b001;
      end
      FOP_SGNJX: begin
        f7 = 7'b0010000;
        f3 = 3'b010;
      end
      FOP_MIN: begin
        f7 = 7'b0010100;
        f3 = 3'b000;
      end
      FOP_MAX: begin
        f7 = 7'b0010100;
        f3 = 3'b001;
      end
      FOP_EQ: begin
        f7 = 7'b1010000;
        f3 = 3'b010;
      end
      FOP_LT: begin
        f7 = 7'b1010000;
        f3 = 3'b001;
      end
      FOP_LE: begin
        f7 = 7'b1010000;
        f3 = 3'b000;
      end
      FOP_CLASS: begin
        f7 = 7'b1110000;
        r2 = 5'd0;
        f3 = 3'b001;
      end
      FOP_MV_X_W: begin
        f7 = 7'b1110000;
        r2 = 5'd0;
        f3 = 3'b000;
      end
      FOP_CVT_W_S: begin
        f7 = 7'b1100000;
        r2 = 5'd0;
      end
      FOP_CVT_WU_S: begin
        f7 = 7'b1100000;
        r2 = 5'd1;
      end
      FOP_CVT_S_W: begin
        f7 = 7'b1101000;
        r2 = 5'd0;
      end
      FOP_CVT_S_WU: begin
        f7 = 7'b1101000;
        r2 = 5'd1;
      end
      FOP_MV_W_X: begin
        f7 = 7'b1111000;
        r2 = 5'd0;
        f3 = 3'b000;
      end
      default: f7 = {rs3, 2'b00};  // R4 (FMADD family): rs3 and fmt = S
    endcase
    return {f7, r2, rs1, f3, rd, opc};
  endfunction

  // The resolved rounding mode: DYN takes frm; operations without rounding carry junk_rm, a
  // mode the unit must ignore (the request builder gives 0, the page lets any resolved mode in)
  function void resolve(bit [2:0] frm, bit [2:0] junk_rm);
    if (uses_rm(op)) rm = (rm_field == 3'd7) ? frm : rm_field;
    else rm = junk_rm;
  endfunction

  // The request as od_core presents it
  function od_fpu_req_t req();
    od_fpu_req_t r;
    r.valid = valid;
    r.op    = op;
    r.rm    = od_fpu_rm_e'(rm);
    r.rd    = rd;
    r.a     = a;
    r.b     = b;
    r.c     = c;
    return r;
  endfunction

  // The request od_fpu_pkg::fpu_req_from_instr() must build from the encoding (page: DYN takes
  // frm, operations without rounding get RNE)
  function od_fpu_req_t builder_req(bit [2:0] frm);
    od_fpu_req_t r;
    r    = req();
    r.rm = uses_rm(op) ? od_fpu_rm_e'((rm_field == 3'd7) ? frm : rm_field) : RM_RNE;
    return r;
  endfunction

  function void calc();
    int unsigned r;
    int unsigned f;
    od_fpu_ref_calc(int'(op), int'(rm), a, b, c, r, f);
    res   = r;
    flags = f[4:0];
  endfunction

  function string text();
    string s;
    if (!valid) return "empty";
    s = $sformatf("#%0d %s", tag, op_name(op));
    if (uses_rm(op)) s = {s, $sformatf(" rm=%s", rm_name(rm))};
    if (uses_rm(op) && rm_field == 3'd7) s = {s, "(DYN)"};
    if (!uses_rm(op) && rm != 3'd0) s = {s, $sformatf(" (request rm %0d, ignored)", rm)};
    s = {s, $sformatf(" rd=%0d a=%08h", rd, a)};
    if (reads_b(op)) s = {s, $sformatf(" b=%08h", b)};
    if (reads_c(op)) s = {s, $sformatf(" c=%08h", c)};
    return s;
  endfunction
endclass
