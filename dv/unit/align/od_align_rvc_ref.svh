// od_align_rvc_ref: reference expansion of 16-bit RVC parcels to their 32-bit instructions, written
// from the RISC-V unprivileged specification, chapter "C" Standard Extension for Compressed
// Instructions (RV32 with F, without D), and the illegal-case column of the align unit's
// specification. HINT encodings are expanded literally. Returns zero for an illegal parcel.
class od_align_rvc_ref;
  // 32-bit major opcodes
  localparam logic [6:0] OpLoad   = 7'b000_0011;
  localparam logic [6:0] OpLoadFp = 7'b000_0111;
  localparam logic [6:0] OpImm    = 7'b001_0011;
  localparam logic [6:0] OpStore  = 7'b010_0011;
  localparam logic [6:0] OpStFp   = 7'b010_0111;
  localparam logic [6:0] OpReg    = 7'b011_0011;
  localparam logic [6:0] OpLui    = 7'b011_0111;
  localparam logic [6:0] OpBranch = 7'b110_0011;
  localparam logic [6:0] OpJalr   = 7'b110_0111;
  localparam logic [6:0] OpJal    = 7'b110_1111;
  localparam logic [31:0] Ebreak  = 32'h0010_0073;

  static function logic [31:0] enc_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3,
                                     logic [4:0] rd, logic [6:0] op);
    return {imm, rs1, f3, rd, op};
  endfunction

  static function logic [31:0] enc_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] f3, logic [6:0] op);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], op};
  endfunction

  static function logic [31:0] enc_r(logic [6:0] f7, logic [4:0] rs2, logic [4:0] rs1,
                                     logic [2:0] f3, logic [4:0] rd, logic [6:0] op);
    return {f7, rs2, rs1, f3, rd, op};
  endfunction

  static function logic [31:0] enc_b(logic [12:0] off, logic [4:0] rs1, logic [2:0] f3);
    return {off[12], off[10:5], 5'd0, rs1, f3, off[4:1], off[11], OpBranch};
  endfunction

  static function logic [31:0] enc_j(logic [20:0] off, logic [4:0] rd);
    return {off[20], off[10:1], off[11], off[19:12], rd, OpJal};
  endfunction

  // CJ-format offset: inst[12:2] = offset[11|4|9:8|10|6|7|3:1|5]
  static function logic [20:0] cj_off(logic [15:0] c);
    logic [11:0] o;
    o = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
    return {{9{o[11]}}, o};
  endfunction

  // CB-format branch offset: inst[12:10] = offset[8|4:3], inst[6:2] = offset[7:6|2:1|5]
  static function logic [12:0] cb_off(logic [15:0] c);
    logic [8:0] o;
    o = {c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
    return {{4{o[8]}}, o};
  endfunction

  // Six-bit signed immediate of the CI format: inst[12] and inst[6:2]
  static function logic [11:0] ci_simm(logic [15:0] c);
    return {{6{c[12]}}, c[12], c[6:2]};
  endfunction

  static function logic [31:0] expand(logic [15:0] c);
    logic [4:0] rd;
    logic [4:0] rs2;
    logic [4:0] rdp;
    logic [4:0] rs1p;
    logic [4:0] rs2p;
    logic [9:0] nzuimm;
    logic [6:0] wuimm;
    logic [7:0] spuimm;
    logic [9:0] sp16;
    rd   = c[11:7];
    rs2  = c[6:2];
    rdp  = {2'b01, c[4:2]};
    rs1p = {2'b01, c[9:7]};
    rs2p = {2'b01, c[4:2]};
    case (c[1:0])
      2'b00: begin
        // CL/CS word offset: inst[12:10] = uimm[5:3], inst[6] = uimm[2], inst[5] = uimm[6]
        wuimm = {c[5], c[12:10], c[6], 2'b00};
        case (c[15:13])
          3'b000: begin
            // C.ADDI4SPN: inst[12:5] = nzuimm[5:4|9:6|2|3]
            nzuimm = {c[10:7], c[12:11], c[5], c[6], 2'b00};
            if (nzuimm == 10'd0) return 32'd0;
            return enc_i({2'b00, nzuimm}, 5'd2, 3'b000, rdp, OpImm);
          end
          3'b010:  return enc_i({5'd0, wuimm}, rs1p, 3'b010, rdp, OpLoad);
          3'b011:  return enc_i({5'd0, wuimm}, rs1p, 3'b010, rdp, OpLoadFp);
          3'b110:  return enc_s({5'd0, wuimm}, rs2p, rs1p, 3'b010, OpStore);
          3'b111:  return enc_s({5'd0, wuimm}, rs2p, rs1p, 3'b010, OpStFp);
          default: return 32'd0;  // C.FLD, reserved, C.FSD
        endcase
      end
      2'b01: begin
        case (c[15:13])
          3'b000:  return enc_i(ci_simm(c), rd, 3'b000, rd, OpImm);
          3'b001:  return enc_j(cj_off(c), 5'd1);
          3'b010:  return enc_i(ci_simm(c), 5'd0, 3'b000, rd, OpImm);
          3'b011: begin
            if ({c[12], c[6:2]} == 6'd0) return 32'd0;
            if (rd == 5'd2) begin
              // C.ADDI16SP: inst[12] = nzimm[9], inst[6:2] = nzimm[4|6|8:7|5]
              sp16 = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
              return enc_i({{2{sp16[9]}}, sp16}, 5'd2, 3'b000, 5'd2, OpImm);
            end
            // C.LUI: inst[12] = nzimm[17], inst[6:2] = nzimm[16:12]
            return {{14{c[12]}}, c[12], c[6:2], rd, OpLui};
          end
          3'b100: begin
            case (c[11:10])
              2'b00: begin
                if (c[12]) return 32'd0;
                return enc_r(7'b000_0000, c[6:2], rs1p, 3'b101, rs1p, OpImm);
              end
              2'b01: begin
                if (c[12]) return 32'd0;
                return enc_r(7'b010_0000, c[6:2], rs1p, 3'b101, rs1p, OpImm);
              end
              2'b10:   return enc_i(ci_simm(c), rs1p, 3'b111, rs1p, OpImm);
              default: begin
                if (c[12]) return 32'd0;  // C.SUBW, C.ADDW and reserved: RV64 only
                case (c[6:5])
                  2'b00:   return enc_r(7'b010_0000, rs2p, rs1p, 3'b000, rs1p, OpReg);
                  2'b01:   return enc_r(7'b000_0000, rs2p, rs1p, 3'b100, rs1p, OpReg);
                  2'b10:   return enc_r(7'b000_0000, rs2p, rs1p, 3'b110, rs1p, OpReg);
                  default: return enc_r(7'b000_0000, rs2p, rs1p, 3'b111, rs1p, OpReg);
                endcase
              end
            endcase
          end
          3'b101:  return enc_j(cj_off(c), 5'd0);
          3'b110:  return enc_b(cb_off(c), rs1p, 3'b000);
          default: return enc_b(cb_off(c), rs1p, 3'b001);
        endcase
      end
      2'b10: begin
        // CI stack-pointer load: inst[12] = uimm[5], inst[6:2] = uimm[4:2|7:6]
        spuimm = {c[3:2], c[12], c[6:4], 2'b00};
        case (c[15:13])
          3'b000: begin
            if (c[12]) return 32'd0;
            return enc_r(7'b000_0000, c[6:2], rd, 3'b001, rd, OpImm);
          end
          3'b010: begin
            if (rd == 5'd0) return 32'd0;
            return enc_i({4'd0, spuimm}, 5'd2, 3'b010, rd, OpLoad);
          end
          3'b011:  return enc_i({4'd0, spuimm}, 5'd2, 3'b010, rd, OpLoadFp);
          3'b100: begin
            if (!c[12]) begin
              if (rs2 != 5'd0) return enc_r(7'd0, rs2, 5'd0, 3'b000, rd, OpReg);
              if (rd == 5'd0) return 32'd0;
              return enc_i(12'd0, rd, 3'b000, 5'd0, OpJalr);
            end
            if (rs2 != 5'd0) return enc_r(7'd0, rs2, rd, 3'b000, rd, OpReg);
            if (rd == 5'd0) return Ebreak;
            return enc_i(12'd0, rd, 3'b000, 5'd1, OpJalr);
          end
          3'b110: begin
            // CSS: inst[12:7] = uimm[5:2|7:6]
            return enc_s({4'd0, c[8:7], c[12:9], 2'b00}, rs2, 5'd2, 3'b010, OpStore);
          end
          3'b111:  return enc_s({4'd0, c[8:7], c[12:9], 2'b00}, rs2, 5'd2, 3'b010, OpStFp);
          default: return 32'd0;  // C.FLDSP, C.FSDSP
        endcase
      end
      default: return 32'd0;  // quadrant 11 is not an RVC parcel
    endcase
  endfunction
endclass
