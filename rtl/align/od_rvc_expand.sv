// od_rvc_expand: expansion of one 16-bit RVC parcel into its 32-bit RV32 instruction.
// Function: RV32C with F and without D, as in the RISC-V unprivileged specification, chapter
// "C" Standard Extension for Compressed Instructions. C.FLW, C.FSW, C.FLWSP and C.FSWSP expand to
// FLW/FSW (decode decides whether the FPU makes them legal). HINT encodings expand literally.
// Reserved encodings, the D forms and the RV64-only forms give instr_o = 0 (an illegal 32-bit
// instruction), so decode raises illegal instruction with the 16 raw bits.
// Latency: combinational. Handshakes: none. Input bits [1:0] = 11 (not RVC) are not checked here;
// the caller uses the expansion only for parcels with bits [1:0] != 11.
module od_rvc_expand #(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // RVC parcel in, 32-bit instruction out
    input  logic [15:0] parcel_i,  // 16-bit instruction bits
    output logic [31:0] instr_o    // expansion; zero for a reserved or unsupported encoding
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_pkg::od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_rvc_expand: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Encodings of the expansions
  // -----------------------------------------------------------------------------------------------
  localparam logic [6:0] OpcLoad = od_isa_pkg::OPC_LOAD;
  localparam logic [6:0] OpcLoadFp = od_isa_pkg::OPC_LOAD_FP;
  localparam logic [6:0] OpcOpImm = od_isa_pkg::OPC_OP_IMM;
  localparam logic [6:0] OpcStore = od_isa_pkg::OPC_STORE;
  localparam logic [6:0] OpcStoreFp = od_isa_pkg::OPC_STORE_FP;
  localparam logic [6:0] OpcOp = od_isa_pkg::OPC_OP;
  localparam logic [6:0] OpcLui = od_isa_pkg::OPC_LUI;
  localparam logic [6:0] OpcBranch = od_isa_pkg::OPC_BRANCH;
  localparam logic [6:0] OpcJalr = od_isa_pkg::OPC_JALR;
  localparam logic [6:0] OpcJal = od_isa_pkg::OPC_JAL;

  localparam logic [31:0] InstrEbreak = 32'h0010_0073;

  localparam logic [1:0] QuadC0 = 2'b00;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [1:0] QuadC2 = 2'b10;

  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  localparam logic [2:0] F3Add = 3'b000;
  localparam logic [2:0] F3Sll = 3'b001;
  localparam logic [2:0] F3Word = 3'b010;
  localparam logic [2:0] F3Xor = 3'b100;
  localparam logic [2:0] F3Srl = 3'b101;
  localparam logic [2:0] F3Or = 3'b110;
  localparam logic [2:0] F3And = 3'b111;
  localparam logic [2:0] F3Beq = 3'b000;
  localparam logic [2:0] F3Bne = 3'b001;

  localparam logic [6:0] F7Zero = 7'b000_0000;
  localparam logic [6:0] F7Alt = 7'b010_0000;

  // -----------------------------------------------------------------------------------------------
  // Fields of the parcel
  // -----------------------------------------------------------------------------------------------
  logic [ 1:0] quad;
  logic [ 2:0] funct3;
  logic [ 4:0] rd_full;  // [11:7]: rd / rs1 of the full-register forms
  logic [ 4:0] rs2_full;  // [6:2]
  logic [ 4:0] rd_prime;  // [4:2] + 8
  logic [ 4:0] rs1_prime;  // [9:7] + 8
  logic [11:0] imm6_sext;  // {[12], [6:2]} sign-extended to 12 bits
  logic [ 5:0] shamt;  // {[12], [6:2]}
  logic [11:0] lw_uimm;  // C.LW / C.SW offset
  logic [11:0] lwsp_uimm;  // C.LWSP offset
  logic [11:0] swsp_uimm;  // C.SWSP offset
  logic [11:0] addi4spn_imm;  // C.ADDI4SPN immediate
  logic [11:0] addi16sp_imm;  // C.ADDI16SP immediate
  logic [19:0] lui_imm;  // C.LUI upper immediate
  logic [20:1] j_off;  // C.J / C.JAL offset (bit 0 is zero)
  logic [12:1] b_off;  // C.BEQZ / C.BNEZ offset (bit 0 is zero)

  assign quad = parcel_i[1:0];
  assign funct3 = parcel_i[15:13];
  assign rd_full = parcel_i[11:7];
  assign rs2_full = parcel_i[6:2];
  assign rd_prime = {2'b01, parcel_i[4:2]};
  assign rs1_prime = {2'b01, parcel_i[9:7]};
  assign imm6_sext = {{6{parcel_i[12]}}, parcel_i[12], parcel_i[6:2]};
  assign shamt = {parcel_i[12], parcel_i[6:2]};

  assign lw_uimm = {5'b0, parcel_i[5], parcel_i[12:10], parcel_i[6], 2'b00};
  assign lwsp_uimm = {4'b0, parcel_i[3:2], parcel_i[12], parcel_i[6:4], 2'b00};
  assign swsp_uimm = {4'b0, parcel_i[8:7], parcel_i[12:9], 2'b00};
  assign addi4spn_imm = {2'b0, parcel_i[10:7], parcel_i[12:11], parcel_i[5], parcel_i[6], 2'b00};
  assign addi16sp_imm = {
    {3{parcel_i[12]}}, parcel_i[4:3], parcel_i[5], parcel_i[2], parcel_i[6], 4'b0000
  };
  assign lui_imm = {{14{parcel_i[12]}}, parcel_i[12], parcel_i[6:2]};
  assign j_off = {
    {10{parcel_i[12]}},
    parcel_i[8],
    parcel_i[10:9],
    parcel_i[6],
    parcel_i[7],
    parcel_i[2],
    parcel_i[11],
    parcel_i[5:3]
  };
  assign b_off = {{5{parcel_i[12]}}, parcel_i[6:5], parcel_i[2], parcel_i[11:10], parcel_i[4:3]};

  // -----------------------------------------------------------------------------------------------
  // 32-bit format builders
  // -----------------------------------------------------------------------------------------------
  function automatic logic [31:0] fmt_i(logic [11:0] imm, logic [4:0] rs1, logic [2:0] f3,
                                        logic [4:0] rd, logic [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] fmt_s(logic [11:0] imm, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3, logic [6:0] opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  function automatic logic [31:0] fmt_r(logic [6:0] f7, logic [4:0] rs2, logic [4:0] rs1,
                                        logic [2:0] f3, logic [4:0] rd, logic [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  // Offsets of branches and jumps are passed without their bit 0 (always zero).
  function automatic logic [31:0] fmt_b(logic [12:1] off, logic [4:0] rs1, logic [2:0] f3);
    return {off[12], off[10:5], RegZero, rs1, f3, off[4:1], off[11], OpcBranch};
  endfunction

  function automatic logic [31:0] fmt_j(logic [20:1] off, logic [4:0] rd);
    return {off[20], off[10:1], off[11], off[19:12], rd, OpcJal};
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Quadrant 0: stack-pointer and register-based loads and stores
  // -----------------------------------------------------------------------------------------------
  logic [31:0] q0_instr;
  logic        q0_illegal;

  always_comb begin
    q0_instr   = '0;
    q0_illegal = 1'b0;
    case (funct3)
      3'b000: begin  // C.ADDI4SPN
        q0_instr   = fmt_i(addi4spn_imm, RegSp, F3Add, rd_prime, OpcOpImm);
        q0_illegal = (parcel_i[12:5] == 8'h00);
      end
      3'b010:  q0_instr = fmt_i(lw_uimm, rs1_prime, F3Word, rd_prime, OpcLoad);  // C.LW
      3'b011:  q0_instr = fmt_i(lw_uimm, rs1_prime, F3Word, rd_prime, OpcLoadFp);  // C.FLW
      3'b110:  q0_instr = fmt_s(lw_uimm, rd_prime, rs1_prime, F3Word, OpcStore);  // C.SW
      3'b111:  q0_instr = fmt_s(lw_uimm, rd_prime, rs1_prime, F3Word, OpcStoreFp);  // C.FSW
      default: q0_illegal = 1'b1;  // C.FLD, reserved, C.FSD
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Quadrant 1: immediates, arithmetic, jumps and branches
  // -----------------------------------------------------------------------------------------------
  logic [31:0] q1_instr;
  logic        q1_illegal;
  logic [31:0] q1_arith;  // funct3 = 100 group
  logic        q1_arith_ill;

  always_comb begin
    q1_arith     = '0;
    q1_arith_ill = 1'b0;
    unique case (parcel_i[11:10])
      2'b00: begin  // C.SRLI
        q1_arith     = fmt_r(F7Zero, shamt[4:0], rs1_prime, F3Srl, rs1_prime, OpcOpImm);
        q1_arith_ill = shamt[5];
      end
      2'b01: begin  // C.SRAI
        q1_arith     = fmt_r(F7Alt, shamt[4:0], rs1_prime, F3Srl, rs1_prime, OpcOpImm);
        q1_arith_ill = shamt[5];
      end
      2'b10: q1_arith = fmt_i(imm6_sext, rs1_prime, F3And, rs1_prime, OpcOpImm);  // C.ANDI
      2'b11: begin
        unique case (parcel_i[6:5])
          2'b00: q1_arith = fmt_r(F7Alt, rd_prime, rs1_prime, F3Add, rs1_prime, OpcOp);
          2'b01: q1_arith = fmt_r(F7Zero, rd_prime, rs1_prime, F3Xor, rs1_prime, OpcOp);
          2'b10: q1_arith = fmt_r(F7Zero, rd_prime, rs1_prime, F3Or, rs1_prime, OpcOp);
          2'b11: q1_arith = fmt_r(F7Zero, rd_prime, rs1_prime, F3And, rs1_prime, OpcOp);
        endcase
        q1_arith_ill = parcel_i[12];  // C.SUBW, C.ADDW and reserved
      end
    endcase
  end

  always_comb begin
    q1_instr   = '0;
    q1_illegal = 1'b0;
    unique case (funct3)
      3'b000: q1_instr = fmt_i(imm6_sext, rd_full, F3Add, rd_full, OpcOpImm);  // C.ADDI
      3'b001: q1_instr = fmt_j(j_off, RegRa);  // C.JAL
      3'b010: q1_instr = fmt_i(imm6_sext, RegZero, F3Add, rd_full, OpcOpImm);  // C.LI
      3'b011: begin
        if (rd_full == RegSp) begin  // C.ADDI16SP
          q1_instr   = fmt_i(addi16sp_imm, RegSp, F3Add, RegSp, OpcOpImm);
          q1_illegal = (shamt == 6'd0);
        end else begin  // C.LUI
          q1_instr   = {lui_imm, rd_full, OpcLui};
          q1_illegal = (shamt == 6'd0);
        end
      end
      3'b100: begin
        q1_instr   = q1_arith;
        q1_illegal = q1_arith_ill;
      end
      3'b101: q1_instr = fmt_j(j_off, RegZero);  // C.J
      3'b110: q1_instr = fmt_b(b_off, rs1_prime, F3Beq);  // C.BEQZ
      3'b111: q1_instr = fmt_b(b_off, rs1_prime, F3Bne);  // C.BNEZ
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Quadrant 2: shifts, stack-pointer loads and stores, register jumps and moves
  // -----------------------------------------------------------------------------------------------
  logic [31:0] q2_instr;
  logic        q2_illegal;
  logic [31:0] q2_reg;  // funct3 = 100 group
  logic        q2_reg_ill;

  always_comb begin
    q2_reg     = '0;
    q2_reg_ill = 1'b0;
    if (!parcel_i[12]) begin
      if (rs2_full == RegZero) begin  // C.JR
        q2_reg     = fmt_i(12'd0, rd_full, F3Add, RegZero, OpcJalr);
        q2_reg_ill = (rd_full == RegZero);
      end else begin  // C.MV
        q2_reg = fmt_r(F7Zero, rs2_full, RegZero, F3Add, rd_full, OpcOp);
      end
    end else begin
      if (rs2_full != RegZero) begin  // C.ADD
        q2_reg = fmt_r(F7Zero, rs2_full, rd_full, F3Add, rd_full, OpcOp);
      end else if (rd_full == RegZero) begin  // C.EBREAK
        q2_reg = InstrEbreak;
      end else begin  // C.JALR
        q2_reg = fmt_i(12'd0, rd_full, F3Add, RegRa, OpcJalr);
      end
    end
  end

  always_comb begin
    q2_instr   = '0;
    q2_illegal = 1'b0;
    case (funct3)
      3'b000: begin  // C.SLLI
        q2_instr   = fmt_r(F7Zero, shamt[4:0], rd_full, F3Sll, rd_full, OpcOpImm);
        q2_illegal = shamt[5];
      end
      3'b010: begin  // C.LWSP
        q2_instr   = fmt_i(lwsp_uimm, RegSp, F3Word, rd_full, OpcLoad);
        q2_illegal = (rd_full == RegZero);
      end
      3'b011:  q2_instr = fmt_i(lwsp_uimm, RegSp, F3Word, rd_full, OpcLoadFp);  // C.FLWSP
      3'b100: begin
        q2_instr   = q2_reg;
        q2_illegal = q2_reg_ill;
      end
      3'b110:  q2_instr = fmt_s(swsp_uimm, rs2_full, RegSp, F3Word, OpcStore);  // C.SWSP
      3'b111:  q2_instr = fmt_s(swsp_uimm, rs2_full, RegSp, F3Word, OpcStoreFp);  // C.FSWSP
      default: q2_illegal = 1'b1;  // C.FLDSP, C.FSDSP
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Quadrant select; an illegal encoding gives the all-zero word
  // -----------------------------------------------------------------------------------------------
  logic [31:0] sel_instr;
  logic        sel_illegal;

  always_comb begin
    unique case (quad)
      QuadC0: begin
        sel_instr   = q0_instr;
        sel_illegal = q0_illegal;
      end
      QuadC1: begin
        sel_instr   = q1_instr;
        sel_illegal = q1_illegal;
      end
      QuadC2: begin
        sel_instr   = q2_instr;
        sel_illegal = q2_illegal;
      end
      2'b11: begin  // not an RVC parcel
        sel_instr   = '0;
        sel_illegal = 1'b1;
      end
    endcase
  end

  assign instr_o = sel_illegal ? 32'd0 : sel_instr;

  // -----------------------------------------------------------------------------------------------
  // Assertions: a legal expansion is never the all-zero word (its opcode bits [1:0] are 11).
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (!sel_illegal) begin
      a_legal_nonzero :
      assert (sel_instr[1:0] == 2'b11)
      else $error("od_rvc_expand: legal expansion without a 32-bit opcode");
    end
  end
`endif

endmodule
