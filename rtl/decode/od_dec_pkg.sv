// od_dec_pkg: decoded-instruction record and forwarding encodings shared by decode, issue,
// scoreboard and the od_core pipeline.
// Function: types and constants only; no logic. od_decode fills od_dec_t for one instruction of
// the D bundle; od_issue steers two of them into the slots; od_scoreboard computes the one-hot
// forwarding selects (od_fwd_sel_t) that the D/E1 register holds for the E1 operand muxes.
// Class enables: the instruction classes whose execution units are not connected to od_core
// decode as illegal instruction. Each class has one enable below; set it when its unit lands.
package od_dec_pkg;

  import od_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Per-class decode enables (1: the class executes, 0: it raises illegal instruction)
  // ---------------------------------------------------------------------------------------------
  localparam bit DEC_EN_MAC = 1'b1;  // MAC and accumulator operations (od_mac)
  localparam bit DEC_EN_LOOP = 1'b1;  // LPSETUP, LPSETUPI (od_hwloop)
  localparam bit DEC_EN_LBCTL = 1'b1;  // LBCTL (loop-buffer control in od_hwloop)
  localparam bit DEC_EN_FP = 1'b1;  // F extension incl. FLW/FSW (od_fpu)

  // Loop setup distance rule (doc/hwloop.rst, Loop setup): a body whose last parcel is this many
  // fetch lines or more after the setup's line is far (no E1 redirect). Fetch holds at most four
  // lines beyond the oldest unissued one, which is at most one line after a setup in E1.
  localparam int unsigned LP_FAR_LINES = 5;

  // ---------------------------------------------------------------------------------------------
  // Operand sources captured in D (the E1 operand registers hold the selected value)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OPA_RS   = 2'd0,  // GPR read port A (rs1 or the index register of AR forms)
    OPA_PC   = 2'd1,  // PC of the instruction (AUIPC)
    OPA_ZERO = 2'd2,  // zero (LUI)
    OPA_IMM  = 2'd3   // the immediate (CSR uimm forms)
  } od_opa_e;

  typedef enum logic [0:0] {
    OPB_RS  = 1'b0,  // GPR read port B (rs2, store data)
    OPB_IMM = 1'b1   // the immediate
  } od_opb_e;

  // Result producer of an instruction (selects the E1 result mux and the W result mux)
  typedef enum logic [3:0] {
    UNIT_NONE = 4'd0,  // no result (stores, FENCE, ECALL, ...)
    UNIT_ALU  = 4'd1,  // od_alu (RV ALU, SIMD ALU, compares)
    UNIT_FLOG = 4'd2,  // flag logic (branch-file evaluator)
    UNIT_BR   = 4'd3,  // branch unit; JAL/JALR write the link address
    UNIT_MUL  = 4'd4,  // od_mul, result in E2
    UNIT_DIV  = 4'd5,  // od_div, result when it leaves E1
    UNIT_LSU  = 4'd6,  // od_lsu, load data in E2
    UNIT_CSR  = 4'd7,  // CSR read in E1
    UNIT_MAC  = 4'd8,  // od_mac, GPR results (extracts, ACCRL, ACCRH) in E2
    UNIT_FPU  = 4'd9   // od_fpu: GPR results in E2, FPR results in FW
  } od_unit_e;

  typedef enum logic [1:0] {
    CSROP_RW = 2'd1,
    CSROP_RS = 2'd2,
    CSROP_RC = 2'd3
  } od_csr_op_e;

  // ---------------------------------------------------------------------------------------------
  // Forwarding select of one E1 operand, one-hot, computed in D and registered.
  //   opnd : the value captured in D (register file with W write-through, PC or immediate)
  //   e2s0 : E2-stage result register of slot 0 (ALU-class result of the previous bundle)
  //   e2s1 : E2-stage result register of slot 1
  //   ws0  : W-stage result register of slot 0 (any result of the bundle before)
  //   ws1  : W-stage result register of slot 1
  //   wy   : W-stage second result of slot 0 (rd_y of the dual load)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic wy;
    logic ws1;
    logic ws0;
    logic e2s1;
    logic e2s0;
    logic opnd;
  } od_fwd_sel_t;

  localparam od_fwd_sel_t FWD_OPND = '{opnd: 1'b1, default: 1'b0};

  // ---------------------------------------------------------------------------------------------
  // Forwarding select of one FPR operand in E1, one-hot, computed in D and registered.
  //   opnd : the value read in D (FPR file with the write-through of the FLW write at W)
  //   wl   : W-stage result register of slot 0 (an FLW that was in E2 when the reader was in D)
  //   ff   : the FPU's forwarding register (an FPU result that was in FW when the reader was in D)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic ff;
    logic wl;
    logic opnd;
  } od_fp_sel_t;

  localparam od_fp_sel_t FPSEL_OPND = '{opnd: 1'b1, default: 1'b0};

  // ---------------------------------------------------------------------------------------------
  // D-stage fields of the slot-0 record that od_agu registers into its own D/E1 register: the
  // addressing fields, the byte offset and GPR operand A (base or index) with its forwarding
  // select, so that the AGU's E1 logic starts at its own flops.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    od_lsu_op_e  op;
    logic        ar_form;
    logic [2:0]  amode;
    ar_idx_t     ar;       // ar_x of the dual load
    ar_idx_t     ar_y;
    logic [1:0]  ar_sel;
    word_t       offset;   // the decoded immediate
    word_t       opa;      // operand A captured in D
    od_fwd_sel_t sel_a;    // its forwarding select
  } od_agu_d_t;

  // The values that od_agu copies into its own forwarding registers, as od_core_ex loads its E2
  // result registers (when E1 advances) and its W forwarding registers (when E2 advances)
  typedef struct packed {
    word_t [NUM_SLOT-1:0] e1_result;  // E1 results entering E2
    word_t [NUM_SLOT-1:0] e2_result;  // final E2 results entering W
    word_t                e2_rd2;     // rd_y of the dual load entering W
  } od_agu_fwd_t;

  // ---------------------------------------------------------------------------------------------
  // Decoded instruction. Fields not used by the instruction's class are zero.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic valid;  // the bundle position holds an instruction
    // steering
    logic slot0_ok;  // may execute in slot 0
    logic slot1_ok;  // may execute in slot 1
    logic serial;  // issues alone into an empty pipeline; younger wait for W
    logic no_pair;  // issues without a partner (DIV: it holds E1 for 34 cycles)
    // exception found in D (fetch fault, illegal, ECALL, EBREAK); such instructions are serial
    logic exc;
    logic [5:0] exc_cause;
    word_t exc_tval;
    // operands
    od_opa_e opa_sel;
    od_opb_e opb_sel;
    logic ra_en;  // GPR port A is read
    reg_idx_t ra;
    logic rb_en;  // GPR port B is read
    reg_idx_t rb;
    word_t imm;  // ALU immediate, branch offset, LSU byte offset, CSR uimm
    // GPR results (rd_we is clear for x0)
    logic rd_we;
    reg_idx_t rd;
    logic rd2_we;  // second write: rd_y of the dual load
    reg_idx_t rd2;
    logic late;  // result is known at the end of E2 (load, MUL, ARRD, MAC extracts)
    // units and operations
    od_unit_e unit;
    od_alu_op_e alu_op;
    od_mul_op_e mul_op;
    od_div_op_e div_op;
    od_br_op_e br_op;
    logic cf;  // control-flow instruction resolved by the branch unit
    od_cf_kind_e cf_kind;
    // load-store unit request fields (see od_lsu_req_t)
    od_lsu_op_e lsu_op;
    logic [1:0] lsu_size;
    logic lsu_uns;
    logic lsu_fp;
    logic lsu_ar_form;
    logic [2:0] lsu_amode;
    ar_idx_t lsu_ar;
    ar_idx_t lsu_ar_y;
    logic [1:0] lsu_ar_sel;
    // CSR access (number in imm[11:0]; source in operand A)
    od_csr_op_e csr_op;
    logic [11:0] csr_addr;
    logic csr_we;  // the instruction writes the CSR
    // system
    logic mret;
    logic wfi;
    logic fencei;  // FENCE.I: refetch the next instruction after commit
    logic badpred;  // fetch predicted a non-control-flow instruction taken:
                    // commit it, then refetch from pc + length
    // predicate
    logic [4:0] pred;  // predicate field (00000 for RV instructions)
    logic pred_dyn;  // dynamic condition: reads the flags of the predicate register
    logic pred_acc;  // the predicate register is an accumulator (MAC)
    reg_idx_t pred_reg;  // GPR predicate register (instruction bits [11:7])
    // branch file
    logic sf_we;  // writes static flag sf_idx (compare, flag logic)
    sflag_idx_t sf_idx;
    od_flog_op_e flog_op;
    sflag_idx_t fs1;
    sflag_idx_t fs2;
    logic [NUM_SFLAG-1:0] sf_rd;  // static flags read (predicate and flag-logic sources)
    // address registers touched (for intra-bundle ordering and the AR scoreboard)
    logic [NUM_AR-1:0] ar_rd;
    logic [NUM_AR-1:0] ar_wr;
    // accumulators (MAC class)
    logic [NUM_ACC-1:0] acc_rd;
    logic [NUM_ACC-1:0] acc_wr;
    logic [3:0] mac_op;  // op4 of the MAC group
    logic mac_frac;
    logic [1:0] acc_f2;  // accumulator group operation
    logic [4:0] acc_sub;  // ACCMOV operation or extract shift
    // loop setup (zero while DEC_EN_LOOP is clear)
    logic lp_setup;
    logic lp_id;
    logic lp_cnt_imm;  // count from imm (LPSETUPI) instead of rs1
    logic [11:0] lp_end_off;  // end = pc + lp_end_off
    logic lbctl;  // LBCTL: loop-buffer control at commit, operation in imm[1:0]
    // floating point: FPR sources (a = rs1, b = rs2 or FSW store data, c = rs3), FPR destination
    logic fp_op;  // F instruction (FPU operation, FLW or FSW)
    od_fpu_pkg::od_fpu_op_e fpu_op;  // FPU operation (UNIT_FPU), decoded in D for the E1 request
    logic fa_en;
    reg_idx_t fa;
    logic fb_en;
    reg_idx_t fb;
    logic fc_en;
    reg_idx_t fc;
    logic frd_we;  // writes FPR frd (FLW at W, FPU FPR results in FW)
    reg_idx_t frd;
  } od_dec_t;

  // ---------------------------------------------------------------------------------------------
  // Decode helpers (pure functions of their arguments)
  // ---------------------------------------------------------------------------------------------
  // Record with the GPR destination in rd set (x0 discards)
  function automatic od_dec_t with_rd(od_dec_t d, reg_idx_t r);
    od_dec_t o;
    o       = d;
    o.rd    = r;
    o.rd_we = (r != 5'd0);
    return o;
  endfunction

  function automatic logic [NUM_AR-1:0] ar_bit(ar_idx_t a);
    return {{(NUM_AR - 1) {1'b0}}, 1'b1} << a;
  endfunction

  function automatic logic [NUM_ACC-1:0] acc_bit(acc_idx_t a);
    return {{(NUM_ACC - 1) {1'b0}}, 1'b1} << a;
  endfunction

  // Operation k places after base in od_alu_op_e (groups of consecutive encodings)
  function automatic od_alu_op_e alu_plus(od_alu_op_e base, logic [2:0] k);
    return od_alu_op_e'($bits(od_alu_op_e)'(base) + $bits(od_alu_op_e)'(k));
  endfunction

  // ALU operation record used by most ALU-class decodes
  function automatic od_dec_t alu_rec(od_alu_op_e op, od_opa_e sa, od_opb_e sb, logic ra_used,
                                      logic rb_used, word_t imm);
    od_dec_t o;
    o          = '0;
    o.slot0_ok = 1'b1;
    o.slot1_ok = 1'b1;
    o.unit     = UNIT_ALU;
    o.alu_op   = op;
    o.opa_sel  = sa;
    o.opb_sel  = sb;
    o.ra_en    = ra_used;
    o.rb_en    = rb_used;
    o.imm      = imm;
    return o;
  endfunction


  function automatic logic [NUM_SFLAG-1:0] sf_bit(sflag_idx_t f);
    return {{(NUM_SFLAG - 1) {1'b0}}, 1'b1} << f;
  endfunction

endpackage
