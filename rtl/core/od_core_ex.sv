// od_core_ex: E1 stage of od_core with the D/E1 and E1/E2 registers and the W forwarding registers
// (copies of the W record's fields that E1 reads, loaded as od_core_wb loads W: no path from W).
// Function: per slot the forwarding muxes (registered one-hot selects over the D operand, the E2
// and the W forwarding registers), od_alu, predicate evaluation (od_branch_file) on the flags as
// seen by E1, the E1 result; slot 0 adds od_branch_unit, the LSU request and the CSR read, slot 1
// od_mul, od_div, the od_mac request and the forwarded GPR operand of od_core_fp. The D/E1
// register holds the records by bundle position: slot s takes position s ^ swap, and a record
// with a D-stage exception becomes the exception record; the branch target is added here.
// Flags as seen by E1: the committed flags overlaid by the writes of W and then of E2 (both from
// registers); a reader never pairs with the writer of its bundle. Z and S of a forwarded GPR
// come from its value; an accumulator predicate register (slot 1) takes od_mac's predicate port.
// Hold: a held E1 captures the forwarded operands (selects to the captured value, as the
// producers move on) and sends a bubble to E2.
// Kill: flush_i discards E1; the interrupt take (irq_kill_i) discards E1 even while it is held,
// cancels the divide and suppresses the branch resolution (redirect and predictor update); a
// mispredict of the slot-0 branch (resolved when E1 advances) discards the younger slot-1
// instruction (also cancelling its divide) and the bundle issuing from D (mispredict_o).
// Loop setup (alone): leaving E1 it gives od_hwloop the fetch-side copy (lp_*_o) and, for a close
// body or a count of zero, redirects fetch like a mispredict (REDIR_LOOP, lp_kill_o).
// Latency: one cycle per register. Handshakes: none (stage controls from od_core).
module od_core_ex
  import od_pkg::*;
  import od_core_pkg::*;
  import od_mac_pkg::od_mac_req_t;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic                                clk_i,            // clock
    input  logic                                rst_ni,           // reset, active low
    // D/E1 records from od_core_id
    input  logic           [ NUM_SLOT-1:0]      d_valid_i,        // slot issues
    input  logic                                d_swap_i,         // slot 0 takes position 1
    input  od_e1_rec_t     [ NUM_SLOT-1:0]      d_pos_i,          // record per bundle position
    // Stage control
    input  logic                                stall_e1_i,       // E1 is held
    input  logic                                stall_e2_i,       // E2 is held
    input  logic                                stall_w_i,        // W is held
    input  logic                                flush_i,          // trap flush from W
    input  logic                                irq_kill_i,       // interrupt take: kill E1
    // Final E2 results entering W (od_core_wb), for the W forwarding registers
    input  word_t          [ NUM_SLOT-1:0]      e2_result_i,      // result per slot
    input  logic           [ NUM_SLOT-1:0]      e2_res_v_i,       // its V flag
    input  word_t                               e2_rd2_data_i,    // rd_y of the dual load
    // Branch file
    input  logic           [NUM_SFLAG-1:0]      sflags_i,         // committed flags
    output reg_idx_t       [ NUM_SLOT-1:0]      pr_idx_o,         // predicate register
    input  od_dflags_t     [ NUM_SLOT-1:0]      pr_dflags_i,      // its committed flags
    output logic           [ NUM_SLOT-1:0][4:0] pe_pred_o,        // predicate field
    output logic           [NUM_SFLAG-1:0]      e1_sflags_o,      // flags seen by E1
    output od_dflags_t     [ NUM_SLOT-1:0]      pe_dflags_o,      // forwarded flags
    input  logic           [ NUM_SLOT-1:0]      pe_true_i,        // predicate holds
    output od_flog_op_e    [ NUM_SLOT-1:0]      fl_op_o,          // flag logic op
    output sflag_idx_t     [ NUM_SLOT-1:0]      fl_fs1_o,         // first source
    output sflag_idx_t     [ NUM_SLOT-1:0]      fl_fs2_o,         // second source
    input  logic           [ NUM_SLOT-1:0]      fl_result_i,      // flag logic result
    // CSR read (slot 0) and the read-back of a committed write (od_core_wb)
    input  od_csr_rd_req_t                      csr_rb_i,         // read-back request
    output od_csr_rd_req_t                      csr_rd_req_o,     // read request
    output logic                                csr_rd_we_o,      // it also writes
    input  word_t                               csr_rdata_i,      // merged read data
    input  logic                                csr_illegal_i,    // illegal access
    // Load-store unit (slot 0)
    output od_lsu_req_t                         lsu_req_o,        // E1 request
    output logic                                lsu_pred_off_o,   // predicated off
    input  word_t                               fp_st_data_i,     // FSW data (od_core_fp)
    // FPU request parts (slot 1, od_core_fp)
    output logic                                fpu_valid_o,      // E1 holds an FPU operation
    output logic           [         31:0]      fpu_instr_o,      // its instruction
    output word_t                               fpu_gpr_a_o,      // forwarded GPR rs1
    output word_t                               fpu_gpr_b_o,      // forwarded GPR rs2 (BFDOT)
    // Multiplier result in E2 (slot 1)
    output logic                                mul_valid_o,      // E2 holds a multiply
    output word_t                               mul_result_o,     // its result
    // MAC unit (slot 1)
    output od_mac_req_t                         mac_req_o,        // E1 request
    output logic                                mac_pred_off_o,   // predicated off (late)
    input  od_dflags_t                          mac_pr_dflags_i,  // accumulator predicate flags
    // Status
    output logic                                div_wait_o,       // divide not finished
    output logic           [ NUM_SLOT-1:0]      e1_valid_o,       // E1 slot valid
    output logic                                e1_serial_o,      // serializing in E1
    output logic           [ NUM_SLOT-1:0]      e1_wr_ok_o,       // E1 slot writes
    output logic           [ NUM_SLOT-1:0]      e1_kill_o,        // E1 slot killed
    output logic                                mispredict_o,     // kill D and younger
    // Loop setup leaving E1 (od_hwloop fetch-side copy) and its redirect
    output logic                                lp_wr_o,          // setup leaves E1
    output logic                                lp_lid_o,         // its loop
    output word_t                               lp_start_o,       // pc + 4
    output word_t                               lp_last_o,        // pc + offset - 2
    output word_t                               lp_count_o,       // count
    output logic                                lp_kill_o,        // its redirect: kill D
    // Fetch
    output od_redirect_t                        redirect_br_o,    // registered redirect
    output od_bp_update_t                       bp_update_o,      // resolution
    // E1 results entering the E2 result registers (od_agu keeps a copy of those registers)
    output word_t          [ NUM_SLOT-1:0]      e1_result_o,      // result per slot
    // E1/E2 register
    output logic           [ NUM_SLOT-1:0]      e2_valid_o,       // E2 slot valid
    output od_e2_rec_t     [ NUM_SLOT-1:0]      e2_rec_o          // E2 records
);

  import od_isa_pkg::*;
  import od_dec_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NUM_SLOT != 2) begin : g_check_slots
    $error("od_core_ex: built for two slots");
  end

  // -----------------------------------------------------------------------------------------------
  // D/E1 register
  // -----------------------------------------------------------------------------------------------
  logic       [NUM_SLOT-1:0] e1_valid_q;
  od_e1_rec_t [NUM_SLOT-1:0] e1_pos_q;  // records by bundle position
  logic                      e1_swap_q;  // slot 0 holds position 1
  od_e1_rec_t [NUM_SLOT-1:0] e1_r;  // records by slot: steered, the D-stage exception applied
  word_t      [NUM_SLOT-1:0] fwd_a;
  word_t      [NUM_SLOT-1:0] fwd_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_e1_valid
    if (!rst_ni) begin
      e1_valid_q <= '0;
    end else if (flush_i || irq_kill_i) begin
      e1_valid_q <= '0;
    end else if (!stall_e1_i) begin
      e1_valid_q <= d_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_e1_data
    if (!stall_e1_i) begin
      e1_pos_q  <= d_pos_i;
      e1_swap_q <= d_swap_i;
    end else begin
      // producers move on while E1 waits: keep the forwarded values (slot s holds position
      // s ^ e1_swap_q)
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        e1_pos_q[1'(s)^e1_swap_q].opa   <= fwd_a[s];
        e1_pos_q[1'(s)^e1_swap_q].opb   <= fwd_b[s];
        e1_pos_q[1'(s)^e1_swap_q].sel_a <= FWD_OPND;
        e1_pos_q[1'(s)^e1_swap_q].sel_b <= FWD_OPND;
      end
    end
  end

  // Steering, then the D-stage exception: such an instruction does nothing but trap at W
  always_comb begin : p_e1_rec
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      e1_r[s] = e1_pos_q[1'(s)^e1_swap_q];
      if (e1_r[s].dec.exc) begin
        e1_r[s] = e1_exc_rec(e1_r[s]);
      end
    end
  end

  assign e1_valid_o = e1_valid_q;
  assign e1_serial_o = (e1_valid_q[0] && e1_r[0].dec.serial) ||
                       (e1_valid_q[1] && e1_r[1].dec.serial);

  // -----------------------------------------------------------------------------------------------
  // E1/E2 register (declared here: its results are forwarding sources)
  // -----------------------------------------------------------------------------------------------
  logic       [NUM_SLOT-1:0] e2_valid_q;
  od_e2_rec_t [NUM_SLOT-1:0] e2_q;

  // -----------------------------------------------------------------------------------------------
  // W forwarding registers: the fields of the W record that E1 reads, loaded as od_core_wb loads
  // its E2/W register (valid bits when W advances, cleared when E2 is held or on a flush; data
  // when W advances and E2 is not held) from the values entering W, so that the forwarding and
  // the flag overlays start at flops of this unit. od_core_exec asserts that they equal W.
  // -----------------------------------------------------------------------------------------------
  typedef struct packed {
    word_t      result;  // final result: load, product, MAC or FPU GPR result, else E1's
    logic       res_v;   // its V flag
    logic       rd_we;   // GPR write
    reg_idx_t   rd;
    logic       sf_we;   // static-flag write
    sflag_idx_t sf_idx;
    logic       sf_val;
  } w_fwd_t;

  typedef struct packed {
    logic     we;    // the dual load writes rd_y
    reg_idx_t rd;
    word_t    data;
  } w_fwd_y_t;

  logic     [NUM_SLOT-1:0] wf_valid_q;
  w_fwd_t   [NUM_SLOT-1:0] wf_q;
  w_fwd_y_t                wfy_q;  // rd_y of the slot-0 dual load

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wf_valid
    if (!rst_ni) begin
      wf_valid_q <= '0;
    end else if (!stall_w_i) begin
      wf_valid_q <= (stall_e2_i || flush_i) ? '0 : e2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_wf_data
    if (!stall_w_i && !stall_e2_i) begin
      for (int unsigned s = 0; s < NUM_SLOT; s++) begin
        wf_q[s].result <= e2_result_i[s];
        wf_q[s].res_v  <= e2_res_v_i[s];
        wf_q[s].rd_we  <= e2_q[s].rd_we;
        wf_q[s].rd     <= e2_q[s].rd;
        wf_q[s].sf_we  <= e2_q[s].sf_we;
        wf_q[s].sf_idx <= e2_q[s].sf_idx;
        wf_q[s].sf_val <= e2_q[s].sf_val;
      end
      wfy_q.we   <= e2_q[0].rd2_we;
      wfy_q.rd   <= e2_q[0].rd2;
      wfy_q.data <= e2_rd2_data_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Forwarding
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_fwd
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      fwd_a[s] = fwd_mux(
        e1_r[s].sel_a,
        e1_r[s].opa,
        e2_q[0].result,
        e2_q[1].result,
        wf_q[0].result,
        wf_q[1].result,
        wfy_q.data
      );
      fwd_b[s] = fwd_mux(
        e1_r[s].sel_b,
        e1_r[s].opb,
        e2_q[0].result,
        e2_q[1].result,
        wf_q[0].result,
        wf_q[1].result,
        wfy_q.data
      );
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Flags as seen by E1: committed, then W writes, then E2 writes (younger wins)
  // -----------------------------------------------------------------------------------------------
  od_dflags_t [NUM_SLOT-1:0] e2_df;  // dynamic flags of the E2 results
  od_dflags_t [NUM_SLOT-1:0] w_df;  // dynamic flags of the W results
  od_dflags_t                wy_df;  // dynamic flags of the dual load's rd_y

  always_comb begin : p_result_flags
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      e2_df[p] = '{z: (e2_q[p].result == '0), s: e2_q[p].result[XLEN-1], v: e2_q[p].res_v};
      w_df[p]  = '{z: (wf_q[p].result == '0), s: wf_q[p].result[XLEN-1], v: wf_q[p].res_v};
    end
    wy_df = '{z: (wfy_q.data == '0), s: wfy_q.data[XLEN-1], v: 1'b0};
  end

  always_comb begin : p_sflags
    e1_sflags_o = sflags_i;
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      if (wf_valid_q[p] && wf_q[p].sf_we) begin
        e1_sflags_o[wf_q[p].sf_idx] = wf_q[p].sf_val;
      end
    end
    for (int unsigned p = 0; p < NUM_SLOT; p++) begin
      if (e2_valid_q[p] && e2_q[p].sf_we) begin
        e1_sflags_o[e2_q[p].sf_idx] = e2_q[p].sf_val;
      end
    end
  end

  always_comb begin : p_dflags
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      pr_idx_o[s]    = e1_r[s].dec.pred_reg;
      pe_dflags_o[s] = pr_dflags_i[s];
      for (int unsigned p = 0; p < NUM_SLOT; p++) begin
        if (wf_valid_q[p] && wf_q[p].rd_we && (wf_q[p].rd == e1_r[s].dec.pred_reg)) begin
          pe_dflags_o[s] = w_df[p];
        end
      end
      if (wf_valid_q[0] && wfy_q.we && (wfy_q.rd == e1_r[s].dec.pred_reg)) begin
        pe_dflags_o[s] = wy_df;
      end
      for (int unsigned p = 0; p < NUM_SLOT; p++) begin
        if (e2_valid_q[p] && e2_q[p].rd_we && (e2_q[p].rd == e1_r[s].dec.pred_reg)) begin
          pe_dflags_o[s] = e2_df[p];
        end
      end
    end
    // An accumulator predicate (MAC class, slot 1 only): od_mac's port shows the W result or the
    // committed value; the scoreboard keeps a writer of that accumulator out of E2 meanwhile.
    if (e1_r[1].dec.pred_acc) begin
      pe_dflags_o[1] = mac_pr_dflags_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Predicate and flag logic
  // -----------------------------------------------------------------------------------------------
  logic [NUM_SLOT-1:0] is_brf;
  logic [NUM_SLOT-1:0] pred_off;

  always_comb begin : p_pred
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      pe_pred_o[s] = e1_r[s].dec.pred;
      fl_op_o[s] = e1_r[s].dec.flog_op;
      fl_fs1_o[s] = e1_r[s].dec.fs1;
      fl_fs2_o[s] = e1_r[s].dec.fs2;
      is_brf[s] = e1_r[s].dec.cf && (e1_r[s].dec.br_op == BR_BRF);
      // BRF uses its predicate as the branch condition and is never predicated off
      pred_off[s]  = e1_valid_q[s] && (e1_r[s].dec.pred != PRED_ALWAYS) && !pe_true_i[s] &&
                     !is_brf[s];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // ALUs
  // -----------------------------------------------------------------------------------------------
  word_t [NUM_SLOT-1:0] alu_result;
  logic  [NUM_SLOT-1:0] alu_cmp;
  logic  [NUM_SLOT-1:0] alu_sat;

  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_alu
    od_alu #(
        .Cfg(Cfg)
    ) u_alu (
        .op_i    (e1_r[s].dec.alu_op),
        .a_i     (fwd_a[s]),
        .b_i     (fwd_b[s]),
        .result_o(alu_result[s]),
        .cmp_o   (alu_cmp[s]),
        .sat_o   (alu_sat[s])
    );
  end

  // -----------------------------------------------------------------------------------------------
  // Slot 0: branch unit
  // -----------------------------------------------------------------------------------------------
  logic br_valid;
  logic br_resolve;
  word_t br_next_pc;
  logic br_mispredict;
  logic mispredict_kill;
  logic [NUM_SLOT-1:0] kill;
  od_redirect_t br_redirect;  // the branch unit's; merged with the loop-setup redirect

  // pc + offset of BEQ..BGEU, BRF and JAL from the D/E1 register, in parallel with the condition
  word_t br_target;

  assign br_target  = e1_r[0].pc + e1_r[0].dec.imm;
  assign br_valid   = e1_valid_q[0] && e1_r[0].dec.cf;
  assign br_resolve = !stall_e1_i && !flush_i && !irq_kill_i;

  od_branch_unit #(
      .Cfg(Cfg)
  ) u_branch_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (br_valid),
      .resolve_i    (br_resolve),
      .op_i         (e1_r[0].dec.br_op),
      .kind_i       (e1_r[0].dec.cf_kind),
      .pc_i         (e1_r[0].pc),
      .rvc_i        (e1_r[0].rvc),
      .imm_i        (e1_r[0].dec.imm),
      .target_i     (br_target),
      .seq_pc_i     (e1_r[0].seq_pc),
      .pred_taken_i (e1_r[0].pred_taken),
      .pred_target_i(e1_r[0].pred_target),
      .loop_edge_i  (e1_r[0].loop_end != 2'b00),
      .a_i          (fwd_a[0]),
      .b_i          (fwd_b[0]),
      .cond_i       (pe_true_i[0]),
      .next_pc_o    (br_next_pc),
      .mispredict_o (br_mispredict),
      .redirect_o   (br_redirect),
      .bp_update_o  (bp_update_o)
  );

  // a resolved mispredict discards the bundle in D and a younger slot-1 instruction
  assign mispredict_kill = br_resolve && br_mispredict;
  assign mispredict_o    = mispredict_kill;
  assign kill[0]         = flush_i || irq_kill_i;
  assign kill[1]         = flush_i || irq_kill_i || (mispredict_kill && e1_r[0].older);
  assign e1_kill_o       = kill;

  // -----------------------------------------------------------------------------------------------
  // Slot 0: loop setup. It issues alone, so nothing younger is in E1 and its redirect only
  // discards D. The distance rule (doc/hwloop.rst, Loop setup): the body is far when its last
  // parcel is LP_FAR_LINES fetch lines or more after the setup's line, i.e.
  // {pc[2:1], 0} + offset >= 8 * LP_FAR_LINES + 2; a setup that fetch marked as the end of the
  // other loop's body continues at that loop's start and takes no close redirect.
  // -----------------------------------------------------------------------------------------------
  localparam int unsigned LpFarBytes = 8 * LP_FAR_LINES + 2;

  typedef logic [12:0] lp_dist_t;

  logic     lp_go;
  logic     lp_zero;
  logic     lp_close;
  lp_dist_t lp_dist;
  word_t    lp_end;
  word_t    lp_last;  // last parcel of the body, from its own adder (no decrement after it)
  word_t    lp_count;
  logic     lp_redir;
  logic     lp_redir_q;
  word_t    lp_redir_pc_q;

  assign lp_end   = e1_r[0].pc + {20'b0, e1_r[0].dec.lp_end_off};
  assign lp_last  = e1_r[0].pc + {20'b0, e1_r[0].dec.lp_end_off - 12'd2};
  assign lp_count = e1_r[0].dec.lp_cnt_imm ? e1_r[0].dec.imm : fwd_a[0];
  assign lp_go    = e1_valid_q[0] && e1_r[0].dec.lp_setup && !pred_off[0] && br_resolve;
  assign lp_zero  = (lp_count == '0);
  assign lp_dist  = lp_dist_t'({e1_r[0].pc[2:1], 1'b0}) + lp_dist_t'(e1_r[0].dec.lp_end_off);
  assign lp_close = (lp_dist < lp_dist_t'(LpFarBytes)) && (e1_r[0].loop_end == 2'b00);
  assign lp_redir = lp_go && (lp_zero || lp_close);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_lp_redir_valid
    if (!rst_ni) begin
      lp_redir_q <= 1'b0;
    end else begin
      lp_redir_q <= lp_redir;
    end
  end

  always_ff @(posedge clk_i) begin : p_lp_redir_pc
    if (lp_go) begin
      lp_redir_pc_q <= lp_zero ? lp_end : e1_r[0].seq_pc;
    end
  end

  assign lp_wr_o    = lp_go;
  assign lp_lid_o   = e1_r[0].dec.lp_id;
  assign lp_start_o = e1_r[0].seq_pc;
  assign lp_last_o  = lp_last;
  assign lp_count_o = lp_count;
  assign lp_kill_o  = lp_redir;

  // A setup is not a control transfer: the two redirects never come together (asserted).
  always_comb begin : p_redirect_br
    redirect_br_o = br_redirect;
    if (lp_redir_q) begin
      redirect_br_o.valid = 1'b1;
      redirect_br_o.pc    = lp_redir_pc_q;
      redirect_br_o.cause = REDIR_LOOP;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Slot 0: CSR read and LSU request
  // -----------------------------------------------------------------------------------------------
  logic  csr_access;
  word_t csr_new;

  assign csr_access = e1_valid_q[0] && (e1_r[0].dec.unit == UNIT_CSR);

  always_comb begin : p_csr_req
    csr_rd_req_o.re   = csr_access;
    csr_rd_req_o.addr = e1_r[0].dec.csr_addr;
    csr_rd_we_o       = e1_r[0].dec.csr_we;
    // the read-back comes in the cycle after a CSR instruction left W, when E1 is empty
    if (csr_rb_i.re) begin
      csr_rd_req_o = csr_rb_i;
      csr_rd_we_o  = 1'b0;
    end
  end

  // The new value reads the CSR read data: apart from the request, so that the request does not
  // appear to depend on its own response
  always_comb begin : p_csr_new
    case (e1_r[0].dec.csr_op)
      CSROP_RS: csr_new = csr_rdata_i | fwd_a[0];
      CSROP_RC: csr_new = csr_rdata_i & ~fwd_a[0];
      CSROP_RW: csr_new = fwd_a[0];
      default:  csr_new = fwd_a[0];
    endcase
  end

  always_comb begin : p_lsu_req
    // valid and op come straight from the D/E1 register (the LSU's hold uses them)
    lsu_req_o.valid   = e1_valid_q[0] && (e1_r[0].dec.lsu_op != LSU_NONE);
    lsu_req_o.op      = e1_r[0].dec.lsu_op;
    lsu_req_o.size    = e1_r[0].dec.lsu_size;
    lsu_req_o.uns     = e1_r[0].dec.lsu_uns;
    lsu_req_o.fp      = e1_r[0].dec.lsu_fp;
    lsu_req_o.ar_form = e1_r[0].dec.lsu_ar_form;
    lsu_req_o.amode   = e1_r[0].dec.lsu_amode;
    lsu_req_o.ar      = e1_r[0].dec.lsu_ar;
    lsu_req_o.ar_y    = e1_r[0].dec.lsu_ar_y;
    lsu_req_o.ar_sel  = e1_r[0].dec.lsu_ar_sel;
    lsu_req_o.base    = fwd_a[0];
    lsu_req_o.offset  = e1_r[0].dec.imm;
    lsu_req_o.index   = fwd_a[0];
    lsu_req_o.wdata   = e1_r[0].dec.lsu_fp ? fp_st_data_i : fwd_b[0];
  end

  assign lsu_pred_off_o = pred_off[0];

  // -----------------------------------------------------------------------------------------------
  // Slot 1: multiplier, divider and the MAC request
  // -----------------------------------------------------------------------------------------------
  logic  div_start;
  logic  div_done;
  word_t div_result;

  od_mul #(
      .Cfg(Cfg)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (e1_valid_q[1] && (e1_r[1].dec.unit == UNIT_MUL) && !kill[1]),
      .op_i     (e1_r[1].dec.mul_op),
      .a_i      (fwd_a[1]),
      .b_i      (fwd_b[1]),
      .e1_adv_i (!stall_e1_i),
      .e2_adv_i (!stall_e2_i),
      .kill_e2_i(flush_i),
      .valid_o  (mul_valid_o),
      .result_o (mul_result_o)
  );

  assign div_start = e1_valid_q[1] && (e1_r[1].dec.unit == UNIT_DIV);

  od_div #(
      .Cfg(Cfg)
  ) u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (div_start),
      .op_i    (e1_r[1].dec.div_op),
      .a_i     (fwd_a[1]),
      .b_i     (fwd_b[1]),
      .e1_adv_i(!stall_e1_i),
      // the kill of its own slot: a flush, an interrupt take, or a mispredict of an older branch
      // in slot 0
      .cancel_i(kill[1]),
      // the E1 hold uses done_o; busy is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .busy_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .done_o  (div_done),
      .result_o(div_result)
  );

  // the divide holds E1 until its fixed latency has elapsed (registered done)
  assign div_wait_o = div_start && !div_done;

  // The MAC request is not masked with the kills (od_mac takes kill_e1 separately); the
  // predicate outcome only reaches its E2 register.
  assign mac_req_o = od_mac_pkg::mac_req_from_instr(
      e1_valid_q[1] && (e1_r[1].dec.unit == UNIT_MAC), e1_r[1].raw, fwd_a[1], fwd_b[1]
  );
  assign mac_pred_off_o = pred_off[1];

  // FPU request (not masked with the kills, like the MAC request; od_fpu takes the slot-1 kill)
  assign fpu_valid_o = e1_valid_q[1] && (e1_r[1].dec.unit == UNIT_FPU);
  assign fpu_instr_o = e1_r[1].raw;
  assign fpu_gpr_a_o = fwd_a[1];
  assign fpu_gpr_b_o = fwd_b[1];

  // -----------------------------------------------------------------------------------------------
  // E1 results and the E2 records
  // -----------------------------------------------------------------------------------------------
  od_e2_rec_t [NUM_SLOT-1:0] e2_d;

  function automatic word_t store_data(word_t d, logic [1:0] size);
    case (size)
      2'd0:    return {24'b0, d[7:0]};
      2'd1:    return {16'b0, d[15:0]};
      default: return d;
    endcase
  endfunction

  always_comb begin : p_e2_rec
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      e2_d[s].older = e1_r[s].older;
      e2_d[s].pc = e1_r[s].pc;
      e2_d[s].raw = e1_r[s].raw;
      e2_d[s].rvc = e1_r[s].rvc;
      e2_d[s].pred_off = pred_off[s];
      e2_d[s].serial = e1_r[s].dec.serial;
      e2_d[s].unit = e1_r[s].dec.unit;
      e2_d[s].exc = e1_r[s].dec.exc;
      e2_d[s].cause = e1_r[s].dec.exc_cause;
      e2_d[s].tval = e1_r[s].dec.exc_tval;
      // a fetch-side loop back edge after a non-branch continues at the loop start
      e2_d[s].next_pc   = ((e1_r[s].loop_end != 2'b00) && e1_r[s].pred_taken) ?
                          e1_r[s].pred_target : e1_r[s].seq_pc;
      // the link address of JAL/JALR; every other E1 result but CSR and DIV is the ALU's
      e2_d[s].result = (e1_r[s].dec.unit == UNIT_BR) ? e1_r[s].seq_pc : alu_result[s];
      e2_d[s].res_v = (e1_r[s].dec.unit == UNIT_ALU) && alu_sat[s];
      e2_d[s].rd_we = e1_r[s].dec.rd_we && !pred_off[s];
      e2_d[s].rd = e1_r[s].dec.rd;
      e2_d[s].rd2_we = e1_r[s].dec.rd2_we && !pred_off[s];
      e2_d[s].rd2 = e1_r[s].dec.rd2;
      e2_d[s].frd_we = e1_r[s].dec.frd_we && !pred_off[s];
      e2_d[s].frd = e1_r[s].dec.frd;
      e2_d[s].sf_we = e1_r[s].dec.sf_we && !pred_off[s];
      e2_d[s].sf_idx = e1_r[s].dec.sf_idx;
      e2_d[s].sf_val = (e1_r[s].dec.unit == UNIT_FLOG) ? fl_result_i[s] : alu_cmp[s];
      e2_d[s].csr_we = 1'b0;
      e2_d[s].csr_addr = e1_r[s].dec.csr_addr;
      e2_d[s].csr_wdata = '0;
      e2_d[s].mret = e1_r[s].dec.mret;
      e2_d[s].wfi = e1_r[s].dec.wfi;
      e2_d[s].fencei = e1_r[s].dec.fencei;
      e2_d[s].badpred = e1_r[s].dec.badpred;
      e2_d[s].lsu_op = e1_r[s].dec.lsu_op;
      e2_d[s].lsu_size = e1_r[s].dec.lsu_size;
      e2_d[s].st_data = store_data(fwd_b[s], e1_r[s].dec.lsu_size);
      e2_d[s].seq_pc = e1_r[s].seq_pc;
      e2_d[s].loop_end = e1_r[s].loop_end;
      e2_d[s].cf_taken = 1'b0;
      e2_d[s].lp_valid = 1'b0;
      e2_d[s].lp_lid = e1_r[s].dec.lp_id;
      e2_d[s].lp_end = '0;
      e2_d[s].lp_count = '0;
      e2_d[s].lbctl_valid = 1'b0;
      e2_d[s].lbctl_op = e1_r[s].dec.imm[1:0];
    end
    // slot 0: loop setup (issued alone, slot 0 only): end = pc + offset, count = x[rs1] or the
    // immediate; LBCTL
    e2_d[0].lp_valid    = e1_r[0].dec.lp_setup && !pred_off[0];
    e2_d[0].lp_end      = lp_end;
    e2_d[0].lp_count    = lp_count;
    e2_d[0].lbctl_valid = e1_r[0].dec.lbctl && !pred_off[0];
    e2_d[0].cf_taken    = e1_r[0].dec.cf && bp_update_o.taken;
    // slot 0: control transfer, CSR access
    if (e1_r[0].dec.cf) begin
      e2_d[0].next_pc = br_next_pc;
    end
    if (e1_r[0].dec.unit == UNIT_CSR) begin
      e2_d[0].result    = csr_rdata_i;
      e2_d[0].csr_we    = e1_r[0].dec.csr_we && !csr_illegal_i;
      e2_d[0].csr_wdata = csr_new;
      if (csr_illegal_i) begin
        e2_d[0].exc   = 1'b1;
        e2_d[0].cause = EXC_ILLEGAL;
        e2_d[0].tval  = e1_r[0].rvc ? {16'b0, e1_r[0].raw[15:0]} : e1_r[0].raw;
        e2_d[0].rd_we = 1'b0;
      end
    end
    // slot 0: FSW store data from the FPR side
    if (e1_r[0].dec.lsu_fp) begin
      e2_d[0].st_data = fp_st_data_i;
    end
    // slot 1: divide result when it leaves E1
    if (e1_r[1].dec.unit == UNIT_DIV) begin
      e2_d[1].result = div_result;
    end
  end

  always_comb begin : p_wr_ok
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      // the predicate outcome only: kills also discard the bundle in D, so the forwarding
      // selects never need them, and the scoreboard applies them to its valid bits
      e1_wr_ok_o[s] = e1_valid_q[s] && !pred_off[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_e2_valid
    if (!rst_ni) begin
      e2_valid_q <= '0;
    end else if (flush_i) begin
      e2_valid_q <= '0;
    end else if (!stall_e2_i) begin
      e2_valid_q <= stall_e1_i ? '0 : (e1_valid_q & ~kill);
    end
  end

  always_ff @(posedge clk_i) begin : p_e2_data
    if (!stall_e2_i && !stall_e1_i) begin
      e2_q <= e2_d;
    end
  end

  assign e2_valid_o = e2_valid_q;
  assign e2_rec_o   = e2_q;

  always_comb begin : p_e1_result
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      e1_result_o[s] = e2_d[s].result;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar s = 0; s < NUM_SLOT; s++) begin : g_assert
    a_sel_a_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid_q[s] |-> $onehot(
        e1_r[s].sel_a
    ))
    else $error("od_core_ex: operand A forwarding select not one-hot");
    a_sel_b_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid_q[s] |-> $onehot(
        e1_r[s].sel_b
    ))
    else $error("od_core_ex: operand B forwarding select not one-hot");
    // a forwarding source in E2 holds an E1 result (late results interlock in D): loads and
    // ARRD in slot 0, multiplies and MAC extracts in slot 1
    a_fwd_e2s0_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (e1_valid_q[s] && ((e1_r[s].sel_a.e2s0 || e1_r[s].sel_b.e2s0) && e2_valid_q[0])) |->
      (e2_q[0].unit != UNIT_LSU))
    else $error("od_core_ex: forwarding from a late slot-0 result in E2");
    a_fwd_e2s1_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (e1_valid_q[s] && ((e1_r[s].sel_a.e2s1 || e1_r[s].sel_b.e2s1) && e2_valid_q[1])) |->
      ((e2_q[1].unit != UNIT_MUL) && (e2_q[1].unit != UNIT_MAC) && (e2_q[1].unit != UNIT_FPU)))
    else $error("od_core_ex: forwarding from a late slot-1 result in E2");
  end
  a_slot_classes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_valid_q[0] && (e1_r[0].dec.unit inside {UNIT_MUL, UNIT_DIV, UNIT_MAC, UNIT_FPU}))) &&
    (!(e1_valid_q[1] && ((e1_r[1].dec.unit inside {UNIT_LSU, UNIT_BR, UNIT_CSR}) ||
                          e1_r[1].dec.cf || (e1_r[1].dec.lsu_op != LSU_NONE)))))
  else $error("od_core_ex: instruction in a slot that cannot execute it");
  a_one_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (e1_valid_q != '0) |-> $onehot(
      e1_valid_q & {e1_r[1].older, e1_r[0].older}
  ))
  else $error("od_core_ex: E1 bundle without exactly one older instruction");
  a_rb_e1_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_rb_i.re |-> (e1_valid_q == '0))
  else $error("od_core_ex: CSR read-back while E1 holds an instruction");
  a_serial_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e1_serial_o |-> $onehot(e1_valid_q))
  else $error("od_core_ex: serializing instruction paired");
  a_lp_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (e1_valid_q[0] && e1_r[0].dec.lp_setup) |-> !e1_valid_q[1])
  else $error("od_core_ex: loop setup paired");
  a_lp_redir_not_br :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lp_redir_q && br_redirect.valid))
  else $error("od_core_ex: loop-setup and branch redirect together");
  // accumulator predicates exist only on MAC-class instructions, which run in slot 1
  a_pred_acc_slot1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(e1_valid_q[0] && e1_r[0].dec.pred_acc))
  else $error("od_core_ex: accumulator predicate in slot 0");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
