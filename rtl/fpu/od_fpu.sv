// od_fpu: floating-point unit of slot 1, RV32F in IEEE 754 binary32 (doc/fpu.rst).
// Function: E1 request decode and operand substitution (FADD = a * 1 + b, FMUL = a * b + 0),
// the stage records (E2, W, FW) with their valid bits, the result multiplexers, the CSRs
// fflags/frm/fcsr with the flag accumulation at completion. Units: od_fpu_classify (operands),
// od_fma (E1, E2), od_fpu_round (W, FW), od_fdivsqrt (iterative, in E1), od_fpu_cmp,
// od_fpu_cvt, od_fpu_bfdot (BFDOT, E1 to W), od_fpu_bfcvt (BF16 conversions). Subnormals are
// handled in hardware; NaN results are canonical. A predicated-off instruction (pred_off_i,
// registered with it) writes no FPR and accrues no flags.
// Latency (od_fpu_pkg): FPR results FPU_LAT_FPR = 4 (FPR write at the end of FW, one cycle after
// W; forwarded from fpr_fwd_*); GPR results FPU_LAT_GPR = 2 (e2_result_o); FDIV/FSQRT hold E1
// for FPU_DS_CYCLES = 30, then as FPR results. Every latency is operand independent.
// Handshakes: stage controls from od_core (lockstep, kill, commit; asserted). e1_hold_o holds
// E1 while an FDIV/FSQRT runs; kill_e1_i cancels it in any cycle (replayed after an interrupt).
// Clock gating: od_clk_gate on every record group, enabled from registered state whenever it may
// load (the load enables inside stay exact).
module od_fpu
  import od_pkg::*;
  import od_fpu_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             fpu_req_t    = od_fpu_pkg::od_fpu_req_t,
    parameter type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type             csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type             csr_wr_t     = od_pkg::od_csr_wr_t
) (
    // Clock and reset
    input  logic                          clk_i,           // clock
    input  logic                          rst_ni,          // asynchronous reset, active low
    input  logic                          test_en_i,       // scan enable: clock gates on
    // Pipeline control from od_core
    input  logic                          e1_adv_i,        // E1 moves to E2
    input  logic                          e2_adv_i,        // E2 moves to W
    input  logic                          w_adv_i,         // W leaves (commit or trap)
    input  logic                          kill_e1_i,       // discard E1 (cancels FDIV/FSQRT)
    input  logic                          kill_e2_i,       // discard E2
    input  logic                          commit_i,        // the slot-1 W instruction commits
    input  logic                          pred_off_i,      // E1 instruction predicated off
    // E1 request
    input  fpu_req_t                      req_i,           // slot-1 FP instruction in E1
    output logic                          e1_hold_o,       // FDIV/FSQRT in E1 not finished
    output logic                          ds_busy_o,       // divide or square root accepted
    output logic                          ds_done_o,       // its result is ready
    // E2 result (GPR destination)
    output logic                          e2_valid_o,      // E2 holds an FP instruction
    output logic                          e2_gpr_o,        // with a GPR destination
    output word_t                         e2_result_o,     // its GPR result
    output logic        [FPU_FLAGS_W-1:0] e2_fflags_o,     // its flags
    // FW result (FPR destination)
    output logic                          fpr_we_o,        // FPR write at the end of the cycle
    output reg_idx_t                      fpr_waddr_o,     // destination FPR
    output word_t                         fpr_wdata_o,     // result (late in the cycle)
    output logic        [FPU_FLAGS_W-1:0] fpr_fflags_o,    // its flags
    output logic                          fpr_fwd_we_o,    // last cycle's FPR write (E1 fwd)
    output reg_idx_t                      fpr_fwd_idx_o,   // its FPR
    output word_t                         fpr_fwd_data_o,  // its value
    // Status
    output logic                          busy_o,          // an FP instruction in flight
    output logic        [            2:0] frm_o,           // committed frm
    output logic        [FPU_FLAGS_W-1:0] fflags_o,        // committed fflags
    // CSR bus
    input  csr_rd_req_t                   csr_rd_req_i,    // read in E1
    output csr_rd_rsp_t                   csr_rd_rsp_o,    // hit and data for 0x001..0x003
    input  csr_wr_t                       csr_wr_i         // write at W
);

  import od_isa_pkg::CSR_FFLAGS;
  import od_isa_pkg::CSR_FRM;
  import od_isa_pkg::CSR_FCSR;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_fpu: illegal configuration");
  end
  localparam int unsigned ReqW = $bits(fpu_req_t);
  localparam int unsigned CsrRdReqW = $bits(csr_rd_req_t);
  localparam int unsigned CsrRdRspW = $bits(csr_rd_rsp_t);
  localparam int unsigned CsrWrW = $bits(csr_wr_t);
  localparam int unsigned PkgReqW = $bits(od_fpu_req_t);
  localparam int unsigned PkgCsrRdReqW = $bits(od_csr_rd_req_t);
  localparam int unsigned PkgCsrRdRspW = $bits(od_csr_rd_rsp_t);
  localparam int unsigned PkgCsrWrW = $bits(od_csr_wr_t);

  if ((ReqW != PkgReqW) || (CsrRdReqW != PkgCsrRdReqW) || (CsrRdRspW != PkgCsrRdRspW) ||
      (CsrWrW != PkgCsrWrW)) begin : g_check_types
    $error("od_fpu: request and CSR bus types must have the layout of their package structs");
  end
  if ((XLEN != 32) || (FPU_FLAGS_W != $bits(od_fpu_flags_t))) begin : g_check_width
    $error("od_fpu: built for RV32 and five exception flags");
  end

  localparam int unsigned FrmW = 3;
  localparam int unsigned FcsrFrmLsb = FPU_FLAGS_W;  // fcsr [7:5]

  // Operand classes of the constants used by the substitution
  localparam od_fpu_class_t ClsOne = '{
      sign: 1'b0,
      exp: 8'd127,
      mant: 24'h80_0000,
      norm: 1'b1,
      default: '0
  };
  localparam od_fpu_class_t ClsZero = '{exp: 8'd1, zero: 1'b1, default: '0};

  od_fpu_req_t    req;
  // The CSR hit decode ignores re: the merge in od_csr qualifies it (doc/trap.rst).
  /* verilator lint_off UNUSEDSIGNAL */
  od_csr_rd_req_t csr_rd_req;
  /* verilator lint_on UNUSEDSIGNAL */
  od_csr_rd_rsp_t csr_rd_rsp;
  od_csr_wr_t     csr_wr;

  assign req          = od_fpu_req_t'(req_i);
  assign csr_rd_req   = od_csr_rd_req_t'(csr_rd_req_i);
  assign csr_wr       = od_csr_wr_t'(csr_wr_i);
  assign csr_rd_rsp_o = csr_rd_rsp_t'(csr_rd_rsp);

  // Stage records kept by the top: destination, result kind and the bypass (special) result
  typedef struct packed {
    logic           dst_gpr;  // GPR destination
    logic           nop;      // predicated off: no FPR write, no flags
    logic           bfdot;    // the window comes from od_fpu_bfdot
    logic           f2i;      // GPR result of od_fpu_cvt
    reg_idx_t       rd;
    od_fpu_bypass_t byp;      // special or bypass result
  } info_t;

  // -----------------------------------------------------------------------------------------------
  // E1: operation classes and operand classes
  // -----------------------------------------------------------------------------------------------
  logic                op_ds;  // FDIV, FSQRT
  logic                op_i2f;  // FCVT.S.W(U)
  logic                op_f2i;  // FCVT.W(U).S
  logic                op_addsub;
  logic                op_bfdot;
  od_fpu_class_t       ca;
  od_fpu_class_t       cb;
  od_fpu_class_t       cc;
  logic          [9:0] fclass_a;
  logic          [9:0] fclass_b_unused;
  logic          [9:0] fclass_c_unused;

  assign op_ds     = fpu_is_ds(req.op);
  assign op_i2f    = req.op inside {FOP_CVT_S_W, FOP_CVT_S_WU};
  assign op_f2i    = req.op inside {FOP_CVT_W_S, FOP_CVT_WU_S};
  assign op_addsub = req.op inside {FOP_ADD, FOP_SUB};
  assign op_bfdot  = (req.op == FOP_BFDOT);

  od_fpu_classify u_cls_a (
      .x_i     (req.a),
      .cls_o   (ca),
      .fclass_o(fclass_a)
  );

  od_fpu_classify u_cls_b (
      .x_i     (req.b),
      .cls_o   (cb),
      .fclass_o(fclass_b_unused)
  );

  od_fpu_classify u_cls_c (
      .x_i     (req.c),
      .cls_o   (cc),
      .fclass_o(fclass_c_unused)
  );

  // -----------------------------------------------------------------------------------------------
  // E1: operand substitution for the multiply-add: x * y + z with the term signs
  // -----------------------------------------------------------------------------------------------
  od_fpu_class_t fma_y;
  od_fpu_class_t fma_z;
  logic          fma_sp;
  logic          fma_sz;
  logic          neg_prod;
  logic          neg_add;

  assign neg_prod = req.op inside {FOP_NMSUB, FOP_NMADD};
  assign neg_add  = req.op inside {FOP_SUB, FOP_MSUB, FOP_NMADD};

  always_comb begin
    if (op_addsub) begin
      fma_y = ClsOne;
      fma_z = cb;
    end else if (req.op == FOP_MUL) begin
      fma_y = cb;
      fma_z = ClsZero;
    end else begin
      fma_y = cb;
      fma_z = cc;
    end
  end

  assign fma_sp = ca.sign ^ fma_y.sign ^ neg_prod;
  // FMUL adds a zero of the product's sign, so a zero product keeps its sign in every mode
  assign fma_sz = (req.op == FOP_MUL) ? fma_sp : (fma_z.sign ^ neg_add);

  // -----------------------------------------------------------------------------------------------
  // E1: divide and square root (holds E1)
  // -----------------------------------------------------------------------------------------------
  logic            ds_start;
  od_fpu_win_rec_t ds_rec;
  od_fpu_bypass_t  ds_special;

  assign ds_start  = req.valid & op_ds;
  assign e1_hold_o = ds_start & ~ds_done_o;

  od_fdivsqrt u_ds (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .start_i  (ds_start),
      .sqrt_i   (req.op == FOP_SQRT),
      .a_i      (req.a),
      .b_i      (req.b),
      .e1_adv_i (e1_adv_i),
      .cancel_i (kill_e1_i),
      .busy_o   (ds_busy_o),
      .done_o   (ds_done_o),
      .rec_o    (ds_rec),
      .special_o(ds_special)
  );

  // -----------------------------------------------------------------------------------------------
  // E1: conversions, compares
  // -----------------------------------------------------------------------------------------------
  logic            e2_load;  // E1 moves to E2 with an FP instruction
  logic            w_load;  // E2 moves to W with an FP instruction
  logic            fw_load;  // W leaves with an FP instruction
  logic            cg_e2;  // clock enables of the E2, W and FW records
  logic            cg_w;
  logic            cg_fw;
  od_fpu_win_rec_t i2f_rec;
  word_t           f2i_result;
  od_fpu_flags_t   f2i_flags;
  logic            cmp_res;
  word_t           minmax_res;
  logic            cmp_nv;

  od_fpu_cvt u_cvt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .ld_e2_i     (e2_load),
      .cg_e2_i     (cg_e2),
      .uns_i       (req.op inside {FOP_CVT_WU_S, FOP_CVT_S_WU}),
      .rm_i        (req.rm),
      .a_i         (req.a),
      .cls_i       (ca),
      .i2f_rec_o   (i2f_rec),
      .f2i_result_o(f2i_result),
      .f2i_flags_o (f2i_flags)
  );

  od_fpu_cmp u_cmp (
      .op_i    (req.op),
      .a_i     (req.a),
      .b_i     (req.b),
      .ca_i    (ca),
      .cb_i    (cb),
      .cmp_o   (cmp_res),
      .minmax_o(minmax_res),
      .nv_o    (cmp_nv)
  );

  // -----------------------------------------------------------------------------------------------
  // E1 to W: multiply-add datapath (also carries the FCVT.S.W(U) and FDIV/FSQRT windows)
  // -----------------------------------------------------------------------------------------------
  logic            fma_dir;
  od_fpu_win_rec_t fma_dir_rec;
  od_fpu_bypass_t  fma_special;
  od_fpu_win_rec_t w_win;

  assign fma_dir = op_i2f | op_ds;

  always_comb begin
    if (op_ds) begin
      fma_dir_rec    = ds_rec;
      fma_dir_rec.rm = req.rm;
    end else begin
      fma_dir_rec = i2f_rec;
    end
  end

  od_fma u_fma (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .ld_e2_i  (e2_load),
      .ld_w_i   (w_load),
      .cg_e2_i  (cg_e2),
      .cg_w_i   (cg_w),
      .x_i      (ca),
      .y_i      (fma_y),
      .z_i      (fma_z),
      .sp_i     (fma_sp),
      .sz_i     (fma_sz),
      .rm_i     (req.rm),
      .dir_i    (fma_dir),
      .dir_rec_i(fma_dir_rec),
      .special_o(fma_special),
      .w_rec_o  (w_win)
  );

  // -----------------------------------------------------------------------------------------------
  // E1 to W: BF16 conversions (complete in E1) and the BFDOT datapath
  // -----------------------------------------------------------------------------------------------
  od_fpu_bypass_t  bf_cvt_bs;
  od_fpu_bypass_t  bf_cvt_sb;
  od_fpu_bypass_t  bf_special;
  od_fpu_win_rec_t bf_w_win;
  logic            bf_ld_e2;
  logic            bf_ld_w;

  od_fpu_bfcvt u_bfcvt (
      .a_i      (req.a),
      .b_i      (req.b),
      .cc_i     (cc),
      .hi_i     (req.op == FOP_BFCVT_SBH),
      .rm_i     (req.rm),
      .cvt_bs_o (bf_cvt_bs),
      .cvt_sb_o (bf_cvt_sb),
      .special_o(bf_special)
  );

  od_fpu_bfdot u_bfdot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .ld_e2_i  (bf_ld_e2),
      .ld_w_i   (bf_ld_w),
      .cg_e2_i  (cg_e2),
      .cg_w_i   (cg_w),
      .a_i      (req.a),
      .b_i      (req.b),
      .c_i      (cc),
      .rm_i     (req.rm),
      .w_rec_o  (bf_w_win)
  );

  // -----------------------------------------------------------------------------------------------
  // E1: bypass result of every operation that is not rounded (or rounded in E2 by od_fpu_cvt)
  // -----------------------------------------------------------------------------------------------
  info_t e2_d;

  always_comb begin
    e2_d         = '0;
    e2_d.dst_gpr = fpu_dst_gpr(req.op);
    e2_d.f2i     = op_f2i;
    e2_d.nop     = pred_off_i;
    e2_d.bfdot   = op_bfdot;
    e2_d.rd      = req.rd;
    unique case (req.op)
      FOP_ADD, FOP_SUB, FOP_MUL, FOP_MADD, FOP_MSUB, FOP_NMSUB, FOP_NMADD: begin
        e2_d.byp = fma_special;
      end
      FOP_DIV, FOP_SQRT: e2_d.byp = ds_special;
      FOP_SGNJ, FOP_SGNJN, FOP_SGNJX: begin
        e2_d.byp.valid = 1'b1;
        e2_d.byp.value[XLEN-2:0] = req.a[XLEN-2:0];
        e2_d.byp.value[XLEN-1] = (req.op == FOP_SGNJ) ? req.b[XLEN-1] :
                                 (req.op == FOP_SGNJN) ? ~req.b[XLEN-1] :
                                 (req.a[XLEN-1] ^ req.b[XLEN-1]);
      end
      FOP_MIN, FOP_MAX: begin
        e2_d.byp.valid    = 1'b1;
        e2_d.byp.value    = minmax_res;
        e2_d.byp.flags.nv = cmp_nv;
      end
      FOP_EQ, FOP_LT, FOP_LE: begin
        e2_d.byp.valid    = 1'b1;
        e2_d.byp.value    = XLEN'(cmp_res);
        e2_d.byp.flags.nv = cmp_nv;
      end
      FOP_CLASS: begin
        e2_d.byp.valid = 1'b1;
        e2_d.byp.value = XLEN'(fclass_a);
      end
      FOP_MV_X_W, FOP_MV_W_X: begin
        e2_d.byp.valid = 1'b1;
        e2_d.byp.value = req.a;
      end
      FOP_BFDOT: e2_d.byp = bf_special;
      FOP_BFCVT_BS: e2_d.byp = bf_cvt_bs;
      FOP_BFCVT_SBL, FOP_BFCVT_SBH: e2_d.byp = bf_cvt_sb;
      default: e2_d.byp = '0;  // conversions: rounded by od_fpu_cvt or od_fpu_round
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Stage valid bits (control state, free-running clock)
  // -----------------------------------------------------------------------------------------------
  logic  e2_valid_q;
  logic  e2_valid_d;
  logic  w_valid_q;
  logic  w_valid_d;
  logic  fw_valid_q;
  logic  fw_valid_d;
  logic  fwd_we_q;
  info_t e2_q;
  info_t w_q;
  // FW takes the W record whole; its destination-kind fields are no longer used there.
  /* verilator lint_off UNUSEDSIGNAL */
  info_t fw_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign e2_load  = e1_adv_i & req.valid;
  assign w_load   = e2_adv_i & e2_valid_q;
  assign fw_load  = w_adv_i & w_valid_q;
  // Clock enables of the stage records: registered supersets of the load enables (the stage
  // holds an FP instruction), so no stall or kill of the cycle reaches a clock-gate latch; the
  // load enables stay exact, so a held cycle pulses the clock without loading (an iterating
  // divide or square root, whose hold is known from the divider's registers, keeps it stopped)
  assign cg_e2    = req.valid & (~op_ds | ds_done_o);  // not while FDIV/FSQRT iterates
  assign cg_w     = e2_valid_q;
  assign cg_fw    = w_valid_q;
  assign bf_ld_e2 = e2_load & op_bfdot;
  assign bf_ld_w  = w_load & e2_q.bfdot;

  always_comb begin
    if (e1_adv_i) begin
      e2_valid_d = req.valid & ~kill_e1_i & ~kill_e2_i;
    end else if (e2_adv_i | kill_e2_i) begin
      e2_valid_d = 1'b0;
    end else begin
      e2_valid_d = e2_valid_q;
    end
  end

  always_comb begin
    if (w_adv_i) begin
      w_valid_d = e2_adv_i & e2_valid_q & ~kill_e2_i;
    end else begin
      w_valid_d = w_valid_q;
    end
  end

  // FW holds only committed instructions with an FPR destination that are not predicated off,
  // for exactly one cycle.
  assign fw_valid_d = fw_load & commit_i & ~w_q.dst_gpr & ~w_q.nop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      fw_valid_q <= 1'b0;
      fwd_we_q   <= 1'b0;
    end else begin
      e2_valid_q <= e2_valid_d;
      w_valid_q  <= w_valid_d;
      fw_valid_q <= fw_valid_d;
      fwd_we_q   <= fw_valid_q;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // E2: GPR result
  // -----------------------------------------------------------------------------------------------
  od_fpu_flags_t e2_flags;

  always_comb begin
    e2_result_o = '0;
    e2_flags    = '0;
    if (e2_valid_q && e2_q.dst_gpr) begin
      e2_result_o = e2_q.f2i ? f2i_result : e2_q.byp.value;
      e2_flags    = e2_q.f2i ? f2i_flags : e2_q.byp.flags;
    end
  end

  assign e2_valid_o  = e2_valid_q;
  assign e2_gpr_o    = e2_valid_q & e2_q.dst_gpr;
  assign e2_fflags_o = e2_flags;

  // W record: a GPR-destination instruction keeps its flags for the commit
  info_t w_d;

  always_comb begin
    w_d = e2_q;
    if (e2_q.dst_gpr) begin
      w_d.byp       = '0;
      w_d.byp.flags = e2_flags;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // W to FW: normalization and rounding
  // -----------------------------------------------------------------------------------------------
  word_t           round_result;
  od_fpu_flags_t   round_flags;
  logic            round_load;  // W moves to FW with a rounded FPR result
  logic            cg_round;  // its clock enable (registered state only)
  od_fpu_win_rec_t w_round;

  // Special and bypass results (moves, sign injection, min/max, NaN, infinity, exact zero) and
  // GPR results never use the rounder, whose window is then not defined: its FW record loads
  // only for a rounded result
  assign round_load = fw_load & ~w_q.byp.valid & ~w_q.dst_gpr;
  assign cg_round   = w_valid_q & ~w_q.byp.valid & ~w_q.dst_gpr;
  // the window of the W instruction: BFDOT's or the multiply-add's (registered select)
  assign w_round    = w_q.bfdot ? bf_w_win : w_win;

  od_fpu_round u_round (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .w_rec_i  (w_round),
      .ld_fw_i  (round_load),
      .cg_fw_i  (cg_round),
      .result_o (round_result),
      .flags_o  (round_flags)
  );

  // -----------------------------------------------------------------------------------------------
  // Stage records (datapath, gated clocks)
  // -----------------------------------------------------------------------------------------------
  logic clk_e2;
  logic clk_w;
  logic clk_fw;
  logic clk_fwd;

  od_clk_gate u_cg_e2 (
      .clk_i    (clk_i),
      .en_i     (cg_e2),
      .test_en_i(test_en_i),
      .clk_o    (clk_e2)
  );

  od_clk_gate u_cg_w (
      .clk_i    (clk_i),
      .en_i     (cg_w),
      .test_en_i(test_en_i),
      .clk_o    (clk_w)
  );

  od_clk_gate u_cg_fw (
      .clk_i    (clk_i),
      .en_i     (cg_fw),
      .test_en_i(test_en_i),
      .clk_o    (clk_fw)
  );

  od_clk_gate u_cg_fwd (
      .clk_i    (clk_i),
      .en_i     (fw_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (clk_fwd)
  );

  always_ff @(posedge clk_e2) begin
    if (e2_load) begin
      e2_q <= e2_d;
    end
  end

  always_ff @(posedge clk_w) begin
    if (w_load) begin
      w_q <= w_d;
    end
  end

  always_ff @(posedge clk_fw) begin
    if (fw_load) begin
      fw_q <= w_q;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // FW: FPR result and its forwarding copy
  // -----------------------------------------------------------------------------------------------
  od_fpu_flags_t fw_flags;
  reg_idx_t      fwd_idx_q;
  word_t         fwd_data_q;

  always_comb begin
    fpr_wdata_o = fw_q.byp.valid ? fw_q.byp.value : round_result;
    fw_flags    = '0;
    if (fw_valid_q) begin
      fw_flags = fw_q.byp.valid ? fw_q.byp.flags : round_flags;
    end
  end

  always_ff @(posedge clk_fwd) begin
    if (fw_valid_q) begin
      fwd_idx_q  <= fw_q.rd;
      fwd_data_q <= fpr_wdata_o;
    end
  end

  assign fpr_we_o       = fw_valid_q;
  assign fpr_waddr_o    = fw_q.rd;
  assign fpr_fflags_o   = fw_flags;
  assign fpr_fwd_we_o   = fwd_we_q;
  assign fpr_fwd_idx_o  = fwd_idx_q;
  assign fpr_fwd_data_o = fwd_data_q;
  assign busy_o         = e2_valid_q | w_valid_q | fw_valid_q | ds_busy_o;

  // -----------------------------------------------------------------------------------------------
  // CSRs: fflags accumulates at completion (GPR results at the W commit, FPR results in FW)
  // -----------------------------------------------------------------------------------------------
  logic          [FrmW-1:0] frm_q;
  logic          [FrmW-1:0] frm_d;
  od_fpu_flags_t            fflags_q;
  od_fpu_flags_t            fflags_d;
  od_fpu_flags_t            acc_flags;
  logic                     csr_fflags_we;
  logic                     csr_frm_we;
  logic                     w_commit_gpr;

  assign w_commit_gpr  = w_adv_i & commit_i & w_valid_q & w_q.dst_gpr & ~w_q.nop;
  assign acc_flags     = (w_commit_gpr ? w_q.byp.flags : '0) | fw_flags;
  assign csr_fflags_we = csr_wr.we & ((csr_wr.addr == CSR_FFLAGS) | (csr_wr.addr == CSR_FCSR));
  assign csr_frm_we    = csr_wr.we & ((csr_wr.addr == CSR_FRM) | (csr_wr.addr == CSR_FCSR));

  // A CSR write wins over an accumulation of the same cycle (the two never coincide; asserted)
  always_comb begin
    if (csr_fflags_we) begin
      fflags_d = csr_wr.wdata[FPU_FLAGS_W-1:0];
    end else begin
      fflags_d = fflags_q | acc_flags;
    end
  end

  always_comb begin
    if (csr_frm_we) begin
      frm_d = (csr_wr.addr == CSR_FCSR) ? csr_wr.wdata[FcsrFrmLsb+:FrmW] : csr_wr.wdata[FrmW-1:0];
    end else begin
      frm_d = frm_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fflags_q <= '0;
      frm_q    <= '0;
    end else begin
      fflags_q <= fflags_d;
      frm_q    <= frm_d;
    end
  end

  assign frm_o    = frm_q;
  assign fflags_o = fflags_q;

  always_comb begin
    csr_rd_rsp = '0;
    unique case (csr_rd_req.addr)
      CSR_FFLAGS: begin
        csr_rd_rsp.hit   = 1'b1;
        csr_rd_rsp.rdata = XLEN'(fflags_q);
      end
      CSR_FRM: begin
        csr_rd_rsp.hit   = 1'b1;
        csr_rd_rsp.rdata = XLEN'(frm_q);
      end
      CSR_FCSR: begin
        csr_rd_rsp.hit   = 1'b1;
        csr_rd_rsp.rdata = XLEN'({frm_q, fflags_q});
      end
      default: csr_rd_rsp = '0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_fpu_lockstep_e2 :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    e1_adv_i && e2_valid_q |-> e2_adv_i || kill_e2_i
  )
  else $error("od_fpu: E1 advanced into an E2 that neither advanced nor was killed");

  a_fpu_lockstep_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e2_adv_i && w_valid_q |-> w_adv_i)
  else $error("od_fpu: E2 advanced into a held W");

  a_fpu_commit_adv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> w_adv_i)
  else $error("od_fpu: commit without W advancing");

  a_fpu_kill_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_e2_i |-> kill_e1_i)
  else $error("od_fpu: E2 killed without E1");

  a_fpu_no_commit_kill :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    w_adv_i && w_valid_q && !commit_i |-> kill_e2_i
  )
  else $error("od_fpu: W left without committing and without the flush");

  a_fpu_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e1_hold_o |-> !e1_adv_i)
  else $error("od_fpu: E1 advanced while a divide or square root runs");

  a_fpu_req_legal :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    req.valid |-> (req.op <= FOP_LAST) && (req.rm <= RM_RMM)
  )
  else $error("od_fpu: illegal operation or unresolved rounding mode");

  a_fpu_csr_idle :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (csr_fflags_we || csr_frm_we) |-> !e2_valid_q && !fw_valid_q && !ds_busy_o &&
        !(w_valid_q && w_adv_i)
  )
  else $error("od_fpu: FP CSR write while an FP instruction is in flight");

  a_fpu_ds_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_busy_o |-> ds_start)
  else $error("od_fpu: divide or square root running without its E1 instruction");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
