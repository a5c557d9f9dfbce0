// od_core_retire: retire-record assembly of od_core's W stage.
// Function: forms one record per W instruction leaving (rec[0] older) from the W records, their
// commit decisions and the committed static flags after each write; marks the first record after
// an interrupt entry (intr_before, intr_ovf, ID and priority from od_trap) and reports to od_trap
// that an instruction leaves W and the next PC after the youngest leaving. Two records leave
// late, each while nothing else retires: a committed CSR write one cycle after W, with the value
// read back through the idle E1 read port (the CSR's owner applied its write rules); a
// tail-chaining MRET when fetch has read the chained vector, with next_pc the handler address.
// Every record then passes a retire register, the FW cycle of an FPU instruction that left W,
// which fills in the FPU's FPR value and the fflags after the instruction. The extension-state
// writes (loop setup, ARWR of m, b, l, LBCTL) come from the W record and the committed lock mode.
// Latency: one cycle from W (retire register); the two late records one more register each.
// Handshakes: none.
module od_core_retire
  import od_pkg::*;
  import od_core_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL
) (
    // Clock and reset
    input  logic                                  clk_i,            // clock
    input  logic                                  rst_ni,           // reset, active low
    // W records in age order and their outcome (od_core_wb)
    input  od_w_rec_t                             wo_i,             // older record
    input  od_w_rec_t                             wy_i,             // younger record
    input  logic                                  old_s_i,          // slot of the older record
    input  logic                                  o_leave_i,        // the older leaves W
    input  logic                                  y_leave_i,        // the younger leaves W
    input  logic                                  o_commit_i,       // the older commits
    input  logic                                  y_commit_i,       // the younger commits
    input  logic                  [NUM_SFLAG-1:0] sf_after_o_i,     // static flags after the older
    input  logic                  [NUM_SFLAG-1:0] sf_after_y_i,     // ... and after the younger
    input  word_t                 [ NUM_SLOT-1:0] next_pc_i,        // next PC unless taken (age)
    input  word_t                                 trap_pc_i,        // exception entry
    input  word_t                                 mret_pc_i,        // next PC of an MRET
    // MAC W stage (accumulator writes of the slot-1 instruction)
    input  logic                  [  NUM_ACC-1:0] mac_acc_we_i,     // accumulators written
    input  acc_t                  [          1:0] mac_acc_wdata_i,  // [0] lower, [1] upper index
    // Interrupt marks (od_trap)
    input  logic                                  intr_mark_i,      // mark the next record leaving
    input  logic                                  intr_ovf_i,       // ... as an overflow trap
    input  od_irq_pkg::irq_id_t                   intr_id_i,        // entered or chained source
    input  od_irq_pkg::irq_prio_t                 intr_prio_i,      // its priority
    input  logic                                  mret_chain_i,     // the MRET in W chains
    input  logic                                  mret_ufl_i,       // ... raises the underflow
    input  logic                                  vec_valid_i,      // handler redirect (od_fetch)
    input  word_t                                 vec_pc_i,         // its PC, the handler address
    output logic                                  w_retire_o,       // an instruction leaves W
    output word_t                                 w_next_pc_o,      // next PC after the youngest
    // CSR read-back of a committed CSR write
    output od_csr_rd_req_t                        csr_rb_o,         // read in the next cycle
    input  word_t                                 csr_rdata_i,      // its read data
    // FPU FW write (the slot-1 FPU instruction of the last W) and the committed fflags
    input  logic                                  fpr_we_i,         // FPR write of the FPU
    input  word_t                                 fpr_wdata_i,      // its value
    input  logic                  [          4:0] fpr_fflags_i,     // its flags
    input  logic                  [          4:0] fflags_i,         // committed fflags
    // Committed loop-buffer lock mode (od_hwloop), the lock bit of an unlock or invalidate
    input  logic                                  lb_lock_i,        // odlbctl[0]
    // Retire interface
    output od_retire_bundle_t                     retire_o          // rec[0] older
);

  import od_dec_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NUM_SLOT != 2) begin : g_check_slots
    $error("od_core_retire: built for two slots");
  end
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_core_retire: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Extension-state writes
  // -----------------------------------------------------------------------------------------------
  // LBCTL operations, odlbctl bits and ARWR fields: od_isa_pkg (LB_*, ODLBCTL_*, ARSEL_*)

  // odlbctl as the CSR write with the effect of an LBCTL: the lock mode after it (unchanged by
  // unlock and invalidate) and the command bits
  function automatic word_t lbctl_value(logic [1:0] op, logic lock);
    word_t v;
    v = '0;
    unique case (op)
      od_isa_pkg::LB_LOCK_OFF: v[od_isa_pkg::ODLBCTL_LOCK] = 1'b0;
      od_isa_pkg::LB_LOCK_ON:  v[od_isa_pkg::ODLBCTL_LOCK] = 1'b1;
      od_isa_pkg::LB_UNLOCK: begin
        v[od_isa_pkg::ODLBCTL_LOCK]   = lock;
        v[od_isa_pkg::ODLBCTL_UNLOCK] = 1'b1;
      end
      od_isa_pkg::LB_INVAL: begin
        v[od_isa_pkg::ODLBCTL_LOCK]  = lock;
        v[od_isa_pkg::ODLBCTL_INVAL] = 1'b1;
      end
    endcase
    return v;
  endfunction

  // CSR number of m, b or l of an address register (the ARWR of a is a pointer update)
  function automatic xs_reg_t ar_csr(logic [1:0] sel, ar_idx_t idx);
    xs_reg_t base;
    unique case (sel)
      od_isa_pkg::ARSEL_M: base = od_isa_pkg::CSR_AR_M0;
      od_isa_pkg::ARSEL_B: base = od_isa_pkg::CSR_AR_B0;
      default:             base = od_isa_pkg::CSR_AR_L0;
    endcase
    return base | xs_reg_t'(idx);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Records
  // -----------------------------------------------------------------------------------------------
  function automatic od_retire_t retire_rec(od_w_rec_t w, logic valid, logic cmt,
                                            logic [NUM_SFLAG-1:0] sf_after, word_t trap_pc,
                                            word_t ret_pc, word_t nxt_pc, logic lb_lock);
    od_retire_t r;
    r            = '0;
    r.valid      = valid;
    r.pc         = w.ins.pc;
    r.raw        = w.ins.raw;
    r.rvc        = w.ins.rvc;
    r.pred_off   = w.ins.pred_off && !w.ins.exc;
    r.trap       = w.ins.exc;
    r.trap_cause = w.ins.exc ? w.ins.cause : '0;
    r.trap_tval  = w.ins.exc ? w.ins.tval : '0;
    r.gpr_we     = cmt && w.ins.rd_we;
    r.gpr_waddr  = w.ins.rd;
    r.gpr_wdata  = w.ins.result;
    r.gpr2_we    = cmt && w.ins.rd2_we;
    r.gpr2_waddr = w.ins.rd2;
    r.gpr2_wdata = w.rd2_data;
    // FLW data is here; an FPU result is filled in one cycle later (p_retire_fp)
    r.fpr_we     = cmt && w.ins.frd_we;
    r.fpr_waddr  = w.ins.frd;
    r.fpr_wdata  = w.ins.result;
    r.fflags_we  = cmt && (w.ins.unit == UNIT_FPU) && !w.ins.pred_off;
    r.ar_we      = cmt ? w.ar_we : 2'b00;
    r.ar_idx     = w.ar_idx;
    r.ar_wdata   = w.ar_wdata;
    // loop setup (start pc + 4 is the W record's pc + length), ARWR of m, b, l, LBCTL; loop
    // addresses are halfword aligned (bit 0 of the registers is 0)
    if (w.ins.lp_valid) begin
      r.xs_we                 = {NUM_XS_WR{cmt}};
      r.xs_idx[XS_LP_START]   = w.ins.lp_lid ? od_isa_pkg::CSR_LP1START : od_isa_pkg::CSR_LP0START;
      r.xs_idx[XS_LP_END]     = w.ins.lp_lid ? od_isa_pkg::CSR_LP1END : od_isa_pkg::CSR_LP0END;
      r.xs_idx[XS_LP_COUNT]   = w.ins.lp_lid ? od_isa_pkg::CSR_LP1COUNT : od_isa_pkg::CSR_LP0COUNT;
      r.xs_wdata[XS_LP_START] = {w.ins.seq_pc[31:1], 1'b0};
      r.xs_wdata[XS_LP_END]   = {w.ins.lp_end[31:1], 1'b0};
      r.xs_wdata[XS_LP_COUNT] = w.ins.lp_count;
    end else if (w.ins.lbctl_valid) begin
      r.xs_we[XS_ONE]    = cmt;
      r.xs_idx[XS_ONE]   = od_isa_pkg::CSR_ODLBCTL;
      r.xs_wdata[XS_ONE] = lbctl_value(w.ins.lbctl_op, lb_lock);
    end else if (w.arwr_we) begin
      r.xs_we[XS_ONE]    = cmt;
      r.xs_idx[XS_ONE]   = ar_csr(w.arwr_sel, w.ar_idx[0]);
      r.xs_wdata[XS_ONE] = w.ar_wdata[0];
    end
    r.sflag_we    = cmt && w.ins.sf_we;
    r.sflag_wdata = sf_after;
    r.csr_we      = cmt && w.ins.csr_we;
    r.csr_addr    = w.ins.csr_addr;
    r.csr_wdata   = w.ins.csr_wdata;
    if (cmt) begin
      r.mem = w.mem;
    end
    r.taken = w.ins.cf_taken && !w.ins.exc;
    if (w.ins.exc) begin
      r.next_pc = trap_pc;
    end else if (w.ins.mret) begin
      r.next_pc = ret_pc;
    end else if (w.ins.cf_taken) begin
      r.next_pc = w.ins.next_pc;
    end else begin
      r.next_pc = nxt_pc;
    end
    return r;
  endfunction

  od_retire_t [NUM_SLOT-1:0] rec;

  always_comb begin : p_rec
    rec[0] = retire_rec(wo_i, o_leave_i, o_commit_i, sf_after_o_i, trap_pc_i, mret_pc_i,
                        next_pc_i[0], lb_lock_i);
    rec[1] = retire_rec(wy_i, y_leave_i, y_commit_i, sf_after_y_i, trap_pc_i, mret_pc_i,
                        next_pc_i[1], lb_lock_i);
    // an MRET with no hardware entry and a spilled one traps (shadow-stack underflow)
    if (mret_ufl_i) begin
      rec[0].trap       = 1'b1;
      rec[0].trap_cause = od_isa_pkg::EXC_SS_UNDERFLOW;
      rec[0].trap_tval  = '0;
      rec[0].taken      = 1'b0;
      rec[0].next_pc    = trap_pc_i;
    end
    // accumulator writes of the slot-1 instruction (od_mac's W stage; 0 unless it is MAC class
    // and not predicated off)
    rec[!old_s_i].acc_we    = (old_s_i ? o_commit_i : y_commit_i) ? mac_acc_we_i : '0;
    rec[!old_s_i].acc_wdata = mac_acc_wdata_i;
    // the first record after an interrupt entry (od_trap holds the mark until one leaves)
    rec[0].intr_before      = intr_mark_i;
    rec[0].intr_ovf         = intr_mark_i && intr_ovf_i;
    if (intr_mark_i) begin
      rec[0].intr_id   = intr_id_i;
      rec[0].intr_prio = intr_prio_i;
    end
    // a tail-chaining MRET (serializing, so alone in W): the chained source. An MRET that is the
    // first instruction of a handler and chains carries both marks; the chained ID wins.
    if (mret_chain_i) begin
      rec[0].tail_chain = 1'b1;
      rec[0].intr_id    = intr_id_i;
      rec[0].intr_prio  = intr_prio_i;
    end
  end

  assign w_retire_o  = o_leave_i;
  assign w_next_pc_o = y_leave_i ? rec[1].next_pc : rec[0].next_pc;

  // -----------------------------------------------------------------------------------------------
  // Late records. A CSR instruction is serializing: in the cycle after it leaves W, W and E1 are
  // empty, so the record can take rec[0] and the read-back can use the E1 read port. A chaining
  // MRET flushes everything younger, and the chained handler's first instruction reaches W only
  // after fetch has read the vector (the handler redirect of od_fetch).
  // -----------------------------------------------------------------------------------------------
  logic       rb_set;  // rec[0] is a committed CSR write
  logic       rb_valid_q;
  od_retire_t rb_rec_q;
  logic       ch_set;  // rec[0] is a tail-chaining MRET
  logic       ch_valid_q;
  od_retire_t ch_rec_q;
  logic       ch_out;  // the chaining MRET's record leaves this cycle

  assign rb_set = rec[0].valid && rec[0].csr_we;
  assign ch_set = rec[0].valid && mret_chain_i;
  assign ch_out = ch_valid_q && vec_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_late_valid
    if (!rst_ni) begin
      rb_valid_q <= 1'b0;
      ch_valid_q <= 1'b0;
    end else begin
      rb_valid_q <= rb_set;
      ch_valid_q <= ch_set || (ch_valid_q && !ch_out);
    end
  end

  always_ff @(posedge clk_i) begin : p_late_rec
    if (rb_set) begin
      rb_rec_q <= rec[0];
    end
    if (ch_set) begin
      ch_rec_q <= rec[0];
    end
  end

  od_retire_bundle_t retire_w;  // records of the instructions leaving W and the late records

  always_comb begin : p_retire_w
    retire_w = rec;
    if (rb_set || ch_set) begin
      retire_w[0].valid = 1'b0;
    end
    if (rb_valid_q) begin
      retire_w[0]           = rb_rec_q;
      retire_w[0].csr_wdata = csr_rdata_i;
    end
    // the chained source may have been replaced by a late arrival until the vector word was
    // read: od_trap shows the final one while the record waits
    if (ch_out) begin
      retire_w[0]           = ch_rec_q;
      retire_w[0].next_pc   = vec_pc_i;
      retire_w[0].intr_id   = intr_id_i;
      retire_w[0].intr_prio = intr_prio_i;
    end
    csr_rb_o.re   = rb_valid_q;
    csr_rb_o.addr = rb_rec_q.csr_addr;
  end

  // -----------------------------------------------------------------------------------------------
  // Retire register: one cycle after W, the FW cycle of an FPU instruction that left W. Valid bits
  // are reset; payloads load with their valid. fp_late_q marks the record of the slot-1 FPU
  // instruction with an FPR destination, whose value the FPU writes in this cycle.
  // -----------------------------------------------------------------------------------------------
  logic              [NUM_SLOT-1:0] ret_valid_q;
  od_retire_bundle_t                ret_q;
  logic              [NUM_SLOT-1:0] fp_late_d;
  logic              [NUM_SLOT-1:0] fp_late_q;

  always_comb begin : p_fp_late
    for (int unsigned k = 0; k < NUM_SLOT; k++) begin
      fp_late_d[k] = retire_w[k].fflags_we && retire_w[k].fpr_we;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ret_valid
    if (!rst_ni) begin
      ret_valid_q <= '0;
      fp_late_q   <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_SLOT; k++) begin
        ret_valid_q[k] <= retire_w[k].valid;
        fp_late_q[k]   <= retire_w[k].valid && fp_late_d[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin : p_ret_data
    for (int unsigned k = 0; k < NUM_SLOT; k++) begin
      if (retire_w[k].valid) begin
        ret_q[k] <= retire_w[k];
      end
    end
  end

  // fflags after the instruction: the committed flags, which already hold every older FP
  // instruction's and a GPR-destination instruction's own, plus the FW flags of this cycle,
  // which belong to this record's instruction when it has an FPR destination
  always_comb begin : p_retire_fp
    for (int unsigned k = 0; k < NUM_SLOT; k++) begin
      retire_o[k] = ret_q[k];
      retire_o[k].valid = ret_valid_q[k];
      retire_o[k].fflags_wdata = ret_q[k].fflags_we ? (fflags_i | (fpr_we_i ? fpr_fflags_i : '0)) :
                                 '0;
      if (fp_late_q[k]) begin
        retire_o[k].fpr_wdata = fpr_wdata_i;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_fp_late_fw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fp_late_q != '0) |-> fpr_we_i)
  else $error("od_core_retire: FPU record without the FPU's FW write");
  a_retire_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_o[1].valid |-> retire_o[0].valid)
  else $error("od_core_retire: younger retire record without the older one");
  a_rb_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rb_valid_q |-> !rec[0].valid && !rec[1].valid && !ch_valid_q)
  else $error("od_core_retire: retire in the cycle of a CSR read-back");
  a_chain_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ch_valid_q |-> !rec[0].valid && !rec[1].valid)
  else $error("od_core_retire: retire while a chaining MRET's record waits");
  a_chain_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ch_set |-> wo_i.ins.mret && !y_leave_i)
  else $error("od_core_retire: tail chain on an instruction other than a lone MRET");
  // an instruction makes one kind of extension-state write (loop setup, LBCTL or ARWR)
  a_xs_kind_o :
  assert property (@(posedge clk_i) disable iff (!rst_ni) o_leave_i |-> $onehot0(
      {wo_i.ins.lp_valid, wo_i.ins.lbctl_valid, wo_i.arwr_we}
  ))
  else $error("od_core_retire: older record with two kinds of extension-state write");
  a_xs_kind_y :
  assert property (@(posedge clk_i) disable iff (!rst_ni) y_leave_i |-> $onehot0(
      {wy_i.ins.lp_valid, wy_i.ins.lbctl_valid, wy_i.arwr_we}
  ))
  else $error("od_core_retire: younger record with two kinds of extension-state write");
  a_chain_vector :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ch_set |-> ##[1:32] ch_out)
  else $error("od_core_retire: chained vector not read within 32 cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
