// od_core_fp: the FP side of od_core from E1 to FW: the D/E1 register of the FPR operands and of
// the FPU operation, their E1 forwarding multiplexers, the request of od_fpu (slot 1) and the
// FPU itself, and the FSW store data of slot 0.
// Function: the FPR operands captured in D (od_core_id: FPR file read, od_fp_scoreboard selects)
// and slot 1's FPU operation decoded in D are registered with the instruction, so every decode
// of the operation in od_fpu starts at a flop of this unit; in E1 each operand goes through a
// one-hot AND-OR of the value captured in D, the W result register of slot 0 (an FLW result) and
// the FPU's registered forwarding copy of its last FW result. Slot 1 presents the FPU request
// (operand a is the forwarded GPR for FCVT.S.W(U), FMV.W.X and the BF16 operations, b for BFDOT);
// slot 0's operand b is the FSW store data for the LSU. While E1 is held the forwarded values are
// captured and the selects switch to the captured value, as od_core_ex does for the GPR operands
// (the producers move on); the operation is kept.
// Kill and cancel: the FPU's E1 kill is the slot-1 E1 kill of od_core_ex (the signal that also
// cancels the integer divider: flush, interrupt take, the mispredict of an older slot-0 branch);
// an FDIV/FSQRT cancelled by it is fetched again and restarts from its first cycle (replay).
// Latency: FPU_LAT_GPR / FPU_LAT_FPR (od_fpu_pkg). Handshakes: stage controls from od_core.
module od_core_fp
  import od_pkg::*;
  import od_core_pkg::*;
  import od_fpu_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic                             clk_i,          // clock
    input  logic                             rst_ni,         // reset, active low
    input  logic                             test_en_i,      // scan: clock gates on
    // D/E1: FPR operands per slot (od_core_id) and slot 1's FPU operation (decoded in D)
    input  od_fp_e1_t      [   NUM_SLOT-1:0] d_fp_i,         // values and selects
    input  od_fpu_op_e                       d_fpu_op_i,     // slot-1 D record's fpu_op
    // Stage control
    input  logic                             stall_e1_i,     // E1 is held
    input  logic                             stall_e2_i,     // E2 is held
    input  logic                             stall_w_i,      // W is held
    input  logic                             flush_i,        // trap flush from W
    input  logic                             kill_e1_i,      // slot-1 E1 kill (as DIV)
    input  logic                             commit_i,       // slot-1 W commits
    // E1 slot 1 (od_core_ex)
    input  logic                             e1_fpu_i,       // E1 holds an FPU operation
    // only rd and rm are used for the request; the other bits serve the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [           31:0] e1_instr_i,     // its instruction bits
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                            e1_gpr_a_i,     // forwarded GPR rs1
    input  word_t                            e1_gpr_b_i,     // forwarded GPR rs2 (BFDOT)
    input  logic                             e1_pred_off_i,  // slot-1 E1 predicated off (late)
    // Forwarding source: W result register of slot 0 (FLW data)
    input  word_t                            w_ld_data_i,    // w_rec[0].ins.result
    // E1 slot 0: FSW store data
    output word_t                            st_data_o,      // forwarded FPR rs2
    // FPU status and results
    output logic                             e1_hold_o,      // FDIV/FSQRT not finished
    output logic                             e2_gpr_o,       // E2 GPR result valid
    output word_t                            e2_result_o,    // its value
    output logic                             fpr_we_o,       // FW write
    output reg_idx_t                         fpr_waddr_o,    // its FPR (registered)
    output word_t                            fpr_wdata_o,    // its value (late)
    output logic           [FPU_FLAGS_W-1:0] fpr_fflags_o,   // its flags
    output logic           [            2:0] frm_o,          // committed frm
    output logic           [FPU_FLAGS_W-1:0] fflags_o,       // committed fflags
    // CSR bus (fflags, frm, fcsr)
    input  od_csr_rd_req_t                   csr_rd_req_i,   // E1 read
    output od_csr_rd_rsp_t                   csr_rd_rsp_o,   // answer
    input  od_csr_wr_t                       csr_wr_i        // W write
);

  import od_dec_pkg::FPSEL_OPND;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NUM_SLOT != 2) begin : g_check_slots
    $error("od_core_fp: built for two slots (FSW in slot 0, FPU in slot 1)");
  end
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_core_fp: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // D/E1 register of the FPR operands: datapath, loaded with E1; while E1 is held it keeps the
  // forwarded values (slot 0 only uses operand b)
  // -----------------------------------------------------------------------------------------------
  od_fp_e1_t  [NUM_SLOT-1:0] e1_q;
  word_t      [NUM_SLOT-1:0] fwd_a;
  word_t      [NUM_SLOT-1:0] fwd_b;
  word_t      [NUM_SLOT-1:0] fwd_c;
  word_t                     ff_data;  // FPU forwarding register

  od_fpu_op_e                e1_op_q;  // slot 1's FPU operation

  always_ff @(posedge clk_i) begin : p_e1_data
    if (!stall_e1_i) begin
      e1_op_q <= d_fpu_op_i;
    end
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      if (!stall_e1_i) begin
        e1_q[s] <= d_fp_i[s];
      end else begin
        e1_q[s].a     <= fwd_a[s];
        e1_q[s].b     <= fwd_b[s];
        e1_q[s].c     <= fwd_c[s];
        e1_q[s].sel_a <= FPSEL_OPND;
        e1_q[s].sel_b <= FPSEL_OPND;
        e1_q[s].sel_c <= FPSEL_OPND;
      end
    end
  end

  always_comb begin : p_fwd
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      fwd_a[s] = fp_fwd_mux(e1_q[s].sel_a, e1_q[s].a, w_ld_data_i, ff_data);
      fwd_b[s] = fp_fwd_mux(e1_q[s].sel_b, e1_q[s].b, w_ld_data_i, ff_data);
      fwd_c[s] = fp_fwd_mux(e1_q[s].sel_c, e1_q[s].c, w_ld_data_i, ff_data);
    end
  end

  assign st_data_o = fwd_b[0];

  // -----------------------------------------------------------------------------------------------
  // FPU (slot 1)
  // -----------------------------------------------------------------------------------------------
  // The request of fpu_req_from_instr, with the operation decoded in D and registered here with
  // the instruction rather than decoded from the instruction bits in E1: the operation selects
  // the operand sources and substitution and drives the divider's start and clock-gate enable
  // from a flop, early in the cycle.
  od_fpu_req_t       fpu_req;
  logic        [2:0] rm_field;

  // the BF16 operations round by frm (their funct3 is an opcode field)
  assign rm_field = ((e1_instr_i[14:12] == RM_DYN) || fpu_is_bf16(
      e1_op_q
  )) ? frm_o : e1_instr_i[14:12];

  always_comb begin : p_req
    fpu_req.valid = e1_fpu_i;
    fpu_req.op    = e1_op_q;
    fpu_req.rm    = fpu_uses_rm(e1_op_q) ? od_fpu_rm_e'(rm_field) : RM_RNE;
    fpu_req.rd    = e1_instr_i[11:7];
    fpu_req.a     = fpu_src_gpr(e1_op_q) ? e1_gpr_a_i : fwd_a[1];
    fpu_req.b     = fpu_src_gpr_b(e1_op_q) ? e1_gpr_b_i : fwd_b[1];
    fpu_req.c     = fwd_c[1];
  end

  // The forwarding register's valid and index serve the FP scoreboard through fpr_we/fpr_waddr
  // (the FW writer is known one cycle earlier from registers); e2_valid, busy and the divider
  // status are not needed by the pipeline (e1_hold carries the divider's wait).
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       fpu_e2_valid;
  logic                       fpu_ds_busy;
  logic                       fpu_ds_done;
  logic                       fpu_busy;
  logic     [FPU_FLAGS_W-1:0] fpu_e2_fflags;
  logic                       ff_we;
  reg_idx_t                   ff_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  od_fpu #(
      .Cfg(Cfg)
  ) u_fpu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .e1_adv_i      (!stall_e1_i),
      .e2_adv_i      (!stall_e2_i),
      .w_adv_i       (!stall_w_i),
      .kill_e1_i     (kill_e1_i),
      .kill_e2_i     (flush_i),
      .commit_i      (commit_i),
      .pred_off_i    (e1_pred_off_i),
      .req_i         (fpu_req),
      .e1_hold_o     (e1_hold_o),
      .ds_busy_o     (fpu_ds_busy),
      .ds_done_o     (fpu_ds_done),
      .e2_valid_o    (fpu_e2_valid),
      .e2_gpr_o      (e2_gpr_o),
      .e2_result_o   (e2_result_o),
      .e2_fflags_o   (fpu_e2_fflags),
      .fpr_we_o      (fpr_we_o),
      .fpr_waddr_o   (fpr_waddr_o),
      .fpr_wdata_o   (fpr_wdata_o),
      .fpr_fflags_o  (fpr_fflags_o),
      .fpr_fwd_we_o  (ff_we),
      .fpr_fwd_idx_o (ff_idx),
      .fpr_fwd_data_o(ff_data),
      .busy_o        (fpu_busy),
      .frm_o         (frm_o),
      .fflags_o      (fflags_o),
      .csr_rd_req_i  (csr_rd_req_i),
      .csr_rd_rsp_o  (csr_rd_rsp_o),
      .csr_wr_i      (csr_wr_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // the operation decoded in D is the one of the instruction bits
  a_op_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    e1_fpu_i |-> (e1_op_q == fpu_op_from_instr(
      e1_instr_i
  )))
  else $error("od_core_fp: FPU operation differs from its instruction");
  a_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e1_fpu_i |-> ($onehot(
      e1_q[1].sel_a
  ) && $onehot(
      e1_q[1].sel_b
  ) && $onehot(
      e1_q[1].sel_c
  )))
  else $error("od_core_fp: FPR forwarding select not one-hot");
  // a value forwarded from the FPU register is the one of the FPR the reader names: the FW
  // writer of the cycle before (asserted on the index the forwarding register holds)
  a_ff_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (e1_fpu_i && (e1_q[1].sel_a.ff || e1_q[1].sel_b.ff || e1_q[1].sel_c.ff)) |-> ff_we)
  else $error("od_core_fp: forwarding from an empty FPU forwarding register");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
