// od_decode: decoder of one instruction of the D bundle (RV32IMC after RVC expansion, Zicsr,
// Zifencei and the Omaha-DSP extension of doc/isa.rst, the latter in od_decode_ext); od_core
// instantiates one per bundle position.
// Function: combinational. Produces od_dec_t: class and slot constraints, GPR sources and
// destinations, immediate, unit operation, LSU request fields, CSR access, predicate and branch-
// file fields, address-register and accumulator sets. Every encoding not listed in doc/isa.rst,
// every reserved field value and every nonzero "0" field raises illegal instruction with the
// instruction bits in mtval (the 16 raw bits for RVC). Classes whose unit is not built decode as
// illegal through the DEC_EN_* enables of od_dec_pkg. F instructions (FLW and FSW included) are
// illegal while mstatus.FS is Off (fs_off_i), and those with a dynamic rounding mode while frm
// holds a reserved value (frm_i 5 to 7); both inputs are registers changed only by serializing
// CSR writes.
// Exceptions found here (instruction access fault, illegal instruction, ECALL, EBREAK) mark the
// instruction serializing: it issues alone into an empty pipeline and traps at W, so a fetch
// fault on a path that a mispredict or trap discards never traps. dec_pre_o is the record
// before that override, for logic that applies the exception itself later in the path.
// Latency: none (D stage). Handshakes: none.
module od_decode
  import od_pkg::*;
  import od_dec_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Instruction from the align unit
    /* verilator lint_off UNUSEDSIGNAL */  // pred_target is checked by the branch unit in E1
    input  od_inst_t       inst_i,    // one bundle position (RVC already expanded)
    /* verilator lint_on UNUSEDSIGNAL */
    // Processor state
    input  logic           umode_i,   // current privilege is user mode
    input  logic           fs_off_i,  // mstatus.FS is Off: F instructions are illegal
    input  logic     [2:0] frm_i,     // committed frm (dynamic rounding mode)
    // Decoded instruction
    output od_dec_t        dec_o,     // decoded record
    output od_dec_t        dec_pre_o  // the same before the exception override (exc fields 0)
);

  import od_isa_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks (the decoder uses no configuration field; Cfg is kept for uniformity)
  // -----------------------------------------------------------------------------------------------
  if (Cfg.fq_lines != 32'd4) begin : g_check_cfg
    $error("od_decode: unsupported configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Fields and immediates
  // -----------------------------------------------------------------------------------------------
  logic     [31:0] ins;
  logic     [ 6:0] opc;
  logic     [ 2:0] f3;
  logic     [ 1:0] f2;
  logic     [ 6:0] f7;
  reg_idx_t        f_rd;
  reg_idx_t        f_rs1;
  reg_idx_t        f_rs2;
  logic     [ 4:0] fld_pred;
  word_t           imm_i;
  word_t           imm_s;
  word_t           imm_b;
  word_t           imm_u;
  word_t           imm_j;

  assign ins      = inst_i.instr;
  assign opc      = ins[6:0];
  assign f3       = ins[14:12];
  assign f2       = ins[26:25];
  assign f7       = ins[31:25];
  assign f_rd     = ins[11:7];
  assign f_rs1    = ins[19:15];
  assign f_rs2    = ins[24:20];
  assign fld_pred = ins[31:27];
  assign imm_i    = {{20{ins[31]}}, ins[31:20]};
  assign imm_s    = {{20{ins[31]}}, ins[31:25], ins[11:7]};
  assign imm_b    = {{19{ins[31]}}, ins[31], ins[7], ins[30:25], ins[11:8], 1'b0};
  assign imm_u    = {ins[31:12], 12'b0};
  assign imm_j    = {{11{ins[31]}}, ins[31], ins[19:12], ins[20], ins[30:21], 1'b0};

  // -----------------------------------------------------------------------------------------------
  // Base ISA: OP, OP-IMM, LUI, AUIPC
  // -----------------------------------------------------------------------------------------------
  od_dec_t dec_int;
  logic    ill_int;

  always_comb begin : p_int
    dec_int = '0;
    ill_int = 1'b0;
    case (opc)
      OPC_LUI:   dec_int = with_rd(alu_rec(ALU_PASSB, OPA_ZERO, OPB_IMM, 1'b0, 1'b0, imm_u), f_rd);
      OPC_AUIPC: dec_int = with_rd(alu_rec(ALU_ADD, OPA_PC, OPB_IMM, 1'b0, 1'b0, imm_u), f_rd);
      OPC_OP_IMM: begin
        dec_int = with_rd(alu_rec(ALU_ADD, OPA_RS, OPB_IMM, 1'b1, 1'b0, imm_i), f_rd);
        case (f3)
          3'b000: dec_int.alu_op = ALU_ADD;
          3'b010: dec_int.alu_op = ALU_SLT;
          3'b011: dec_int.alu_op = ALU_SLTU;
          3'b100: dec_int.alu_op = ALU_XOR;
          3'b110: dec_int.alu_op = ALU_OR;
          3'b111: dec_int.alu_op = ALU_AND;
          3'b001: begin
            dec_int.alu_op = ALU_SLL;
            ill_int        = (f7 != 7'b0000000);
          end
          default: begin  // 3'b101
            dec_int.alu_op = ins[30] ? ALU_SRA : ALU_SRL;
            ill_int        = ({f7[6], f7[4:0]} != 6'b0);
          end
        endcase
      end
      default: begin  // OPC_OP
        dec_int = with_rd(alu_rec(ALU_ADD, OPA_RS, OPB_RS, 1'b1, 1'b1, '0), f_rd);
        if (f7 == 7'b0000001) begin
          // M extension: MUL* in the two-stage multiplier, DIV/REM in the iterative divider
          dec_int.slot0_ok = 1'b0;
          dec_int.unit     = f3[2] ? UNIT_DIV : UNIT_MUL;
          dec_int.late     = ~f3[2];
          dec_int.no_pair  = f3[2];
          dec_int.mul_op   = od_mul_op_e'(f3[1:0]);
          dec_int.div_op   = od_div_op_e'(f3[1:0]);
        end else if (f7 == 7'b0000000) begin
          case (f3)
            3'b000:  dec_int.alu_op = ALU_ADD;
            3'b001:  dec_int.alu_op = ALU_SLL;
            3'b010:  dec_int.alu_op = ALU_SLT;
            3'b011:  dec_int.alu_op = ALU_SLTU;
            3'b100:  dec_int.alu_op = ALU_XOR;
            3'b101:  dec_int.alu_op = ALU_SRL;
            3'b110:  dec_int.alu_op = ALU_OR;
            default: dec_int.alu_op = ALU_AND;
          endcase
        end else if ((f7 == 7'b0100000) && (f3 == 3'b000)) begin
          dec_int.alu_op = ALU_SUB;
        end else if ((f7 == 7'b0100000) && (f3 == 3'b101)) begin
          dec_int.alu_op = ALU_SRA;
        end else begin
          ill_int = 1'b1;
        end
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Base ISA: control transfer, loads, stores
  // -----------------------------------------------------------------------------------------------
  od_dec_t dec_ctl;
  logic    ill_ctl;
  logic    rd_link;
  logic    rs1_link;

  assign rd_link  = (f_rd == 5'd1) || (f_rd == 5'd5);
  assign rs1_link = (f_rs1 == 5'd1) || (f_rs1 == 5'd5);

  always_comb begin : p_ctl
    dec_ctl          = '0;
    ill_ctl          = 1'b0;
    dec_ctl.slot0_ok = 1'b1;
    case (opc)
      OPC_JAL: begin
        dec_ctl         = with_rd(dec_ctl, f_rd);
        dec_ctl.unit    = UNIT_BR;
        dec_ctl.cf      = 1'b1;
        dec_ctl.br_op   = BR_JAL;
        dec_ctl.cf_kind = rd_link ? CF_CALL : CF_JAL;
        dec_ctl.imm     = imm_j;
      end
      OPC_JALR: begin
        dec_ctl       = with_rd(dec_ctl, f_rd);
        dec_ctl.unit  = UNIT_BR;
        dec_ctl.cf    = 1'b1;
        dec_ctl.br_op = BR_JALR;
        dec_ctl.ra_en = 1'b1;
        dec_ctl.imm   = imm_i;
        ill_ctl       = (f3 != 3'b000);
        if (rd_link) begin
          dec_ctl.cf_kind = CF_CALL;
        end else if ((f_rd == 5'd0) && rs1_link) begin
          dec_ctl.cf_kind = CF_RET;
        end else begin
          dec_ctl.cf_kind = CF_JALR;
        end
      end
      OPC_BRANCH: begin
        dec_ctl.unit    = UNIT_NONE;
        dec_ctl.cf      = 1'b1;
        dec_ctl.cf_kind = CF_BRANCH;
        dec_ctl.ra_en   = 1'b1;
        dec_ctl.rb_en   = 1'b1;
        dec_ctl.imm     = imm_b;
        case (f3)
          3'b000:  dec_ctl.br_op = BR_BEQ;
          3'b001:  dec_ctl.br_op = BR_BNE;
          3'b100:  dec_ctl.br_op = BR_BLT;
          3'b101:  dec_ctl.br_op = BR_BGE;
          3'b110:  dec_ctl.br_op = BR_BLTU;
          3'b111:  dec_ctl.br_op = BR_BGEU;
          default: ill_ctl = 1'b1;
        endcase
      end
      OPC_LOAD: begin
        dec_ctl          = with_rd(dec_ctl, f_rd);
        dec_ctl.unit     = UNIT_LSU;
        dec_ctl.late     = 1'b1;
        dec_ctl.lsu_op   = LSU_LOAD;
        dec_ctl.lsu_size = f3[1:0];
        dec_ctl.lsu_uns  = f3[2];
        dec_ctl.ra_en    = 1'b1;
        dec_ctl.imm      = imm_i;
        ill_ctl          = (f3[1:0] == 2'b11) || (f3 == 3'b110);
      end
      default: begin  // OPC_STORE
        dec_ctl.unit     = UNIT_NONE;
        dec_ctl.lsu_op   = LSU_STORE;
        dec_ctl.lsu_size = f3[1:0];
        dec_ctl.ra_en    = 1'b1;
        dec_ctl.rb_en    = 1'b1;
        dec_ctl.imm      = imm_s;
        ill_ctl          = f3[2] || (f3[1:0] == 2'b11);
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Base ISA: MISC-MEM and SYSTEM (all serializing, slot 0)
  // -----------------------------------------------------------------------------------------------
  localparam logic [31:0] INSN_ECALL = 32'h0000_0073;
  localparam logic [31:0] INSN_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INSN_MRET = 32'h3020_0073;
  localparam logic [31:0] INSN_WFI = 32'h1050_0073;

  od_dec_t dec_sys;
  logic    ill_sys;
  logic    sys_ecall;
  logic    sys_ebreak;

  always_comb begin : p_sys
    dec_sys          = '0;
    ill_sys          = 1'b0;
    sys_ecall        = 1'b0;
    sys_ebreak       = 1'b0;
    dec_sys.slot0_ok = 1'b1;
    dec_sys.serial   = 1'b1;
    if (opc == OPC_MISC_MEM) begin
      // FENCE and FENCE.I ignore their reserved fields (base ISA forward compatibility)
      dec_sys.lsu_op = LSU_FENCE;
      dec_sys.fencei = (f3 == 3'b001);
      ill_sys        = (f3[2:1] != 2'b00);
    end else if (f3 == 3'b000) begin
      sys_ecall = (ins == INSN_ECALL);
      sys_ebreak = (ins == INSN_EBREAK);
      dec_sys.mret = (ins == INSN_MRET);
      dec_sys.wfi = (ins == INSN_WFI);
      ill_sys = ~(sys_ecall | sys_ebreak | dec_sys.mret | dec_sys.wfi) | (dec_sys.mret & umode_i);
    end else begin
      // Zicsr: CSRRW/S/C and the uimm forms; the source is operand A (rs1 or uimm)
      dec_sys          = with_rd(dec_sys, f_rd);
      dec_sys.unit     = UNIT_CSR;
      dec_sys.csr_addr = ins[31:20];
      dec_sys.csr_op   = od_csr_op_e'(f3[1:0]);
      dec_sys.opa_sel  = f3[2] ? OPA_IMM : OPA_RS;
      dec_sys.ra_en    = ~f3[2];
      dec_sys.imm      = {27'b0, f_rs1};
      dec_sys.csr_we   = (f3[1:0] == 2'b01) || (f_rs1 != 5'd0);
      ill_sys          = (f3 == 3'b100);
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Extension (custom opcodes)
  // -----------------------------------------------------------------------------------------------
  od_dec_t dec_ext;
  logic    ill_ext;
  logic    ext_has_pr;
  logic    ext_pr_acc;

  od_decode_ext #(
      .Cfg(Cfg)
  ) u_ext (
      .ins_i   (ins),
      .fs_off_i(fs_off_i),
      .frm_i   (frm_i),
      .dec_o   (dec_ext),
      .ill_o   (ill_ext),
      .has_pr_o(ext_has_pr),
      .pr_acc_o(ext_pr_acc)
  );

  // -----------------------------------------------------------------------------------------------
  // F extension: legality, FPR sources and destination (od_fpu in slot 1, FLW/FSW in slot 0)
  // -----------------------------------------------------------------------------------------------
  logic                         ill_fp;
  logic                   [2:0] fp_rm;
  logic                         fp_rm_ok;
  logic                         fp_dyn_bad;  // DYN rounding mode while frm is reserved
  od_fpu_pkg::od_fpu_op_e       fp_opn;
  od_dec_t                      dec_fpu;

  assign fp_rm      = f3;
  assign fp_rm_ok   = (fp_rm <= 3'b100) || (fp_rm == 3'b111);
  assign fp_opn     = od_fpu_pkg::fpu_op_from_instr(ins);
  assign fp_dyn_bad = od_fpu_pkg::fpu_uses_rm(fp_opn) && (fp_rm == 3'b111) && (frm_i > 3'b100);

  // FPU operation: operand a from the GPR file for FCVT.S.W(U) and FMV.W.X, else FPR rs1; GPR
  // results are late (end of E2, like MUL); FDIV and FSQRT hold E1 and issue without a partner
  always_comb begin : p_fpu
    dec_fpu          = '0;
    dec_fpu.slot1_ok = 1'b1;
    dec_fpu.unit     = UNIT_FPU;
    dec_fpu.fp_op    = 1'b1;
    dec_fpu.fpu_op   = fp_opn;
    dec_fpu.no_pair  = od_fpu_pkg::fpu_is_ds(fp_opn);
    dec_fpu.ra_en    = od_fpu_pkg::fpu_src_gpr(fp_opn);
    dec_fpu.fa_en    = !od_fpu_pkg::fpu_src_gpr(fp_opn);
    dec_fpu.fa       = f_rs1;
    dec_fpu.fb_en    = od_fpu_pkg::fpu_reads_b(fp_opn);
    dec_fpu.fb       = f_rs2;
    dec_fpu.fc_en    = od_fpu_pkg::fpu_reads_c(fp_opn);
    dec_fpu.fc       = ins[31:27];
    if (od_fpu_pkg::fpu_dst_gpr(fp_opn)) begin
      dec_fpu      = with_rd(dec_fpu, f_rd);
      dec_fpu.late = 1'b1;
    end else begin
      dec_fpu.frd_we = 1'b1;
      dec_fpu.frd    = f_rd;
    end
  end

  always_comb begin : p_fp
    ill_fp = 1'b0;
    case (opc)
      OPC_LOAD_FP, OPC_STORE_FP:                ill_fp = (f3 != 3'b010);
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: ill_fp = (f2 != 2'b00) || !fp_rm_ok;
      default: begin  // OPC_OP_FP
        case (f7)
          7'b0000000, 7'b0000100, 7'b0001000, 7'b0001100: ill_fp = !fp_rm_ok;
          7'b0101100: ill_fp = !fp_rm_ok || (f_rs2 != 5'd0);
          7'b0010000: ill_fp = (f3 > 3'b010);
          7'b0010100: ill_fp = (f3 > 3'b001);
          7'b1010000: ill_fp = (f3 > 3'b010);
          7'b1100000, 7'b1101000: ill_fp = !fp_rm_ok || (f_rs2 > 5'd1);
          7'b1110000: ill_fp = (f_rs2 != 5'd0) || (f3 > 3'b001);
          7'b1111000: ill_fp = (f_rs2 != 5'd0) || (f3 != 3'b000);
          default: ill_fp = 1'b1;
        endcase
      end
    endcase
    ill_fp = ill_fp || fs_off_i || !DEC_EN_FP;
    if ((opc != OPC_LOAD_FP) && (opc != OPC_STORE_FP)) begin
      ill_fp = ill_fp || fp_dyn_bad;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Selection by major opcode
  // -----------------------------------------------------------------------------------------------
  od_dec_t dec_sel;
  logic    ill_sel;
  logic    is_ext;  // extension instruction: the predicate field applies
  logic    has_pr;  // the instruction has a predicate register (dynamic conditions legal)
  logic    pr_acc;  // the predicate register is an accumulator

  always_comb begin : p_select
    dec_sel = '0;
    ill_sel = 1'b0;
    is_ext  = 1'b0;
    has_pr  = 1'b0;
    pr_acc  = 1'b0;
    case (opc)
      OPC_LUI, OPC_AUIPC, OPC_OP_IMM, OPC_OP: begin
        dec_sel = dec_int;
        ill_sel = ill_int;
      end
      OPC_JAL, OPC_JALR, OPC_BRANCH, OPC_LOAD, OPC_STORE: begin
        dec_sel = dec_ctl;
        ill_sel = ill_ctl;
      end
      OPC_MISC_MEM, OPC_SYSTEM: begin
        dec_sel = dec_sys;
        ill_sel = ill_sys;
      end
      OPC_CUSTOM0, OPC_CUSTOM1, OPC_CUSTOM2, OPC_CUSTOM3: begin
        dec_sel = dec_ext;
        ill_sel = ill_ext;
        is_ext  = 1'b1;
        has_pr  = ext_has_pr;
        pr_acc  = ext_pr_acc;
      end
      OPC_LOAD_FP, OPC_STORE_FP: begin
        // FLW/FSW are slot-0 word accesses of the LSU: FLW writes FPR rd at W (a late writer
        // of the FPR tracker), FSW takes its store data from FPR rs2
        dec_sel          = '0;
        dec_sel.slot0_ok = 1'b1;
        dec_sel.unit     = (opc == OPC_LOAD_FP) ? UNIT_LSU : UNIT_NONE;
        dec_sel.lsu_op   = (opc == OPC_LOAD_FP) ? LSU_LOAD : LSU_STORE;
        dec_sel.lsu_size = 2'd2;
        dec_sel.lsu_fp   = 1'b1;
        dec_sel.ra_en    = 1'b1;
        dec_sel.imm      = (opc == OPC_LOAD_FP) ? imm_i : imm_s;
        dec_sel.fp_op    = 1'b1;
        dec_sel.frd_we   = (opc == OPC_LOAD_FP);
        dec_sel.frd      = f_rd;
        dec_sel.fb_en    = (opc == OPC_STORE_FP);
        dec_sel.fb       = f_rs2;
        ill_sel          = ill_fp;
      end
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD, OPC_OP_FP: begin
        dec_sel = dec_fpu;
        ill_sel = ill_fp;
      end
      default: ill_sel = 1'b1;
    endcase
    // register sources sit in the standard rs1/rs2 fields except for the AR loads and stores
    if (opc != OPC_CUSTOM2) begin
      dec_sel.ra = f_rs1;
      dec_sel.rb = f_rs2;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Predicate field of extension instructions
  // -----------------------------------------------------------------------------------------------
  logic pred_static;
  logic pred_dyn;
  logic pred_bad;

  assign pred_static = is_ext & fld_pred[4];
  assign pred_dyn = is_ext & ~fld_pred[4] & (fld_pred[2:0] != 3'd0);
  // 01000 and 0n101..0n111 are reserved; a dynamic condition needs a predicate register
  assign pred_bad    = is_ext & ~fld_pred[4] &
                       (((fld_pred[2:0] == 3'd0) & fld_pred[3]) | (fld_pred[2:0] > DCOND_P) |
                        (pred_dyn & ~has_pr));

  // -----------------------------------------------------------------------------------------------
  // Exceptions and the final record
  // -----------------------------------------------------------------------------------------------
  logic  illegal;
  logic  fetch_fault;
  word_t pc_upper;

  assign illegal     = ill_sel | pred_bad | (ins[1:0] != 2'b11);
  assign fetch_fault = (inst_i.fault != FETCH_OK);
  // the upper half of a straddling instruction is at pc + 2 (the next fetch line)
  assign pc_upper    = inst_i.pc + 32'd2;

  always_comb begin : p_final
    dec_o          = dec_sel;
    dec_o.valid    = inst_i.valid;
    dec_o.pred     = is_ext ? fld_pred : PRED_ALWAYS;
    dec_o.pred_dyn = pred_dyn;
    dec_o.pred_acc = pred_dyn & pr_acc;
    // GPR predicate registers are rd; an accumulator one comes from od_decode_ext (the real
    // accumulator of a complex MAC's pair is not [8:7])
    dec_o.pred_reg = pr_acc ? dec_sel.pred_reg : f_rd;
    if (pred_static) begin
      dec_o.sf_rd = dec_sel.sf_rd | (sf_bit(fld_pred[2:0]));
    end
    // a non-control-flow instruction predicted taken (stale BTB entry) that fetch did not mark
    // as a hardware-loop back edge commits and then refetches its sequential successor
    dec_o.badpred = inst_i.pred_taken & ~dec_sel.cf & (inst_i.loop_end == 2'b00);
    dec_pre_o     = dec_o;
    if (fetch_fault | illegal | sys_ecall | sys_ebreak) begin
      // the instruction does nothing but trap at W
      dec_o          = '0;
      dec_o.valid    = inst_i.valid;
      dec_o.slot0_ok = 1'b1;
      dec_o.serial   = 1'b1;
      dec_o.exc      = 1'b1;
      if (fetch_fault) begin
        dec_o.exc_cause = EXC_INSTR_ACCESS;
        dec_o.exc_tval  = inst_i.fault_upper ? pc_upper : inst_i.pc;
      end else if (illegal) begin
        dec_o.exc_cause = EXC_ILLEGAL;
        dec_o.exc_tval  = inst_i.rvc ? {16'b0, inst_i.raw[15:0]} : inst_i.raw;
      end else if (sys_ecall) begin
        dec_o.exc_cause = umode_i ? EXC_ECALL_U : EXC_ECALL_M;
        dec_o.exc_tval  = '0;
      end else begin
        dec_o.exc_cause = EXC_BREAKPOINT;
        dec_o.exc_tval  = inst_i.pc;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin : p_assert
    if (inst_i.valid) begin
      assert final (dec_o.slot0_ok | dec_o.slot1_ok)
      else $error("od_decode: instruction has no slot");
      assert final (!(dec_o.serial && !dec_o.slot0_ok))
      else $error("od_decode: serializing instruction must run in slot 0");
      assert final (!(dec_o.exc && (dec_o.rd_we || dec_o.rd2_we || dec_o.sf_we || dec_o.frd_we ||
                              (dec_o.lsu_op != LSU_NONE))))
      else $error("od_decode: excepting instruction has side effects");
      assert final (!(dec_o.rd2_we && dec_o.rd_we && (dec_o.rd == dec_o.rd2)))
      else $error("od_decode: two writes to one register");
    end
  end

  // One class per instruction and the slot, pairing and serializing rules of the classes
  // (doc/core.rst, Decode, Issue and steering). FENCE.I is not a class of its own: it is an
  // LSU operation (the store-buffer drain) with its refetch flag.
  logic [8:0] dec_class;  // LSU, control flow, MUL/DIV, CSR, MAC, FPU, MRET/WFI, loop setup, LBCTL

  assign dec_class = {
    dec_o.lsu_op != LSU_NONE,
    dec_o.cf,
    (dec_o.unit == UNIT_MUL) || (dec_o.unit == UNIT_DIV),
    dec_o.unit == UNIT_CSR,
    dec_o.unit == UNIT_MAC,
    dec_o.unit == UNIT_FPU,
    dec_o.mret || dec_o.wfi,
    dec_o.lp_setup,
    dec_o.lbctl
  };

  always_comb begin : p_assert_class
    if (inst_i.valid) begin
      a_dec_one_class :
      assert final ((dec_class & (dec_class - 9'd1)) == '0)
      else $error("od_decode: instruction of more than one class (%b)", dec_class);
      a_dec_lsu_unit :
      assert final ((dec_o.unit != UNIT_LSU) || (dec_o.lsu_op != LSU_NONE))
      else $error("od_decode: LSU unit without an LSU operation");
      // The branch unit's result (the JAL/JALR link) only for a control transfer
      a_dec_br_unit :
      assert final ((dec_o.unit != UNIT_BR) || dec_o.cf)
      else $error("od_decode: branch-unit result without a control transfer");
      a_dec_slot0_only :
      assert final (!((dec_o.lsu_op != LSU_NONE) || dec_o.cf || dec_o.serial || dec_o.lp_setup)
                    || !dec_o.slot1_ok)
      else $error("od_decode: slot-0 class allowed in slot 1");
      a_dec_slot1_only :
      assert final (!((dec_o.unit == UNIT_MAC) || (dec_o.unit == UNIT_FPU)) || !dec_o.slot0_ok)
      else $error("od_decode: slot-1 class allowed in slot 0");
      a_dec_serial :
      assert final (!((dec_o.unit == UNIT_CSR) || dec_o.mret || dec_o.wfi || dec_o.fencei ||
                      dec_o.lbctl || dec_o.exc) || dec_o.serial)
      else $error("od_decode: serializing class not marked serializing");
      a_dec_no_pair :
      assert final (!((dec_o.unit == UNIT_DIV) || dec_o.lp_setup) || dec_o.no_pair)
      else $error("od_decode: DIV or loop setup allowed to pair");
      // An excepting (illegal, faulting, ECALL, EBREAK) instruction is never paired: serializing,
      // slot 0 only, no unit and no class
      a_dec_exc_alone :
      assert final (!dec_o.exc || (dec_o.serial && dec_o.slot0_ok && !dec_o.slot1_ok &&
                                   (dec_o.unit == UNIT_NONE) && (dec_class == '0)))
      else $error("od_decode: excepting instruction may pair or has a class");
    end
  end
`endif

endmodule
