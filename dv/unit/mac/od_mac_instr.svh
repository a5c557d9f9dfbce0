// od_mac_instr: one MAC-class instruction of the testbench: its 32-bit encoding (custom-3,
// f3 = 110 MAC group or f3 = 111 accumulator operations, instruction-set page), its forwarded
// operands, and two decodes written separately from the pages: kind() gives the operation as
// the instruction-set page defines it, req() gives the od_mac request fields as the MAC unit
// page maps them ("Decode fields to request fields" and the operation encoding table).
class od_mac_instr;
  bit [31:0]   raw;    // instruction bits
  bit          valid;  // a MAC-class instruction (0: the E1 slot holds something else)
  bit [31:0]   rs1;    // x[rs1] after forwarding
  bit [31:0]   rs2;    // x[rs2] after forwarding
  int unsigned id;     // sequence number in the run (reports)
  bit          pred_off;  // the predicate the core evaluates for it (E1, late)
  int          tag;       // directed-stream cell (grid or sweep coverage), -1 if none

  function new();
    tag = -1;
  endfunction

  // Operation encoding of od_mac_op_e (MAC unit page, operation table)
  static function bit [4:0] op_code(od_mac_kind_e k);
    case (k)
      K_MACD:   return 5'h00;
      K_MSUD:   return 5'h01;
      K_MULD:   return 5'h02;
      K_MACS:   return 5'h03;
      K_MSUS:   return 5'h04;
      K_MULS:   return 5'h05;
      K_MACXS:  return 5'h06;
      K_MACL:   return 5'h07;
      K_DOTSS:  return 5'h08;
      K_DOTUU:  return 5'h09;
      K_DOTSU:  return 5'h0A;
      K_EXTR:   return 5'h10;
      K_EXTRH:  return 5'h11;
      K_EXTRP:  return 5'h12;
      K_ACCRL:  return 5'h18;
      K_ACCRH:  return 5'h19;
      K_ACCWL:  return 5'h1A;
      K_ACCWH:  return 5'h1B;
      K_ACCCLR: return 5'h1C;
      K_ACCMV:  return 5'h1D;
      default:  return 5'h1F;
    endcase
  endfunction

  static function string kind_name(od_mac_kind_e k);
    case (k)
      K_MACD:   return "MACD";
      K_MSUD:   return "MSUD";
      K_MULD:   return "MULD";
      K_MACS:   return "MACS";
      K_MSUS:   return "MSUS";
      K_MULS:   return "MULS";
      K_MACXS:  return "MACXS";
      K_MACL:   return "MACL";
      K_DOTSS:  return "DOTSS";
      K_DOTUU:  return "DOTUU";
      K_DOTSU:  return "DOTSU";
      K_EXTR:   return "EXTR";
      K_EXTRH:  return "EXTRH";
      K_EXTRP:  return "EXTRP";
      K_ACCRL:  return "ACCRL";
      K_ACCRH:  return "ACCRH";
      K_ACCWL:  return "ACCWL";
      K_ACCWH:  return "ACCWH";
      K_ACCCLR: return "ACCCLR";
      K_ACCMV:  return "ACCMV";
      default:  return "NONE";
    endcase
  endfunction

  // Encoding of a legal instruction. junk fills the fields the operation does not use
  // (predicate, rd, register numbers); the fields that are the operation's are given.
  static function bit [31:0] encode(od_mac_kind_e k, bit frac, bit [1:0] acc_d,
                                    bit [1:0] acc_s, bit [4:0] sh, bit [1:0] rnd, bit sat,
                                    bit [31:0] junk);
    bit [31:0] w;
    bit [3:0]  op4;
    w       = junk;
    w[6:0]  = 7'b1111011;
    w[8:7]  = acc_d;
    if (k <= K_DOTSU) begin
      op4      = 4'(int'(k));
      w[14:12] = 3'b110;
      w[11:9]  = op4[2:0];
      w[25]    = op4[3];
      w[26]    = frac;
    end else begin
      w[14:12] = 3'b111;
      w[16:15] = acc_s;
      if (k <= K_EXTRP) begin
        w[26:25] = 2'(int'(k) - int'(K_EXTR));
        w[24:20] = sh;
        w[19]    = sat;
        w[18:17] = rnd;
      end else begin
        w[26:25] = 2'b11;
        w[24:20] = 5'(int'(k) - int'(K_ACCRL));
        if (k == K_ACCRL || k == K_ACCRH) begin
          w[19:17] = 3'b000;
        end else begin
          w[11:9] = 3'b000;
        end
      end
    end
    return w;
  endfunction

  // Operation per the instruction-set page (K_NONE: not a legal MAC-class encoding)
  function od_mac_kind_e kind();
    bit [3:0] op4;
    bit [4:0] sub;
    if (raw[6:0] != 7'b1111011) return K_NONE;
    if (raw[14:12] == 3'b110) begin
      op4 = {raw[25], raw[11:9]};
      if (op4 > 4'd10) return K_NONE;
      return od_mac_kind_e'(int'(op4));
    end
    if (raw[14:12] != 3'b111) return K_NONE;
    if (raw[26:25] != 2'b11) begin
      return od_mac_kind_e'(int'(K_EXTR) + int'(raw[26:25]));
    end
    sub = raw[24:20];
    if (sub > 5'd5) return K_NONE;
    return od_mac_kind_e'(int'(K_ACCRL) + int'(sub));
  endfunction

  // Instruction fields of the instruction-set page
  function bit [1:0] f_acc();   // a of the MAC group, d of the accumulator group
    return raw[8:7];
  endfunction

  function bit [1:0] f_s();
    return raw[16:15];
  endfunction

  function bit [4:0] f_sh();
    return raw[24:20];
  endfunction

  function bit [1:0] f_rnd();
    return raw[18:17];
  endfunction

  function bit f_sat();
    return raw[19];
  endfunction

  function bit f_frac();
    return raw[26];
  endfunction

  // Request per the MAC unit page: op = {0, ins[25], ins[11:9]} when ins[14:12] = 110, else
  // {100, ins[26:25]} when ins[26:25] != 11, else {11, ins[22:20]}; frac = ins[26] for the MAC
  // group only; the other fields are bit slices.
  function od_mac_pkg::od_mac_req_t req();
    od_mac_pkg::od_mac_req_t r;
    bit [4:0]                op;
    if (raw[14:12] == 3'b110) begin
      op = {1'b0, raw[25], raw[11:9]};
    end else if (raw[26:25] != 2'b11) begin
      op = {3'b100, raw[26:25]};
    end else begin
      op = {2'b11, raw[22:20]};
    end
    r.valid = valid;
    r.op    = od_mac_pkg::od_mac_op_e'(op);
    r.frac  = (raw[14:12] == 3'b110) && raw[26];
    r.acc_d = raw[8:7];
    r.acc_s = raw[16:15];
    r.sh    = raw[24:20];
    r.rnd   = raw[18:17];
    r.sat   = raw[19];
    r.rs1   = rs1;
    r.rs2   = rs2;
    return r;
  endfunction

  // Accumulators the instruction writes (before predication)
  function bit [3:0] wr_mask();
    od_mac_kind_e k;
    bit [1:0]     a;
    k = kind();
    a = f_acc();
    case (k)
      K_MACD, K_MSUD, K_MULD: return 4'(1 << a) | 4'(1 << (a | 2'd1));
      K_EXTR, K_EXTRH, K_EXTRP, K_ACCRL, K_ACCRH, K_NONE: return 4'd0;
      default: return 4'(1 << a);
    endcase
  endfunction

  // Accumulators whose value the instruction reads
  function bit [3:0] rd_mask();
    od_mac_kind_e k;
    k = kind();
    case (k)
      K_MACD, K_MSUD: return 4'(1 << f_acc()) | 4'(1 << (f_acc() | 2'd1));
      K_MULD, K_MULS, K_ACCWL, K_ACCCLR, K_NONE: return 4'd0;
      K_EXTRP: return 4'(1 << f_s()) | 4'(1 << (f_s() | 2'd1));
      K_EXTR, K_EXTRH, K_ACCRL, K_ACCRH, K_ACCMV: return 4'(1 << f_s());
      default: return 4'(1 << f_acc());  // MACS .. DOTSU, ACCWH
    endcase
  endfunction

  // The instruction writes a GPR result
  function bit gpr();
    od_mac_kind_e k;
    k = kind();
    return k inside {K_EXTR, K_EXTRH, K_EXTRP, K_ACCRL, K_ACCRH};
  endfunction

  function string text();
    od_mac_kind_e k;
    k = kind();
    if (!valid) return "(no MAC instruction)";
    if (k <= K_DOTSU) begin
      return $sformatf("#%0d %s%s acc%0d rs1=%08h rs2=%08h (instr %08h)", id, kind_name(k),
                       f_frac() ? ".Q" : "", f_acc(), rs1, rs2, raw);
    end
    if (k <= K_EXTRP) begin
      return $sformatf("#%0d %s acc%0d sh=%0d rnd=%0d sat=%0d (instr %08h)", id, kind_name(k),
                       f_s(), f_sh(), f_rnd(), f_sat(), raw);
    end
    return $sformatf("#%0d %s d=acc%0d s=acc%0d rs1=%08h (instr %08h)", id, kind_name(k),
                     f_acc(), f_s(), rs1, raw);
  endfunction
endclass
