// od_trap: trap unit at W: exceptions, MRET, refetch, WFI, and the interrupt entry and return
// (doc/trap.rst: od_trap, Interrupt entry and return, Core hooks).
// Function: W events give the CSR update for od_csr, the flush of everything younger than W and
// the registered redirect (exception -> mtvec, MRET -> mepc or the popped return PC, refetch ->
// next PC); an MRET is classified as a standard return, a pop, a tail chain or the underflow
// exception. The interrupt sequencer (od_trap_seq: take, drain, vector read, push or overflow
// exception) and the own CSRs with the shadow stack (od_trap_regs: odlevel, odthresh, odvtab,
// odssctl, odssidx, odssdata) are submodules; this module holds the architectural next PC
// (return PC), the redirect and the CSR updates of all three.
// Latency: flush_o and the W CSR updates are combinational in the W cycle (effect at its edge);
// redirect_o, claim_o, complete_o are registered (valid for one cycle, the cycle after); the
// push is registered state only. irq_kill_o and a late arrival's updates (irq_chain_o, mcause,
// the pushed ID) are the only outputs combinational from irq_req_i.
// Handshakes: trap_req_i.exc/.mret and refetch_i are events of the cycle the instruction leaves
// W, .wfi a level; vec_done_i a pulse per vector read; claim_o/complete_o one-cycle pulses.
module od_trap
  import od_pkg::*;
  import od_trap_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             trap_req_t   = od_pkg::od_trap_req_t,
    parameter type             redirect_t   = od_pkg::od_redirect_t,
    parameter type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type             csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type             csr_wr_t     = od_pkg::od_csr_wr_t
) (
    input  logic                        clk_i,           // clock
    input  logic                        rst_ni,          // asynchronous reset, active low
    // W stage
    input  trap_req_t                   trap_req_i,      // exception, MRET, WFI of W (pc also
                                                         // for an MRET: underflow mepc)
    input  logic                        refetch_i,       // refetch after commit (FENCE.I, loop)
    input  word_t                       refetch_pc_i,    // PC of the next instruction
    // Pipeline occupancy and retire (od_core, from stage registers)
    input  logic                        serial_e2w_i,    // a serializing instruction in E2 or W
    input  logic                        e2_any_i,        // E2 holds an instruction (either slot)
    input  logic                        w_any_i,         // W holds an instruction
    input  logic                        e2_adv_i,        // E2 advances this cycle (not held)
    input  logic                        w_adv_i,         // W advances this cycle (not held)
    input  logic                        w_retire_i,      // an instruction leaves W (any outcome)
    input  word_t                       w_next_pc_i,     // next PC after the youngest leaving W
    input  logic                        pc_wr_i,         // debug: set the next PC (boot, resume)
    input  word_t                       pc_wr_pc_i,      // its value
    input  logic                        dbg_resume_i,    // debug halt ends: redirect to pc_wr_pc_i
    // Fetch
    input  logic                        vec_done_i,      // fetch read the vector word (F2)
    input  logic                        vec_valid_i,     // handler redirect of a vector read
    input  word_t                       vec_pc_i,        // its address (held register)
    // CSR state (od_csr)
    input  logic                  [1:0] priv_i,          // current privilege, 11 M, 00 U
    input  word_t                       mtvec_i,         // exception entry address
    input  word_t                       mepc_i,          // return address
    input  logic                        irq_wake_i,      // an enabled interrupt is pending
    input  logic                        mstatus_mie_i,   // mstatus.MIE
    input  logic                        mstatus_mpie_i,  // mstatus.MPIE (saved by the push)
    input  logic                  [1:0] mstatus_mpp_i,   // mstatus.MPP (saved by the push)
    input  word_t                       mcause_i,        // mcause (saved by the push)
    input  logic                        msie_i,          // mie.MSIE (chain test)
    input  logic                        mtie_i,          // mie.MTIE
    input  logic                        meie_i,          // mie.MEIE
    // Update to od_csr: exception entry and standard MRET
    output logic                        trap_enter_o,    // exception entry this cycle
    output word_t                       trap_mcause_o,   // mcause value
    output word_t                       trap_mepc_o,     // mepc value
    output word_t                       trap_mtval_o,    // mtval value
    output logic                        trap_mret_o,     // standard MRET this cycle
    // Update to od_csr: interrupt entry, return and chain
    output logic                        irq_enter_o,     // entry: mepc, mcause, MPP, MPIE, priv
    output logic                        irq_return_o,    // pop: restore from irq_* and MIE <- 1
    output logic                        irq_chain_o,     // chain: mcause only
    output word_t                       irq_mepc_o,      // mepc value (entry, return)
    output word_t                       irq_mcause_o,    // mcause value (entry, return, chain)
    output logic                  [1:0] irq_priv_o,      // privilege to restore (return)
    output logic                        irq_mpie_o,      // MPIE to restore (return)
    output logic                  [1:0] irq_mpp_o,       // MPP to restore (return)
    // CSR bus: odlevel, odthresh, odssctl, odvtab, odssidx, odssdata
    // The number is decoded independent of the read strobe (the CSR access protocol).
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_rd_req_t                 csr_rd_req_i,    // E1 read (number decoded here)
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_rd_rsp_t                 csr_rd_rsp_o,    // hit and read data
    input  csr_wr_t                     csr_wr_i,        // W write broadcast
    // Interrupt controller
    input  logic                        irq_req_i,       // request (few gates from its flops)
    input  logic                        cand_valid_i,    // candidate valid (registered)
    input  od_irq_pkg::irq_id_t         cand_id_i,       // candidate ID (registered)
    input  od_irq_pkg::irq_prio_t       cand_prio_i,     // its effective priority (registered)
    output logic                        claim_o,         // claim of claim_id_o (register)
    output od_irq_pkg::irq_id_t         claim_id_o,
    output logic                        complete_o,      // complete of complete_id_o (register)
    output od_irq_pkg::irq_id_t         complete_id_o,
    output od_irq_pkg::irq_prio_t       level_o,         // odlevel (register)
    output od_irq_pkg::irq_prio_t       thresh_o,        // odthresh (register)
    // Pipeline
    output logic                        flush_o,         // kill everything younger than W
    output redirect_t                   redirect_o,      // registered redirect to F1
    output logic                        wfi_stall_o,     // hold W: WFI waits for an interrupt
    output logic                        sleep_o,         // registered: sleeping in WFI
    output logic                        irq_kill_o,      // take, late in FIRST: kill D and E1
    output logic                        issue_hold_o,    // D must not issue (register)
    // Retire record
    output logic                        intr_mark_o,     // mark the next record leaving W
    output logic                        intr_ovf_o,      // ... as an overflow trap
    output od_irq_pkg::irq_id_t         intr_id_o,       // ... with this ID (or the chained one)
    output od_irq_pkg::irq_prio_t       intr_prio_o,     // ... and priority
    output logic                        mret_chain_o,    // the MRET in W chains (tail_chain)
    output logic                        mret_ufl_o,      // the MRET in W traps: cause 25, tval 0
    output word_t                       mret_next_pc_o,  // next PC of the MRET in W (mepc, the
                                                         // popped return PC, or for a chain the
                                                         // vector-table entry address)
    // DSP context (od_hwloop, od_branch_file, od_mac)
    input  od_ss_ctx_t                  ctx_i,           // committed context
    output logic                        ctx_restore_o,   // load ctx_o at the end of this cycle
    output od_ss_ctx_t                  ctx_o,           // context to restore
    output logic                        ctx_clear_o      // clear both loop counts and lock mode
);

  import od_irq_pkg::irq_id_t;
  import od_irq_pkg::irq_prio_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_trap: illegal configuration");
  end
  if ($bits(
          trap_req_t
      ) != $bits(
          od_trap_req_t
      ) || $bits(
          redirect_t
      ) != $bits(
          od_redirect_t
      ) || $bits(
          csr_rd_req_t
      ) != $bits(
          od_csr_rd_req_t
      ) || $bits(
          csr_rd_rsp_t
      ) != $bits(
          od_csr_rd_rsp_t
      ) || $bits(
          csr_wr_t
      ) != $bits(
          od_csr_wr_t
      )) begin : g_check_types
    $error("od_trap: port types must have the layout of the od_pkg structs");
  end
  if ((Cfg.irq_sources + od_irq_pkg::IRQ_NUM_INT) > (1 << od_irq_pkg::IRQ_ID_W) ||
      (od_isa_pkg::IRQ_CAUSE_BASE + Cfg.irq_sources + od_irq_pkg::IRQ_NUM_INT) >
      (1 << MCAUSE_CODE_W)) begin : g_check_ids
    $error("od_trap: source IDs do not fit the ID or the mcause code field");
  end

  localparam logic [1:0] PrivM = 2'b11;
  localparam int unsigned IdN = Cfg.irq_sources;
  localparam irq_id_t IdTimer = irq_id_t'(IdN + od_irq_pkg::IRQ_INT_TIMER);
  localparam irq_id_t IdSoft = irq_id_t'(IdN + od_irq_pkg::IRQ_INT_SOFT);

  // mcause of an interrupt of source id
  function automatic word_t irq_cause(irq_id_t id);
    word_t c;
    c                    = '0;
    c[XLEN-1]            = 1'b1;
    c[MCAUSE_CODE_W-1:0] = MCAUSE_CODE_W'(od_isa_pkg::IRQ_CAUSE_BASE) + MCAUSE_CODE_W'(id);
    return c;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // State of the submodules and the exception path (declarations)
  // -----------------------------------------------------------------------------------------------
  word_t                          arch_pc_q;  // next PC after the last committed instruction
  // Sequencer (od_trap_seq)
  logic                           take;  // cycle c
  logic                           late;  // late arrival (ENTRY or FIRST)
  logic                           late_first;  // late arrival in FIRST: replacement update
  logic                           seq_hold;  // issue hold (ENTRY, OVF, after a late arrival)
  logic                           seq_first_chn;  // FIRST after a tail chain
  irq_id_t                        mark_id;  // source of the pending mark
  irq_prio_t                      mark_prio;  // its priority
  irq_id_t                        src_id;  // source pushed in p (the candidate on a late arrival)
  irq_prio_t                      src_prio;  // its priority
  logic                           revector;  // refetch in ENTRY: the vector redirect again
  // seq_busy is read by the assertions only (no MRET or WFI at W during an entry)
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           seq_busy;  // ENTRY or OVF
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           seq_ovf;  // OVF
  logic                           seq_first;  // FIRST
  logic                           push_q;  // push and claim this cycle (cycle p)
  logic                           ovf_go_q;  // overflow exception entry this cycle
  irq_id_t                        id_q;  // latched source
  irq_prio_t                      prio_q;  // its priority
  // Own CSRs and shadow stack (od_trap_regs)
  irq_prio_t                      level_q;  // odlevel
  irq_prio_t                      thresh_q;  // odthresh
  logic                           exc_q;  // odssctl.EXC
  logic         [XLEN-1:VTAB_LSB] vtab_hi;  // odvtab[31:9]
  // The top entry's EXC bit is restored in od_trap_regs
  /* verilator lint_off UNUSEDSIGNAL */
  od_ss_entry_t                   ss_top;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           ss_empty;
  logic                           ss_full;
  logic         [SSCTL_SPL_W-1:0] ss_spilled;

  // Vector-table entry of source id: {odvtab[31:9], id, 2'b00}
  function automatic word_t vec_addr(logic [XLEN-1:VTAB_LSB] hi, irq_id_t id);
    return {hi, id, 2'b00};
  endfunction

  // -----------------------------------------------------------------------------------------------
  // W event decode (W-stage registers)
  // -----------------------------------------------------------------------------------------------
  logic       w_exc;  // exception of an instruction in W
  logic       w_mret;  // MRET leaves W
  logic       w_refetch;  // refetch
  logic       w_event;  // any of them: the decode that forms flush_o
  logic [5:0] exc_cause;

  assign w_exc     = trap_req_i.exc;
  assign w_mret    = trap_req_i.mret & ~trap_req_i.exc;
  assign w_refetch = refetch_i & ~trap_req_i.exc & ~trap_req_i.mret;
  assign w_event   = trap_req_i.exc | trap_req_i.mret | refetch_i;

  always_comb begin : p_cause
    exc_cause = trap_req_i.cause;
    if ((exc_cause == od_isa_pkg::EXC_ECALL_U) || (exc_cause == od_isa_pkg::EXC_ECALL_M)) begin
      exc_cause = (priv_i == PrivM) ? od_isa_pkg::EXC_ECALL_M : od_isa_pkg::EXC_ECALL_U;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // MRET classification (registered state: EXC, stack count, spilled count, candidate)
  // -----------------------------------------------------------------------------------------------
  logic cand_cls_en;  // mie bit of the candidate's class
  logic chain_ok;  // the candidate may be chained at an interrupt return
  logic mret_std;  // exception return or standard MRET
  logic mret_irq;  // interrupt return (pop or chain)
  logic mret_ufl;  // underflow exception
  logic mret_chain;
  logic mret_pop;

  always_comb begin : p_cls
    if (cand_id_i == IdTimer) begin
      cand_cls_en = mtie_i;
    end else if (cand_id_i == IdSoft) begin
      cand_cls_en = msie_i;
    end else begin
      cand_cls_en = meie_i;
    end
  end

  // An MRET that is itself the first instruction after an entry (FIRST) does not chain: its
  // record already carries the entry (intr_before); it pops, and the candidate is taken after.
  assign chain_ok   = cand_valid_i & cand_cls_en & (cand_prio_i > ss_top.level) &
                      (cand_prio_i > thresh_q) & ~seq_first;
  assign mret_std = w_mret & (exc_q | (ss_empty & (ss_spilled == '0)));
  assign mret_irq = w_mret & ~exc_q & ~ss_empty;
  assign mret_ufl = w_mret & ~exc_q & ss_empty & (ss_spilled != '0);
  assign mret_chain = mret_irq & chain_ok;
  assign mret_pop = mret_irq & ~chain_ok;

  // -----------------------------------------------------------------------------------------------
  // Interrupt entry and return sequencer
  // -----------------------------------------------------------------------------------------------
  od_trap_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .irq_req_i    (irq_req_i),
      .cand_id_i    (cand_id_i),
      .cand_prio_i  (cand_prio_i),
      .mstatus_mie_i(mstatus_mie_i),
      .w_event_i    (w_event),
      .w_exc_i      (w_exc),
      .w_refetch_i  (w_refetch),
      .mret_pop_i   (mret_pop),
      .mret_chain_i (mret_chain),
      .serial_e2w_i (serial_e2w_i),
      .e2_any_i     (e2_any_i),
      .w_any_i      (w_any_i),
      .e2_adv_i     (e2_adv_i),
      .w_adv_i      (w_adv_i),
      .w_retire_i   (w_retire_i),
      .vec_done_i   (vec_done_i),
      .ss_full_i    (ss_full),
      .ss_top_id_i  (ss_top.id),
      .take_o       (take),
      .late_o       (late),
      .late_first_o (late_first),
      .revector_o   (revector),
      .busy_o       (seq_busy),
      .hold_o       (seq_hold),
      .ovf_state_o  (seq_ovf),
      .first_o      (seq_first),
      .first_chain_o(seq_first_chn),
      .push_o       (push_q),
      .ovf_go_o     (ovf_go_q),
      .id_o         (id_q),
      .prio_o       (prio_q),
      .mark_o       (intr_mark_o),
      .ovf_o        (intr_ovf_o),
      .mark_id_o    (mark_id),
      .mark_prio_o  (mark_prio),
      .claim_o      (claim_o),
      .claim_id_o   (claim_id_o),
      .complete_o   (complete_o),
      .complete_id_o(complete_id_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Exception entry (W exception, underflow at W, overflow after the drain) and standard MRET
  // -----------------------------------------------------------------------------------------------
  logic exc_enter;  // any exception entry this cycle

  assign exc_enter = w_exc | mret_ufl | ovf_go_q;

  always_comb begin : p_trap_upd
    trap_mcause_o = word_t'(exc_cause);
    trap_mepc_o   = trap_req_i.pc;
    trap_mtval_o  = trap_req_i.tval;
    if (ovf_go_q) begin
      trap_mcause_o = word_t'(od_isa_pkg::EXC_SS_OVERFLOW);
      trap_mepc_o   = arch_pc_q;
      trap_mtval_o  = word_t'(id_q);
    end else if (mret_ufl) begin
      trap_mcause_o = word_t'(od_isa_pkg::EXC_SS_UNDERFLOW);
      trap_mtval_o  = '0;
    end
  end

  assign trap_enter_o = exc_enter;
  assign trap_mret_o  = mret_std;

  // -----------------------------------------------------------------------------------------------
  // Interrupt entry (cycle p), return (pop) and chain: CSR updates
  // -----------------------------------------------------------------------------------------------
  // A late arrival in the push cycle pushes the candidate; one in FIRST is the chain's update
  // (top entry's ID, odlevel, mcause) without a complete.
  assign src_id       = late ? cand_id_i : id_q;
  assign src_prio     = late ? cand_prio_i : prio_q;
  assign irq_enter_o  = push_q;
  assign irq_return_o = mret_pop;
  assign irq_chain_o  = mret_chain | late_first;
  assign irq_mepc_o   = push_q ? arch_pc_q : {ss_top.mepc, 1'b0};
  assign irq_priv_o   = ss_top.priv;
  assign irq_mpie_o   = ss_top.mpie;
  assign irq_mpp_o    = ss_top.mpp;

  always_comb begin : p_irq_cause
    if (push_q) begin
      irq_mcause_o = irq_cause(src_id);
    end else if (mret_chain || late_first) begin
      irq_mcause_o = irq_cause(cand_id_i);
    end else begin
      irq_mcause_o                    = '0;
      irq_mcause_o[XLEN-1]            = ss_top.mcause_irq;
      irq_mcause_o[MCAUSE_CODE_W-1:0] = ss_top.mcause_code;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Redirect (registered). Priority: W exception or underflow > MRET > refetch > take > late;
  // the debug resume (REDIR_DEBUG to the debug PC) comes alone.
  // A refetch in ENTRY or OVF commits its instruction and registers the sequencer's redirect
  // again (the refetch PC is the return PC, held in arch_pc).
  // -----------------------------------------------------------------------------------------------
  redirect_t redirect_q;
  redirect_t redirect_d;
  // seq_redir_q is read by the assertions only (a redirect that another one may follow at once)
  /* verilator lint_off UNUSEDSIGNAL */
  logic      seq_redir_q;  // the registered redirect is the sequencer's (take, late, revector)
  /* verilator lint_on UNUSEDSIGNAL */
  logic      seq_redir_d;
  irq_id_t   vec_id;  // source of a take, late arrival or revector

  assign vec_id = (take || late) ? cand_id_i : id_q;

  always_comb begin : p_redirect
    redirect_d       = '0;
    redirect_d.valid = flush_o | take | late | dbg_resume_i;
    seq_redir_d      = 1'b0;
    if (w_exc || mret_ufl) begin
      redirect_d.pc    = mtvec_i;
      redirect_d.cause = REDIR_TRAP;
    end else if (mret_std) begin
      redirect_d.pc    = mepc_i;
      redirect_d.cause = REDIR_XRET;
    end else if (mret_pop) begin
      redirect_d.pc    = {ss_top.ret_pc, 1'b0};
      redirect_d.cause = REDIR_XRET;
    end else if (mret_chain) begin
      redirect_d.pc    = vec_addr(vtab_hi, cand_id_i);
      redirect_d.cause = REDIR_VECTOR;
    end else if ((w_refetch && seq_ovf) || (take && ss_full)) begin
      redirect_d.pc    = mtvec_i;
      redirect_d.cause = REDIR_TRAP;
      seq_redir_d      = 1'b1;
    end else if (revector || take || late) begin
      redirect_d.pc    = vec_addr(vtab_hi, vec_id);
      redirect_d.cause = REDIR_VECTOR;
      seq_redir_d      = 1'b1;
    end else if (dbg_resume_i) begin
      // a halted core has no instruction in flight: nothing else redirects in this cycle
      redirect_d.pc    = pc_wr_pc_i;
      redirect_d.cause = REDIR_DEBUG;
    end else begin
      redirect_d.pc    = refetch_pc_i;
      redirect_d.cause = REDIR_FENCEI;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_redirect_q
    if (!rst_ni) begin
      redirect_q  <= '0;
      seq_redir_q <= 1'b0;
    end else begin
      redirect_q  <= redirect_d;
      seq_redir_q <= seq_redir_d;
    end
  end

  assign flush_o    = w_exc | w_mret | w_refetch;
  assign redirect_o = redirect_q;

  // -----------------------------------------------------------------------------------------------
  // Architectural next PC: the return PC of an interrupt taken now. pc_wr_i (od_core_dbg, lowest
  // priority) gives it the boot address until the first update and the debug PC at a resume.
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin : p_arch_pc_q
    if (exc_enter) begin
      arch_pc_q <= mtvec_i;
    end else if (mret_std) begin
      arch_pc_q <= mepc_i;
    end else if (mret_pop) begin
      arch_pc_q <= {ss_top.ret_pc, 1'b0};
    end else if (w_refetch) begin
      arch_pc_q <= refetch_pc_i;
    end else if (w_retire_i && !w_mret) begin
      arch_pc_q <= w_next_pc_i;
    end else if (seq_first_chn && vec_valid_i) begin
      // after a chain, before the chained handler's first instruction: its address
      arch_pc_q <= vec_pc_i;
    end else if (pc_wr_i) begin
      arch_pc_q <= pc_wr_pc_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Own CSRs and the shadow stack
  // -----------------------------------------------------------------------------------------------
  od_trap_regs #(
      .Cfg         (Cfg),
      .csr_rd_req_t(csr_rd_req_t),
      .csr_rd_rsp_t(csr_rd_rsp_t),
      .csr_wr_t    (csr_wr_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .csr_rd_req_i  (csr_rd_req_i),
      .csr_rd_rsp_o  (csr_rd_rsp_o),
      .csr_wr_i      (csr_wr_i),
      .push_i        (push_q),
      .push_id_i     (src_id),
      .push_prio_i   (src_prio),
      .pop_i         (mret_pop),
      .chain_i       (mret_chain | late_first),
      .cand_id_i     (cand_id_i),
      .cand_prio_i   (cand_prio_i),
      .exc_enter_i   (exc_enter),
      .mret_std_i    (mret_std),
      .ret_pc_i      (arch_pc_q),
      .mepc_i        (mepc_i),
      .mcause_i      (mcause_i),
      .priv_i        (priv_i),
      .mstatus_mpie_i(mstatus_mpie_i),
      .mstatus_mpp_i (mstatus_mpp_i),
      .ctx_i         (ctx_i),
      .level_o       (level_q),
      .thresh_o      (thresh_q),
      .exc_o         (exc_q),
      .vtab_hi_o     (vtab_hi),
      .ss_top_o      (ss_top),
      .ss_empty_o    (ss_empty),
      .ss_full_o     (ss_full),
      .ss_spilled_o  (ss_spilled)
  );

  // -----------------------------------------------------------------------------------------------
  // Outputs to the controller, the pipeline, the retire record and the context units
  // -----------------------------------------------------------------------------------------------
  assign level_o       = level_q;
  assign thresh_o      = thresh_q;
  assign irq_kill_o    = take | late_first;
  assign issue_hold_o  = seq_hold;
  assign intr_id_o     = mret_chain ? cand_id_i : (intr_mark_o ? mark_id : id_q);
  assign intr_prio_o   = mret_chain ? cand_prio_i : (intr_mark_o ? mark_prio : prio_q);
  assign mret_chain_o  = mret_chain;
  assign mret_ufl_o    = mret_ufl;
  assign ctx_restore_o = mret_pop;
  assign ctx_o         = ss_top.ctx;
  assign ctx_clear_o   = push_q | mret_chain;

  always_comb begin : p_mret_pc
    if (mret_std) begin
      mret_next_pc_o = mepc_i;
    end else if (mret_chain) begin
      mret_next_pc_o = vec_addr(vtab_hi, cand_id_i);
    end else begin
      mret_next_pc_o = {ss_top.ret_pc, 1'b0};
    end
  end

  // -----------------------------------------------------------------------------------------------
  // WFI
  // -----------------------------------------------------------------------------------------------
  logic sleep_q;

  // trap_req_i.wfi is only set for a WFI that does not trap, and a WFI is alone in W, so no
  // exception can come with it: the stall does not look at trap_req_i.exc, which depends on the
  // younger instruction's fate and through it on the W commit that the stall gates.
  assign wfi_stall_o = trap_req_i.wfi & ~irq_wake_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sleep_q
    if (!rst_ni) begin
      sleep_q <= 1'b0;
    end else begin
      sleep_q <= wfi_stall_o;
    end
  end

  assign sleep_o = sleep_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_trap_exc_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(trap_req_i.exc && trap_req_i.mret))
  else $error("od_trap: exception and MRET in one cycle");

  a_trap_refetch_alone :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    refetch_i |-> !(trap_req_i.exc || trap_req_i.mret)
  )
  else $error("od_trap: refetch together with an exception or MRET");

  // Redirects of W events are never back to back: the flush empties W. A take may follow a
  // W-event redirect at once (after an MRET), and a W event may follow a take (an old
  // instruction faults); the later redirect supersedes the earlier in fetch.
  a_trap_redirect_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (redirect_o.valid && !seq_redir_q) |=> !(redirect_o.valid && !seq_redir_q))
  else $error("od_trap: W-event redirects in two consecutive cycles");

  a_trap_resume_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_resume_i |-> !(w_event || take || late || revector))
  else $error("od_trap: debug resume together with a W event or an interrupt take");

  a_trap_wfi_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_req_i.wfi |-> !trap_req_i.exc)
  else $error("od_trap: WFI together with an exception");

  a_trap_flush_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |=> !flush_o)
  else $error("od_trap: flush in two consecutive cycles");

  // The pop and the chain happen in the W cycle of the MRET, which is alone in W and writes no
  // DSP state; the push happens with W empty: no other instruction commits with a restore.
  a_trap_ctx_restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctx_restore_o || (ctx_clear_o && !push_q)) |-> trap_req_i.mret)
  else $error("od_trap: context restore or chain clear without the MRET alone in W");

  a_trap_busy_no_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_busy |-> !(trap_req_i.mret || trap_req_i.wfi))
  else $error("od_trap: serializing instruction at W during an entry");

  a_trap_upd_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {trap_enter_o, trap_mret_o, irq_enter_o, irq_return_o, irq_chain_o}
  ))
  else $error("od_trap: two CSR updates in one cycle");

  a_trap_upd_no_csr_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (trap_enter_o || w_mret || irq_enter_o) |-> !csr_wr_i.we)
  else $error("od_trap: trap or interrupt update together with a CSR write");

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
