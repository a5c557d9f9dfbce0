// od_core_wb: E2 result selection, the E2/W register and the W stage of od_core.
// Function: E2 completes each slot record with the LSU response (load data, both halves of the
// dual load, precise fault, access addresses, pointer updates), the multiplier or the MAC GPR
// result and registers it into W. W commits both slots in program order using the records'
// older flag: the older one commits unless it traps; the younger one commits unless it traps or
// the older one traps or refetches (FENCE.I, MRET, a non-branch predicted taken, a hardware-loop
// refetch of od_hwloop). The oldest exception is reported to od_trap with the younger's fate
// decided here; refetches go to od_trap as well. Commits write the register file (slot 0 rd,
// slot 1 rd, rd_y) and the branch file (in age order), broadcast the CSR write and commit the
// LSU and MAC instructions; od_core_retire forms the retire records (rec[0] older) with the
// interrupt marks. The retired-instruction count is registered for od_csr. For od_hwloop it
// gives the E2 end PCs and the W commits, taken transfers, loop marks, loop setup and LBCTL in
// age order, and takes its architectural next PCs (the retire record and every refetch PC of an
// instruction that is not a taken transfer) and its refetch request. The final E2 results also
// go out to od_core_ex's W forwarding registers (e2_result_o, e2_res_v_o, e2_rd2_data_o).
// FP: FPU GPR results join slot 1 in E2, an FLW writes the FPR file at W. Debug: the slot-0 E2
// access goes to the watchpoints, whose hits ride with the W record; a committing hit kills the
// younger and refetches like FENCE.I; under EBREAK_HALT an EBREAK in W neither traps nor commits.
// Latency: E2 to W one cycle; commit at the end of the W cycle. Handshakes: none.
module od_core_wb
  import od_pkg::*;
  import od_core_pkg::*;
#(
    parameter  od_pkg::od_cfg_t Cfg   = od_pkg::OD_CFG_NPU_CONTROL,
    localparam int unsigned     NumWp = (Cfg.num_watchpoints > 0) ? Cfg.num_watchpoints : 1
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // reset, active low
    // E2 records
    input logic [NUM_SLOT-1:0] e2_valid_i,  // E2 slot valid
    input od_e2_rec_t [NUM_SLOT-1:0] e2_rec_i,  // E2 records
    // E2 results
    input od_lsu_rsp_t lsu_rsp_i,  // slot-0 LSU response
    input logic mul_valid_i,  // slot-1 multiply
    input word_t mul_result_i,  // its result
    input logic mac_valid_i,  // slot-1 MAC-class instruction
    input word_t mac_result_i,  // its GPR result
    input logic mac_v_i,  // its V flag
    input logic fpu_gpr_i,  // slot-1 FPU GPR result in E2
    input word_t fpu_result_i,  // its value
    // Final E2 results entering W (the W forwarding registers of od_core_ex)
    output word_t [NUM_SLOT-1:0] e2_result_o,  // result per slot
    output logic [NUM_SLOT-1:0] e2_res_v_o,  // its V flag
    output word_t e2_rd2_data_o,  // rd_y of the dual load
    // MAC W stage (accumulator writes in flight, for the retire record)
    input logic [NUM_ACC-1:0] mac_acc_we_i,  // accumulators written
    input acc_t [1:0] mac_acc_wdata_i,  // [0] lower, [1] upper index
    // Stage control
    input logic stall_e2_i,  // E2 is held
    input logic stall_w_i,  // W is held (WFI)
    input logic flush_i,  // trap flush from W
    // W register
    output logic [NUM_SLOT-1:0] w_valid_o,  // W slot valid
    output od_w_rec_t [NUM_SLOT-1:0] w_rec_o,  // W records
    output logic w_serial_o,  // serializing in W
    // Register file writes: slot 0 rd, slot 1 rd, slot 0 rd_y
    output logic [2:0] rf_we_o,  // write enable
    output reg_idx_t [2:0] rf_waddr_o,  // register
    output word_t [2:0] rf_wdata_o,  // value
    // Branch file writes, in program order
    output logic [NUM_SLOT-1:0] sf_we_o,  // static flag write
    output sflag_idx_t [NUM_SLOT-1:0] sf_idx_o,  // flag index
    output logic [NUM_SLOT-1:0] sf_val_o,  // flag value
    output logic [2:0] df_we_o,  // GPR flag write
    output reg_idx_t [2:0] df_waddr_o,  // its register
    output od_dflags_t [2:0] df_flags_o,  // its flags
    input logic [NUM_SFLAG-1:0] sflags_i,  // committed flags
    // FPR writes: FLW at W (FPR file port 0); the FPU's FW write and the fflags for the record
    output logic fl_we_o,  // FLW commits
    output reg_idx_t fl_waddr_o,  // its FPR
    output word_t fl_wdata_o,  // its data
    output logic fs_dirty_o,  // an FPU instruction or FLW commits
    input logic fpr_we_i,  // FPU FW write (the slot-1 FPU instruction of the last W)
    input word_t fpr_wdata_i,  // its value
    input logic [4:0] fpr_fflags_i,  // its flags
    input logic [4:0] fflags_i,  // committed fflags
    // Committed loop-buffer lock mode (od_hwloop), for the LBCTL retire record
    input logic lb_lock_i,  // odlbctl[0]
    // CSR write and trap interface
    output od_csr_wr_t csr_wr_o,  // committed CSR write
    output od_trap_req_t trap_req_o,  // to od_trap
    output logic refetch_o,  // refetch after commit
    output word_t refetch_pc_o,  // refetch address
    input word_t trap_pc_i,  // exception entry
    // Hardware loops (od_hwloop), age order: [0] older
    output word_t [NUM_SLOT-1:0] hw_e2_end_pc_o,  // E2 pc + length
    output logic hw_w_load_o,  // E2/W register loads
    output logic [NUM_SLOT-1:0] hw_commit_o,  // leaves W committed
    output logic [NUM_SLOT-1:0] hw_taken_o,  // taken transfer or MRET
    output logic [NUM_SLOT-1:0][1:0] hw_mark_o,  // loop marks
    output logic hw_lp_valid_o,  // LPSETUP commits
    output logic hw_lp_lid_o,  // its loop
    output word_t hw_lp_end_o,  // its end
    output word_t hw_lp_count_o,  // its count
    output logic hw_lbctl_valid_o,  // LBCTL commits
    output logic [1:0] hw_lbctl_op_o,  // its operation
    input word_t [NUM_SLOT-1:0] hw_next_pc_i,  // next PC unless taken
    input logic hw_kill_young_i,  // the older refetches
    // every refetch goes to od_trap alike: the cause of the loop refetch is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input od_redirect_t hw_redirect_i,  // loop refetch request
    /* verilator lint_on UNUSEDSIGNAL */
    // Load-store unit and MAC unit
    output logic lsu_commit_o,  // slot 0 commits
    output logic mac_commit_o,  // slot 1 commits
    // Predictor update of a refetched non-branch
    output od_bp_update_t bp_update_o,  // kind CF_NONE
    // CSR read-back of a committed CSR write (value after the write, for the retire record)
    output od_csr_rd_req_t csr_rb_o,  // read in the next cycle
    input word_t csr_rdata_i,  // its read data
    // Interrupt entry and return (od_trap, od_fetch)
    input logic intr_mark_i,  // mark the next record leaving W
    input logic intr_ovf_i,  // ... as an overflow trap
    input od_irq_pkg::irq_id_t intr_id_i,  // entered or chained source
    input od_irq_pkg::irq_prio_t intr_prio_i,  // its priority
    input logic mret_chain_i,  // the MRET in W chains
    input logic mret_ufl_i,  // the MRET in W raises the underflow exception
    input word_t mret_next_pc_i,  // next PC of the MRET in W (od_trap)
    input logic vec_valid_i,  // handler redirect of a vector read (od_fetch)
    input word_t vec_pc_i,  // its PC, the handler address
    output logic w_retire_o,  // an instruction leaves W
    output word_t w_next_pc_o,  // next PC after the youngest leaving W
    // Counters and retire
    output logic [1:0] instret_inc_o,  // registered count
    output od_retire_bundle_t retire_o,  // rec[0] older
    // Debug: watchpoints (E2 access, hits into the W record, commit) and the EBREAK halt
    output od_dbg_pkg::od_dbg_acc_t dbg_e2_acc_o,  // slot-0 access performed in E2
    input logic [NumWp-1:0] dbg_wp_hit_i,  // watchpoints matching it (late)
    output logic [NumWp-1:0] dbg_wp_commit_o,  // the W instruction with these hits commits
    input logic dbg_ebreak_halt_i,  // CTRL.EBREAK_HALT: an EBREAK halts instead of trapping
    output logic dbg_ebreak_o  // the EBREAK in W halts: no commit, no trap
);

  import od_isa_pkg::*;
  import od_dec_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NUM_SLOT != 2) begin : g_check_slots
    $error("od_core_wb: built for two slots");
  end
  if (Cfg.fq_lines != 32'd4) begin : g_check_cfg
    $error("od_core_wb: unsupported configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // E2: final results, LSU fault and memory access of the retire record
  // -----------------------------------------------------------------------------------------------
  od_w_rec_t    [NUM_SLOT-1:0] w_d;
  logic                        lsu_fault;
  logic                        lsu_acc;  // the slot-0 access really happens
  od_mem_kind_e                lsu_kind;
  logic                        lsu_dual;

  assign lsu_fault = lsu_rsp_i.valid && lsu_rsp_i.fault && !e2_rec_i[0].pred_off &&
                     !e2_rec_i[0].exc;
  assign lsu_acc = !e2_rec_i[0].pred_off && !lsu_fault && !e2_rec_i[0].exc;
  assign lsu_dual = (e2_rec_i[0].lsu_op == LSU_DUAL);

  always_comb begin : p_lsu_kind
    case (e2_rec_i[0].lsu_op)
      LSU_LOAD, LSU_DUAL:                                  lsu_kind = MEMK_LOAD;
      LSU_STORE:                                           lsu_kind = MEMK_STORE;
      LSU_NONE, LSU_ARWR, LSU_ARRD, LSU_ARADDI, LSU_FENCE: lsu_kind = MEMK_NONE;
      default:                                             lsu_kind = MEMK_NONE;
    endcase
  end

  // Debug watchpoints compare the slot-0 access that is performed (E2 registers and the LSU's
  // E2 response); the hits travel with the instruction in the W record.
  always_comb begin : p_dbg_acc
    dbg_e2_acc_o        = '0;
    dbg_e2_acc_o.valid  = e2_valid_i[0] && lsu_acc && (lsu_kind != MEMK_NONE);
    dbg_e2_acc_o.we     = (lsu_kind == MEMK_STORE);
    dbg_e2_acc_o.size   = lsu_dual ? 2'd2 : e2_rec_i[0].lsu_size;
    dbg_e2_acc_o.addr   = lsu_rsp_i.addr;
    dbg_e2_acc_o.dual   = lsu_dual;
    dbg_e2_acc_o.addr_y = lsu_rsp_i.addr_y;
  end

  always_comb begin : p_w_rec
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      w_d[s]     = '0;
      w_d[s].ins = e2_rec_i[s];
    end
    // slot 0: load data, fault, memory access, pointer updates
    if (e2_rec_i[0].unit == UNIT_LSU) begin
      w_d[0].ins.result = lsu_rsp_i.rdata;
    end
    w_d[0].rd2_data = lsu_rsp_i.rdata_y;
    if (lsu_fault) begin
      w_d[0].ins.exc   = 1'b1;
      w_d[0].ins.cause = lsu_rsp_i.cause;
      w_d[0].ins.tval  = lsu_rsp_i.tval;
    end
    if (lsu_acc && (lsu_kind != MEMK_NONE)) begin
      w_d[0].mem[0].kind  = lsu_kind;
      w_d[0].mem[0].addr  = lsu_rsp_i.addr;
      w_d[0].mem[0].size  = e2_rec_i[0].lsu_size;
      w_d[0].mem[0].wdata = (lsu_kind == MEMK_STORE) ? e2_rec_i[0].st_data : '0;
      w_d[0].mem[0].rdata = (lsu_kind == MEMK_LOAD) ? lsu_rsp_i.rdata : '0;
      if (lsu_dual) begin
        w_d[0].mem[1].kind  = MEMK_LOAD;
        w_d[0].mem[1].addr  = lsu_rsp_i.addr_y;
        w_d[0].mem[1].size  = 2'd2;
        w_d[0].mem[1].rdata = lsu_rsp_i.rdata_y;
      end
    end
    if (lsu_acc && lsu_rsp_i.valid) begin
      w_d[0].ar_we    = lsu_rsp_i.ar_we;
      w_d[0].ar_idx   = lsu_rsp_i.ar_idx;
      w_d[0].ar_wdata = lsu_rsp_i.ar_wdata;
      w_d[0].arwr_we  = lsu_rsp_i.arwr_we;
      w_d[0].arwr_sel = lsu_rsp_i.arwr_sel;
    end
    // slot 1: multiplier, MAC (extracts and accumulator reads; flags z and s from the value)
    if ((e2_rec_i[1].unit == UNIT_MUL) && mul_valid_i) begin
      w_d[1].ins.result = mul_result_i;
    end
    if ((e2_rec_i[1].unit == UNIT_MAC) && mac_valid_i) begin
      w_d[1].ins.result = mac_result_i;
      w_d[1].ins.res_v  = mac_v_i;
    end
    if ((e2_rec_i[1].unit == UNIT_FPU) && fpu_gpr_i) begin
      w_d[1].ins.result = fpu_result_i;
    end
  end

  always_comb begin : p_e2_result
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      e2_result_o[s] = w_d[s].ins.result;
      e2_res_v_o[s]  = w_d[s].ins.res_v;
    end
  end

  assign e2_rd2_data_o = w_d[0].rd2_data;

  // -----------------------------------------------------------------------------------------------
  // E2/W register
  // -----------------------------------------------------------------------------------------------
  logic      [NUM_SLOT-1:0] w_valid_q;
  od_w_rec_t [NUM_SLOT-1:0] w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_w_valid
    if (!rst_ni) begin
      w_valid_q <= '0;
    end else if (!stall_w_i) begin
      w_valid_q <= (stall_e2_i || flush_i) ? '0 : e2_valid_i;
    end
  end

  // Beside the W record (same enable): the watchpoint hits of the slot-0 access, and per slot
  // whether the instruction is an EBREAK (its breakpoint exception comes from decode), so that
  // the EBREAK halt decision at W starts from a register.
  logic [   NumWp-1:0] w_wp_d;
  logic [   NumWp-1:0] w_wp_q;
  logic [NUM_SLOT-1:0] w_ebk_d;
  logic [NUM_SLOT-1:0] w_ebk_q;

  assign w_wp_d = dbg_e2_acc_o.valid ? dbg_wp_hit_i : '0;

  always_comb begin : p_w_ebk
    for (int unsigned s = 0; s < NUM_SLOT; s++) begin
      w_ebk_d[s] = e2_rec_i[s].exc && (e2_rec_i[s].cause == od_isa_pkg::EXC_BREAKPOINT);
    end
  end

  always_ff @(posedge clk_i) begin : p_w_data
    if (!stall_w_i && !stall_e2_i) begin
      w_q     <= w_d;
      w_wp_q  <= w_wp_d;
      w_ebk_q <= w_ebk_d;
    end
  end

  assign w_valid_o  = w_valid_q;
  assign w_rec_o    = w_q;
  assign w_serial_o = (w_valid_q[0] && w_q[0].ins.serial) || (w_valid_q[1] && w_q[1].ins.serial);

  // -----------------------------------------------------------------------------------------------
  // Commit in program order
  // -----------------------------------------------------------------------------------------------
  logic                     old_s;  // slot of the older instruction
  od_w_rec_t                wo;  // older record
  od_w_rec_t                wy;  // younger record
  logic                     ov;  // older valid
  logic                     yv;  // younger valid
  logic                     leave;  // W advances
  logic                     o_kills_y;  // the older traps or refetches: the younger does not leave
  logic                     o_commit;
  logic                     o_retire;  // the older commits and does not trap at its MRET
  logic                     y_live;  // the younger leaves W (commits or traps)
  logic                     y_commit;
  logic      [NUM_SLOT-1:0] commit;

  // A committed watchpoint hit (slot 0 only) halts after its instruction: like FENCE.I it kills
  // the younger instruction and refetches its next PC.
  logic      [NUM_SLOT-1:0] w_wp;  // the slot's W record has a watchpoint hit
  logic                     wo_wp;
  logic                     wy_wp;
  logic                     o_ebreak;  // the older is an EBREAK that halts into debug mode

  assign old_s = w_valid_q[1] && w_q[1].ins.older;
  assign wo = w_q[old_s];
  assign wy = w_q[!old_s];
  assign ov = w_valid_q[old_s];
  assign yv = w_valid_q[!old_s];
  assign leave = !stall_w_i;
  assign w_wp[0] = w_wp_q != '0;
  assign w_wp[1] = 1'b0;
  assign wo_wp = w_wp[old_s];
  assign wy_wp = w_wp[!old_s];
  assign o_kills_y = ov && (wo.ins.exc || wo.ins.mret || wo.ins.fencei || wo.ins.badpred ||
                           wo_wp || hw_kill_young_i);
  // EBREAK is serializing, so it is alone in W; its breakpoint exception is not taken
  assign o_ebreak = dbg_ebreak_halt_i && ov && w_ebk_q[old_s];
  assign o_commit = ov && leave && !wo.ins.exc;
  assign y_live = yv && !o_kills_y;
  assign y_commit = y_live && leave && !wy.ins.exc;
  // An MRET that raises the shadow-stack underflow exception (od_trap, from the W decode) does
  // not count as retired. It writes nothing and is no loop end, so the commit signals of the
  // units (which od_trap's decode depends on through the loop refetch) need not see it.
  assign o_retire = o_commit && !mret_ufl_i;

  always_comb begin : p_commit
    commit         = '0;
    commit[old_s]  = o_commit;
    commit[!old_s] = y_commit;
  end

  // -----------------------------------------------------------------------------------------------
  // Trap unit requests
  // -----------------------------------------------------------------------------------------------
  // Not gated with leave: only a WFI holds W, and it is alone in W (serializing), so these events
  // never coincide with a hold; keeping them free of the hold keeps od_trap's WFI stall, which
  // depends on trap_req_o, out of a combinational loop.
  logic o_done;  // the older instruction completes without trapping
  logic y_done;  // the younger instruction completes without trapping

  assign o_done = ov && !wo.ins.exc;
  assign y_done = y_live && !wy.ins.exc;

  // A committed write of a PMP CSR refetches its successor (doc/pmp.rst, ordering): younger
  // instructions were fetched and checked with the old configuration. So does a write of an
  // instruction cache CSR (doc/icache.rst, Maintenance operations): younger instructions were
  // fetched under the old cache state. CSR instructions are serializing, so the writer is the
  // older (only) W instruction.
  logic fetch_cfg_wr;

  assign fetch_cfg_wr = wo.ins.csr_we && (od_pmp_pkg::pmp_csr_hit(
      wo.ins.csr_addr
  ) || od_icache_pkg::ic_csr_hit(
      wo.ins.csr_addr
  ));

  always_comb begin : p_trap
    trap_req_o    = '0;
    // the PC of the older instruction also for an MRET (mepc of the underflow exception)
    trap_req_o.pc = wo.ins.pc;
    if (ov && wo.ins.exc && !o_ebreak) begin
      trap_req_o.exc   = 1'b1;
      trap_req_o.cause = wo.ins.cause;
      trap_req_o.tval  = wo.ins.tval;
      trap_req_o.pc    = wo.ins.pc;
    end else if (y_live && wy.ins.exc) begin
      trap_req_o.exc   = 1'b1;
      trap_req_o.cause = wy.ins.cause;
      trap_req_o.tval  = wy.ins.tval;
      trap_req_o.pc    = wy.ins.pc;
    end
    trap_req_o.mret = o_done && wo.ins.mret;
    trap_req_o.wfi  = o_done && wo.ins.wfi;
    // A refetching instruction is no taken transfer: its next PC is od_hwloop's (the loop start
    // after a back edge). A loop refetch of the older kills the younger, so the younger's own
    // refetch and the loop refetch name the same instruction.
    refetch_o       = hw_redirect_i.valid && !o_ebreak;
    refetch_pc_o    = hw_redirect_i.pc;
    if (o_done && (wo.ins.fencei || wo.ins.badpred || fetch_cfg_wr || wo_wp)) begin
      refetch_o    = 1'b1;
      refetch_pc_o = hw_next_pc_i[0];
    end else if (y_done && (wy.ins.fencei || wy.ins.badpred || wy_wp)) begin
      refetch_o    = 1'b1;
      refetch_pc_o = hw_next_pc_i[1];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Hardware-loop interface: the commits in age order. od_trap's W hold depends on the WFI
  // alone, so the loop unit's kill of the younger does not feed back into it.
  // -----------------------------------------------------------------------------------------------
  logic e2_old_s;  // slot of the older E2 instruction

  assign e2_old_s = e2_valid_i[1] && e2_rec_i[1].older;

  always_comb begin : p_hwloop
    hw_e2_end_pc_o[0] = e2_rec_i[e2_old_s].seq_pc;
    hw_e2_end_pc_o[1] = e2_rec_i[!e2_old_s].seq_pc;
    hw_w_load_o       = !stall_w_i && !stall_e2_i;
    hw_commit_o[0]    = o_commit;
    hw_commit_o[1]    = y_commit;
    hw_taken_o[0]     = wo.ins.cf_taken || wo.ins.mret;
    hw_taken_o[1]     = wy.ins.cf_taken || wy.ins.mret;
    hw_mark_o[0]      = ov ? wo.ins.loop_end : 2'b00;
    hw_mark_o[1]      = yv ? wy.ins.loop_end : 2'b00;
    hw_lp_valid_o     = hw_commit_o[0] && wo.ins.lp_valid;
    hw_lp_lid_o       = wo.ins.lp_lid;
    hw_lp_end_o       = wo.ins.lp_end;
    hw_lp_count_o     = wo.ins.lp_count;
    hw_lbctl_valid_o  = hw_commit_o[0] && wo.ins.lbctl_valid;
    hw_lbctl_op_o     = wo.ins.lbctl_op;
  end

  // the predictor forgets the entry that predicted a non-branch taken
  always_comb begin : p_bp_update
    bp_update_o            = '0;
    bp_update_o.kind       = CF_NONE;
    bp_update_o.mispredict = 1'b1;
    if (o_commit && wo.ins.badpred) begin
      bp_update_o.valid = 1'b1;
      bp_update_o.pc    = wo.ins.pc;
      bp_update_o.rvc   = wo.ins.rvc;
    end else if (y_commit && wy.ins.badpred) begin
      bp_update_o.valid = 1'b1;
      bp_update_o.pc    = wy.ins.pc;
      bp_update_o.rvc   = wy.ins.rvc;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Architectural writes
  // -----------------------------------------------------------------------------------------------
  function automatic od_dflags_t flags_of(word_t v, logic sat);
    return '{z: (v == '0), s: v[XLEN-1], v: sat};
  endfunction

  always_comb begin : p_rf_write
    rf_we_o[0]    = commit[0] && w_q[0].ins.rd_we;
    rf_waddr_o[0] = w_q[0].ins.rd;
    rf_wdata_o[0] = w_q[0].ins.result;
    rf_we_o[1]    = commit[1] && w_q[1].ins.rd_we;
    rf_waddr_o[1] = w_q[1].ins.rd;
    rf_wdata_o[1] = w_q[1].ins.result;
    rf_we_o[2]    = commit[0] && w_q[0].ins.rd2_we;
    rf_waddr_o[2] = w_q[0].ins.rd2;
    rf_wdata_o[2] = w_q[0].rd2_data;
  end

  // branch file ports in program order; the dual load's writes are adjacent (rd_x, rd_y)
  logic       [2:0] df_we_s;
  reg_idx_t   [2:0] df_addr_s;
  od_dflags_t [2:0] df_flags_s;

  always_comb begin : p_df_write
    // by slot: 0 = slot 0 rd, 1 = slot 0 rd_y, 2 = slot 1 rd
    df_we_s[0]    = rf_we_o[0];
    df_addr_s[0]  = rf_waddr_o[0];
    df_flags_s[0] = flags_of(rf_wdata_o[0], w_q[0].ins.res_v);
    df_we_s[1]    = rf_we_o[2];
    df_addr_s[1]  = rf_waddr_o[2];
    df_flags_s[1] = flags_of(rf_wdata_o[2], 1'b0);
    df_we_s[2]    = rf_we_o[1];
    df_addr_s[2]  = rf_waddr_o[1];
    df_flags_s[2] = flags_of(rf_wdata_o[1], w_q[1].ins.res_v);
    if (old_s) begin
      df_we_o    = {df_we_s[1], df_we_s[0], df_we_s[2]};
      df_waddr_o = {df_addr_s[1], df_addr_s[0], df_addr_s[2]};
      df_flags_o = {df_flags_s[1], df_flags_s[0], df_flags_s[2]};
    end else begin
      df_we_o    = df_we_s;
      df_waddr_o = df_addr_s;
      df_flags_o = df_flags_s;
    end
  end

  always_comb begin : p_sf_write
    sf_we_o[0]  = o_commit && wo.ins.sf_we;
    sf_idx_o[0] = wo.ins.sf_idx;
    sf_val_o[0] = wo.ins.sf_val;
    sf_we_o[1]  = y_commit && wy.ins.sf_we;
    sf_idx_o[1] = wy.ins.sf_idx;
    sf_val_o[1] = wy.ins.sf_val;
  end

  always_comb begin : p_csr_write
    csr_wr_o.we    = o_commit && wo.ins.csr_we;
    csr_wr_o.addr  = wo.ins.csr_addr;
    csr_wr_o.wdata = wo.ins.csr_wdata;
  end

  assign lsu_commit_o = commit[0];
  assign mac_commit_o = commit[1];

  // FLW (slot 0): FPR write at commit, data from the W result register
  assign fl_we_o = commit[0] && w_q[0].ins.frd_we;
  assign fl_waddr_o = w_q[0].ins.frd;
  assign fl_wdata_o = w_q[0].ins.result;
  // a predicated-off FPU instruction writes no FP state and leaves FS unchanged
  assign fs_dirty_o   = fl_we_o ||
                        (commit[1] && (w_q[1].ins.unit == UNIT_FPU) && !w_q[1].ins.pred_off);

  // -----------------------------------------------------------------------------------------------
  // Retired-instruction count (registered for od_csr). An instruction that writes minstret
  // itself is not counted: its write wins over its own increment.
  // -----------------------------------------------------------------------------------------------
  logic       csr_instret_wr;
  logic [1:0] instret_d;
  logic [1:0] instret_q;

  assign csr_instret_wr = csr_wr_o.we &&
                          ((csr_wr_o.addr == CSR_MINSTRET) || (csr_wr_o.addr == CSR_MINSTRETH));
  assign instret_d = 2'(o_retire && !csr_instret_wr) + 2'(y_commit);

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_instret
    if (!rst_ni) begin
      instret_q <= '0;
    end else begin
      instret_q <= instret_d;
    end
  end

  assign instret_inc_o = instret_q;

  // -----------------------------------------------------------------------------------------------
  // Retire records
  // -----------------------------------------------------------------------------------------------
  logic [NUM_SFLAG-1:0] sf_after_o;
  logic [NUM_SFLAG-1:0] sf_after_y;

  always_comb begin : p_sf_after
    sf_after_o = sflags_i;
    if (sf_we_o[0]) begin
      sf_after_o[sf_idx_o[0]] = sf_val_o[0];
    end
    sf_after_y = sf_after_o;
    if (sf_we_o[1]) begin
      sf_after_y[sf_idx_o[1]] = sf_val_o[1];
    end
  end

  od_core_retire #(
      .Cfg(Cfg)
  ) u_retire (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wo_i           (wo),
      .wy_i           (wy),
      .old_s_i        (old_s),
      .o_leave_i      (ov && leave && !o_ebreak),
      .y_leave_i      (y_live && leave),
      .o_commit_i     (o_retire),
      .y_commit_i     (y_commit),
      .sf_after_o_i   (sf_after_o),
      .sf_after_y_i   (sf_after_y),
      .next_pc_i      (hw_next_pc_i),
      .trap_pc_i      (trap_pc_i),
      .mret_pc_i      (mret_next_pc_i),
      .mac_acc_we_i   (mac_acc_we_i),
      .mac_acc_wdata_i(mac_acc_wdata_i),
      .intr_mark_i    (intr_mark_i),
      .intr_ovf_i     (intr_ovf_i),
      .intr_id_i      (intr_id_i),
      .intr_prio_i    (intr_prio_i),
      .mret_chain_i   (mret_chain_i),
      .mret_ufl_i     (mret_ufl_i),
      .vec_valid_i    (vec_valid_i),
      .vec_pc_i       (vec_pc_i),
      .w_retire_o     (w_retire_o),
      .w_next_pc_o    (w_next_pc_o),
      .csr_rb_o       (csr_rb_o),
      .csr_rdata_i    (csr_rdata_i),
      .fpr_we_i       (fpr_we_i),
      .fpr_wdata_i    (fpr_wdata_i),
      .fpr_fflags_i   (fpr_fflags_i),
      .fflags_i       (fflags_i),
      .lb_lock_i      (lb_lock_i),
      .retire_o       (retire_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Debug: watchpoint hits of a committing slot-0 instruction, the EBREAK halt event
  // -----------------------------------------------------------------------------------------------
  assign dbg_wp_commit_o = commit[0] ? w_wp_q : '0;
  assign dbg_ebreak_o    = o_ebreak && leave;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_one_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (w_valid_q != '0) |-> $onehot(
      w_valid_q & {w_q[1].ins.older, w_q[0].ins.older}
  ))
  else $error("od_core_wb: W bundle without exactly one older instruction");
  // the younger commits only together with the older (or alone)
  a_commit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) y_commit |-> (o_commit || !ov))
  else $error("od_core_wb: younger instruction commits before the older one");
  // an instruction leaves W once: a committed slot is replaced or emptied at the clock edge
  a_no_double_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit != '0) |-> !stall_w_i)
  else $error("od_core_wb: commit while W is held");
  a_left_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((commit != '0) && stall_e2_i) |=> (w_valid_q == '0))
  else $error("od_core_wb: committed instruction still in W");
  a_mul_e2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_i[1] && (e2_rec_i[1].unit == UNIT_MUL)) |-> mul_valid_i)
  else $error("od_core_wb: multiply in E2 without a multiplier result");
  a_mac_e2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (e2_valid_i[1] && (e2_rec_i[1].unit == UNIT_MAC)) |-> mac_valid_i)
  else $error("od_core_wb: MAC-class instruction in E2 without a MAC result");
  a_mac_acc_slot1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mac_acc_we_i != '0) |-> (w_valid_q[1] && (w_q[1].ins.unit == UNIT_MAC)))
  else $error("od_core_wb: accumulator write without a MAC-class instruction in W slot 1");
  a_hold_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stall_w_i |-> !(trap_req_o.exc || trap_req_o.mret || refetch_o))
  else $error("od_core_wb: W held together with a trap, MRET or refetch");
  a_one_exception :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(trap_req_o.exc && (trap_req_o.mret || refetch_o)))
  else $error("od_core_wb: exception together with MRET or refetch");
  a_flw_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(w_valid_q[1] && w_q[1].ins.frd_we && (w_q[1].ins.unit != UNIT_FPU)))
  else $error("od_core_wb: FLW in slot 1");
  a_ebreak_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) o_ebreak |-> !yv)
  else $error("od_core_wb: EBREAK halt with a second instruction in W");
  a_csr_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_wr_o.we |-> !(yv && y_commit))
  else $error("od_core_wb: CSR write with a second instruction in W");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
