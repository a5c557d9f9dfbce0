// od_decode_ext: decoder of the Omaha-DSP extension in the custom opcodes (doc/isa.rst): SIMD
// ALU (custom-0), dual X/Y load (custom-1), address-register loads and stores (custom-2),
// compares, flag logic, BRF, loop setup, address-register control, MAC and accumulator
// operations (custom-3). The BF16 operations of custom-0 (f3 = 101, f2 != 00) are FP class for
// the FPU in slot 1: illegal without Cfg.bf16_en, while mstatus.FS is Off (fs_off_i) and while
// frm holds 5, 6 or 7 (frm_i); both inputs are registers changed only by serializing
// instructions.
// Function: combinational, used by od_decode for one bundle position. Produces the decoded
// record without the predicate and exception fields (od_decode adds them), the illegal flag for
// every reserved encoding and nonzero "0" field of the formats, whether the instruction has a
// predicate register (dynamic predicates legal) and whether that register is an accumulator.
// Classes whose unit is not built are illegal through the DEC_EN_* enables of od_dec_pkg.
// Latency: none (D stage). Handshakes: none.
module od_decode_ext
  import od_pkg::*;
  import od_dec_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Instruction (32-bit form, custom opcode)
    input  logic    [31:0] ins_i,     // instruction bits
    // FP state for the BF16 operations
    input  logic           fs_off_i,  // mstatus.FS is Off: FP instructions are illegal
    input  logic    [ 2:0] frm_i,     // committed frm (the BF16 operations round by it)
    // Decoded extension instruction
    output od_dec_t        dec_o,     // record (predicate and exception fields zero)
    output logic           ill_o,     // reserved encoding or field, or class not enabled
    output logic           has_pr_o,  // the instruction has a predicate register
    output logic           pr_acc_o   // the predicate register is an accumulator
);

  import od_isa_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks (the decoder reads Cfg.cmac_en and Cfg.bf16_en; the other fields are checked
  // for uniformity)
  // -----------------------------------------------------------------------------------------------
  if (Cfg.fq_lines != 32'd4) begin : g_check_cfg
    $error("od_decode_ext: unsupported configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Fields
  // -----------------------------------------------------------------------------------------------
  logic     [31:0] ins;
  logic     [ 6:0] opc;
  logic     [ 2:0] f3;
  logic     [ 1:0] f2;
  reg_idx_t        f_rd;
  reg_idx_t        f_rs1;
  reg_idx_t        f_rs2;
  logic     [ 4:0] fld_pred;

  assign ins      = ins_i;
  assign opc      = ins[6:0];
  assign f3       = ins[14:12];
  assign f2       = ins[26:25];
  assign f_rd     = ins[11:7];
  assign f_rs1    = ins[19:15];
  assign f_rs2    = ins[24:20];
  assign fld_pred = ins[31:27];

  // -----------------------------------------------------------------------------------------------
  // custom-0: SIMD ALU (either slot; predicate register rd)
  // -----------------------------------------------------------------------------------------------
  od_dec_t dec_c0;
  logic    ill_c0;

  always_comb begin : p_c0
    dec_c0 = with_rd(alu_rec(ALU_ADD16, OPA_RS, OPB_RS, 1'b1, 1'b1, '0), f_rd);
    ill_c0 = 1'b0;
    case (f3)
      C0_ARITH16: dec_c0.alu_op = alu_plus(ALU_ADD16, {1'b0, f2});
      C0_ARITH8:  dec_c0.alu_op = alu_plus(ALU_ADD8, {1'b0, f2});
      C0_MINMAX:  dec_c0.alu_op = alu_plus(ALU_MIN16, {1'b0, f2});
      C0_PACKSH:  dec_c0.alu_op = alu_plus(ALU_PKLL16, {1'b0, f2});
      C0_BITFLD: begin
        dec_c0.alu_op = alu_plus(ALU_BFEXT, {1'b0, f2});
        ill_c0        = (f2 == 2'b11);
      end
      C0_UNARY: begin
        dec_c0.rb_en = 1'b0;
        ill_c0       = (f2 != 2'b00) || (f_rs2 > C0U_SWAP16);
        case (f_rs2)
          C0U_ABS16:   dec_c0.alu_op = ALU_ABS16;
          C0U_ABS8:    dec_c0.alu_op = ALU_ABS8;
          C0U_ABS:     dec_c0.alu_op = ALU_ABS;
          C0U_CLS:     dec_c0.alu_op = ALU_CLS;
          C0U_CLS16:   dec_c0.alu_op = ALU_CLS16;
          C0U_UNPKL8:  dec_c0.alu_op = ALU_UNPKL8;
          C0U_UNPKH8:  dec_c0.alu_op = ALU_UNPKH8;
          C0U_UNPKL8U: dec_c0.alu_op = ALU_UNPKL8U;
          C0U_UNPKH8U: dec_c0.alu_op = ALU_UNPKH8U;
          default:     dec_c0.alu_op = ALU_SWAP16;
        endcase
      end
      C0_SHIFTI: begin
        dec_c0.rb_en   = 1'b0;
        dec_c0.opb_sel = OPB_IMM;
        dec_c0.imm     = {27'b0, f_rs2};
        ill_c0         = (f2 != 2'b11) && ins[24];
        case (f2)
          2'b00:   dec_c0.alu_op = ALU_SLL16;
          2'b01:   dec_c0.alu_op = ALU_SRA16;
          2'b10:   dec_c0.alu_op = ALU_SRAR16;
          default: dec_c0.alu_op = ALU_SRAR;
        endcase
      end
      default: begin  // C0_CLIPQ
        dec_c0.rb_en   = 1'b0;
        dec_c0.opb_sel = OPB_IMM;
        dec_c0.imm     = {27'b0, f_rs2};
        dec_c0.alu_op  = alu_plus(ALU_CLIP, {1'b0, f2});
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // custom-0 BF16 operations (FP class, slot 1): BFDOT reads GPRs rs1, rs2 and FPR rd (operand c)
  // and writes FPR rd; BFCVT.BF16.S reads FPRs rs1, rs2 and writes GPR rd (late, predicate
  // register rd); BFCVT.S.BF16 reads GPR rs1 and writes FPR rd. BFDOT and BFCVT.S.BF16 allow
  // static predicates only.
  // -----------------------------------------------------------------------------------------------
  od_dec_t                dec_bf;
  logic                   ill_bf;
  logic                   bf_has_pr;
  logic                   is_bf;  // custom-0 f3 = 101 with f2 != 00
  od_fpu_pkg::od_fpu_op_e bf_op;

  assign is_bf = (opc == OPC_CUSTOM0) && (f3 == C0_UNARY) && (f2 != 2'b00);
  assign bf_op = od_fpu_pkg::fpu_op_from_instr(ins);

  always_comb begin : p_bf
    dec_bf          = '0;
    dec_bf.slot1_ok = 1'b1;
    dec_bf.unit     = UNIT_FPU;
    dec_bf.fp_op    = 1'b1;
    dec_bf.fpu_op   = bf_op;
    bf_has_pr       = 1'b0;
    ill_bf          = !Cfg.bf16_en || fs_off_i || (frm_i > 3'b100) || !DEC_EN_FP;
    case (f2)
      C0B_BFDOT: begin
        dec_bf.ra_en  = 1'b1;
        dec_bf.rb_en  = 1'b1;
        dec_bf.fc_en  = 1'b1;
        dec_bf.fc     = f_rd;
        dec_bf.frd_we = 1'b1;
        dec_bf.frd    = f_rd;
      end
      C0B_BFCVT_BS: begin
        bf_has_pr    = 1'b1;
        dec_bf       = with_rd(dec_bf, f_rd);
        dec_bf.late  = 1'b1;
        dec_bf.fa_en = 1'b1;
        dec_bf.fa    = f_rs1;
        dec_bf.fb_en = 1'b1;
        dec_bf.fb    = f_rs2;
      end
      default: begin  // C0B_BFCVT_SB
        dec_bf.ra_en  = 1'b1;
        dec_bf.frd_we = 1'b1;
        dec_bf.frd    = f_rd;
        ill_bf        = ill_bf || (f_rs2 > 5'd1);
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // custom-1 dual X/Y load and custom-2 address-register loads and stores (slot 0)
  // -----------------------------------------------------------------------------------------------
  od_dec_t       dec_mem;
  logic          ill_mem;
  logic          mem_has_pr;  // the instruction has a predicate register (loads)
  logic    [2:0] am_mode;
  logic          am_store;
  logic    [5:0] am_off;  // 6-bit signed element offset
  word_t         am_off_sext;

  assign am_mode     = f_ar_mode(ins);
  assign am_store    = (f3 == C2_SB) || (f3 == C2_SH) || (f3 == C2_SW);
  assign am_off      = am_store ? {ins[26], ins[11:7]} : {ins[26], ins[24:20]};
  assign am_off_sext = {{26{am_off[5]}}, am_off};

  always_comb begin : p_mem
    dec_mem             = '0;
    ill_mem             = 1'b0;
    mem_has_pr          = 1'b1;
    dec_mem.slot0_ok    = 1'b1;
    dec_mem.lsu_ar_form = 1'b1;
    if (opc == OPC_CUSTOM1) begin
      // dual load: rd_x = mem32[a_x], rd_y = mem32[a_y], both post-modified by m
      dec_mem = with_rd(dec_mem, f_rd);
      dec_mem.unit = UNIT_LSU;
      dec_mem.late = 1'b1;
      dec_mem.lsu_op = LSU_DUAL;
      dec_mem.lsu_size = 2'd2;
      dec_mem.lsu_amode = AM_POSTM;
      dec_mem.lsu_ar = f_dl_arx(ins);
      dec_mem.lsu_ar_y = f_dl_ary(ins);
      dec_mem.rd2 = f_rs2;
      dec_mem.rd2_we = (f_rs2 != 5'd0);
      dec_mem.ar_rd = ar_bit(f_dl_arx(ins)) | ar_bit(f_dl_ary(ins));
      dec_mem.ar_wr = dec_mem.ar_rd;
      ill_mem = (ins[19:18] != 2'b00) || (f2 != 2'b00) || (f_dl_arx(ins) == f_dl_ary(ins)) ||
          ((f_rd == f_rs2) && (f_rd != 5'd0));
    end else begin
      dec_mem.lsu_op    = am_store ? LSU_STORE : LSU_LOAD;
      dec_mem.lsu_amode = am_mode;
      dec_mem.lsu_ar    = f_ar_idx(ins);
      dec_mem.lsu_uns   = (f3 == C2_LBU) || (f3 == C2_LHU);
      case (f3)
        C2_LB, C2_LBU, C2_SB: dec_mem.lsu_size = 2'd0;
        C2_LH, C2_LHU, C2_SH: dec_mem.lsu_size = 2'd1;
        default:              dec_mem.lsu_size = 2'd2;
      endcase
      // byte offset = element offset scaled by the access size
      dec_mem.imm   = am_off_sext << dec_mem.lsu_size;
      dec_mem.ar_rd = ar_bit(f_ar_idx(ins));
      dec_mem.ar_wr = (am_mode[2] == 1'b0) ? ar_bit(f_ar_idx(ins)) : '0;
      // the index register of IDXR is read on port A, store data on port B
      dec_mem.ra    = am_store ? f_rd : f_rs2;
      dec_mem.ra_en = (am_mode == AM_IDXR);
      dec_mem.rb    = f_rs2;
      dec_mem.rb_en = am_store;
      if (am_store) begin
        mem_has_pr = 1'b0;
      end else begin
        dec_mem      = with_rd(dec_mem, f_rd);
        dec_mem.unit = UNIT_LSU;
        dec_mem.late = 1'b1;
      end
      case (od_amode_e'(am_mode))
        AM_POSTM, AM_PREM:          ill_mem = (am_off != 6'd0);
        AM_IDXR:                    ill_mem = am_off[5];
        AM_POSTI, AM_PREI, AM_IDXI: ill_mem = 1'b0;
        default:                    ill_mem = 1'b1;
      endcase
    end
  end

  // -----------------------------------------------------------------------------------------------
  // custom-3: compares, flag logic, BRF, loop setup, address-register control
  // -----------------------------------------------------------------------------------------------
  od_dec_t        dec_c3;
  logic           ill_c3;
  logic           c3_has_pr;  // the instruction has a GPR predicate register
  logic    [ 3:0] cmp_op4;
  logic    [ 2:0] flog_op3;
  logic    [11:0] lp_off;

  assign cmp_op4 = {ins[26:25], ins[11:10]};
  assign flog_op3 = {ins[25], ins[11:10]};
  assign lp_off   = (f3 == C3_LPSETUP) ? {ins[26:20], ins[11:8], 1'b0} :
                                         {5'b0, ins[26:25], ins[11:8], 1'b0};

  always_comb begin : p_c3
    dec_c3    = '0;
    ill_c3    = 1'b0;
    c3_has_pr = 1'b0;
    case (f3)
      C3_CMP: begin
        dec_c3 = alu_rec(
          ALU_CMPEQ,
          OPA_RS,
          cmp_op4[3] ? OPB_IMM : OPB_RS,
          1'b1,
          ~cmp_op4[3],
          {
            {27{ins[24]}}, ins[24:20]
          }
        );
        dec_c3.sf_we = 1'b1;
        dec_c3.sf_idx = ins[9:7];
        dec_c3.alu_op = alu_plus(ALU_CMPEQ, cmp_op4[2:0]);
        ill_c3 = (cmp_op4[2:1] == 2'b11);
      end
      C3_FLOG: begin
        dec_c3         = alu_rec(ALU_PASSB, OPA_ZERO, OPB_IMM, 1'b0, 1'b0, '0);
        dec_c3.unit    = UNIT_FLOG;
        dec_c3.sf_we   = 1'b1;
        dec_c3.sf_idx  = ins[9:7];
        dec_c3.flog_op = od_flog_op_e'(flog_op3);
        dec_c3.fs1     = ins[17:15];
        dec_c3.fs2     = ins[22:20];
        case (flog_op3)
          FL_SET, FL_CLR: dec_c3.sf_rd = '0;
          FL_MOV:         dec_c3.sf_rd = sf_bit(ins[17:15]);
          default:        dec_c3.sf_rd = (sf_bit(ins[17:15])) | (sf_bit(ins[22:20]));
        endcase
        ill_c3 = ins[26] || (ins[19:18] != 2'b00) || (ins[24:23] != 2'b00);
      end
      C3_BRF: begin
        c3_has_pr       = 1'b1;
        dec_c3.slot0_ok = 1'b1;
        dec_c3.cf       = 1'b1;
        dec_c3.br_op    = BR_BRF;
        dec_c3.cf_kind  = (fld_pred == PRED_ALWAYS) ? CF_JAL : CF_BRANCH;
        dec_c3.imm      = {{19{ins[26]}}, ins[26:15], 1'b0};
      end
      C3_LPSETUP, C3_LPSETUPI: begin
        dec_c3.slot0_ok   = 1'b1;
        // issues alone but does not serialize: it writes the fetch-side loop copy in E1
        dec_c3.no_pair    = 1'b1;
        dec_c3.lp_setup   = 1'b1;
        dec_c3.lp_id      = ins[7];
        dec_c3.lp_cnt_imm = (f3 == C3_LPSETUPI);
        dec_c3.lp_end_off = lp_off;
        dec_c3.ra_en      = (f3 == C3_LPSETUP);
        dec_c3.imm        = {22'b0, ins[24:15]};
        // end <= start (start = pc + 4) is illegal
        ill_c3            = (lp_off <= 12'd4) || !DEC_EN_LOOP;
      end
      C3_ARCTL: begin
        dec_c3.slot0_ok    = 1'b1;
        dec_c3.lsu_ar_form = 1'b1;
        case (f2)
          ARC_WR: begin
            dec_c3.lsu_op     = LSU_ARWR;
            dec_c3.lsu_ar     = ins[9:7];
            dec_c3.lsu_ar_sel = ins[11:10];
            dec_c3.ra_en      = 1'b1;
            dec_c3.ar_wr      = ar_bit(ins[9:7]);
            ill_c3            = (f_rs2 != 5'd0);
          end
          ARC_RD: begin
            c3_has_pr         = 1'b1;
            dec_c3            = with_rd(dec_c3, f_rd);
            dec_c3.unit       = UNIT_LSU;
            dec_c3.late       = 1'b1;
            dec_c3.lsu_op     = LSU_ARRD;
            dec_c3.lsu_ar     = ins[17:15];
            dec_c3.lsu_ar_sel = ins[19:18];
            dec_c3.ar_rd      = ar_bit(ins[17:15]);
            ill_c3            = (f_rs2 != 5'd0);
          end
          ARC_ADDI: begin
            dec_c3.lsu_op = LSU_ARADDI;
            dec_c3.lsu_ar = ins[9:7];
            dec_c3.imm    = {{22{ins[24]}}, ins[24:15]};
            dec_c3.ar_rd  = ar_bit(ins[9:7]);
            dec_c3.ar_wr  = ar_bit(ins[9:7]);
            ill_c3        = (ins[11:10] != 2'b00);
          end
          default: begin  // ARC_LBCTL
            dec_c3.lsu_ar_form = 1'b0;
            dec_c3.serial = 1'b1;
            dec_c3.lbctl = 1'b1;
            dec_c3.imm = {30'b0, ins[21:20]};
            ill_c3 = (f_rd != 5'd0) || (f_rs1 != 5'd0) || (ins[24:22] != 3'b000) || !DEC_EN_LBCTL;
          end
        endcase
      end
      default: ill_c3 = 1'b1;  // MAC and accumulator groups are decoded in p_mac
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // custom-3: MAC and accumulator operations (slot 1)
  // -----------------------------------------------------------------------------------------------
  od_dec_t        dec_mac;
  logic           ill_mac;
  logic           mac_pr_acc;  // predicate register is acc[pr_acc]
  acc_idx_t       mac_acc;
  acc_idx_t       acc_s;
  logic     [3:0] mac_op4;
  logic           mac_dual;
  logic           mac_cmplx;  // CMAC, CMSU, CMUL (and their conjugate forms)
  logic           mac_accum;
  acc_idx_t       mac_re;  // complex MAC: real accumulator acc[2p], p = [8]

  assign mac_acc   = ins[8:7];
  assign acc_s     = ins[16:15];
  assign mac_op4   = {ins[25], ins[11:9]};
  assign mac_dual  = (mac_op4 <= MAC_MULD);
  assign mac_cmplx = (mac_op4 >= MAC_CMAC) && (mac_op4 <= MAC_CMUL);
  assign mac_accum = (mac_op4 != MAC_MULD) && (mac_op4 != MAC_MULS) && (mac_op4 != MAC_CMUL);
  assign mac_re    = {ins[8], 1'b0};

  always_comb begin : p_mac
    dec_mac          = '0;
    ill_mac          = 1'b0;
    mac_pr_acc       = 1'b0;
    dec_mac.slot1_ok = 1'b1;
    dec_mac.unit     = UNIT_MAC;
    dec_mac.acc_f2   = f2;
    dec_mac.acc_sub  = f_rs2;
    dec_mac.pred_reg = f_rd;  // accumulator predicate register [8:7] (od_decode takes it)
    if (f3 == C3_MAC) begin
      mac_pr_acc       = 1'b1;
      dec_mac.ra_en    = 1'b1;
      dec_mac.rb_en    = 1'b1;
      dec_mac.mac_op   = mac_op4;
      dec_mac.mac_frac = ins[26];
      dec_mac.acc_wr   = mac_dual ? (acc_bit(mac_acc) | acc_bit(mac_acc + 2'd1)) : acc_bit(mac_acc);
      // a complex MAC writes (and CMAC, CMSU read) both accumulators of pair [8]; [7] is the
      // conjugate bit, and the predicate register is the real accumulator
      if (mac_cmplx) begin
        dec_mac.acc_wr   = acc_bit(mac_re) | acc_bit(mac_re + 2'd1);
        dec_mac.pred_reg = reg_idx_t'(mac_re);
      end
      dec_mac.acc_rd = mac_accum ? dec_mac.acc_wr : '0;
      ill_mac          = ((mac_op4 > MAC_DOTSU) && !(mac_cmplx && Cfg.cmac_en)) ||
                         (mac_dual && mac_acc[0]) ||
                         ((mac_op4 >= MAC_DOTSS) && (mac_op4 <= MAC_DOTSU) && ins[26]);
    end else if (f2 != ACC_MOV) begin
      // EXTR, EXTRH, EXTRP: rd = extract of acc[s] (EXTRP: acc[s+1] and acc[s], s even)
      dec_mac = with_rd(dec_mac, f_rd);
      dec_mac.late = 1'b1;
      dec_mac.acc_rd = (f2 == ACC_EXTRP) ? (acc_bit(acc_s) | acc_bit(acc_s + 2'd1)) :
          acc_bit(acc_s);
      ill_mac = (ins[18:17] == 2'b11) || ((f2 == ACC_EXTRP) && acc_s[0]);
    end else begin
      case (f_rs2)
        ACCM_RL, ACCM_RH: begin
          dec_mac        = with_rd(dec_mac, f_rd);
          dec_mac.late   = 1'b1;
          dec_mac.acc_rd = acc_bit(acc_s);
          ill_mac        = (ins[19:17] != 3'b000);
        end
        ACCM_WL, ACCM_WH, ACCM_CLR, ACCM_MV: begin
          mac_pr_acc = 1'b1;
          dec_mac.acc_wr = acc_bit(mac_acc);
          dec_mac.ra_en = (f_rs2 == ACCM_WL) || (f_rs2 == ACCM_WH);
          dec_mac.acc_rd = (f_rs2 == ACCM_MV) ?
              acc_bit(acc_s) : (f_rs2 == ACCM_WH) ? acc_bit(mac_acc) : '0;
          ill_mac = (ins[11:9] != 3'b000);
        end
        default: ill_mac = 1'b1;
      endcase
    end
    ill_mac = ill_mac || !DEC_EN_MAC;
  end

  // -----------------------------------------------------------------------------------------------
  // Selection by opcode and group
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_select
    dec_o    = dec_c3;
    ill_o    = ill_c3;
    has_pr_o = c3_has_pr;
    pr_acc_o = 1'b0;
    if (is_bf) begin
      dec_o    = dec_bf;
      ill_o    = ill_bf;
      has_pr_o = bf_has_pr;
    end else if (opc == OPC_CUSTOM0) begin
      dec_o    = dec_c0;
      ill_o    = ill_c0;
      has_pr_o = 1'b1;
    end else if ((opc == OPC_CUSTOM1) || (opc == OPC_CUSTOM2)) begin
      dec_o    = dec_mem;
      ill_o    = ill_mem;
      has_pr_o = mem_has_pr;
    end else if ((f3 == C3_MAC) || (f3 == C3_ACC)) begin
      dec_o    = dec_mac;
      ill_o    = ill_mac;
      has_pr_o = 1'b1;
      pr_acc_o = mac_pr_acc;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions (combinational: the module has no clock; deferred immediate assertions on the
  // settled values of a legal custom-opcode instruction, doc/isa.rst and doc/core.rst)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic       ext_legal;  // a custom opcode without a reserved field
  logic [5:0] ext_class;  // LSU, control flow, MAC, loop setup, LBCTL, flag logic

  assign ext_legal = ((opc == OPC_CUSTOM0) || (opc == OPC_CUSTOM1) || (opc == OPC_CUSTOM2) ||
                      (opc == OPC_CUSTOM3)) && !ill_o;
  assign ext_class = {
    dec_o.lsu_op != LSU_NONE,
    dec_o.cf,
    dec_o.unit == UNIT_MAC,
    dec_o.lp_setup,
    dec_o.lbctl,
    dec_o.unit == UNIT_FLOG
  };

  always_comb begin : p_assert
    if (ext_legal) begin
      a_ext_one_class :
      assert final ((ext_class & (ext_class - 6'd1)) == '0)
      else $error("od_decode_ext: instruction of more than one class (%b)", ext_class);
      a_ext_slot :
      assert final (dec_o.slot0_ok || dec_o.slot1_ok)
      else $error("od_decode_ext: instruction has no slot");
      a_ext_slot0_only :
      assert final (!((dec_o.lsu_op != LSU_NONE) || dec_o.cf || dec_o.lp_setup || dec_o.lbctl) ||
                    !dec_o.slot1_ok)
      else $error("od_decode_ext: slot-0 class allowed in slot 1");
      a_ext_slot1_only :
      assert final ((dec_o.unit != UNIT_MAC) || !dec_o.slot0_ok)
      else $error("od_decode_ext: MAC class allowed in slot 0");
      a_ext_lp_setup :
      assert final (!dec_o.lp_setup || dec_o.no_pair)
      else $error("od_decode_ext: loop setup allowed to pair");
      a_ext_lbctl :
      assert final (!dec_o.lbctl || dec_o.serial)
      else $error("od_decode_ext: LBCTL not serializing");
      a_ext_no_exc :
      assert final (!dec_o.exc && (dec_o.pred == '0))
      else $error("od_decode_ext: exception or predicate field set (od_decode adds them)");
      a_ext_pr_acc :
      assert final (!pr_acc_o || has_pr_o)
      else $error("od_decode_ext: accumulator predicate register without a predicate register");
    end
  end
`endif

endmodule
