// od_trap: trap unit at W: exceptions, MRET, refetch, WFI, and the interrupt sequencer with the
// shadow stack and its CSRs (doc/trap.rst: od_trap, Interrupt entry and return, Core hooks).
// Function: W events give the CSR update for od_csr, the flush of everything younger than W and
// the registered redirect (exception -> mtvec, MRET -> mepc or the popped return PC, refetch ->
// next PC). The sequencer (IDLE, ENTRY, OVF, FIRST) takes an interrupt between instructions:
// kill of D and E1, vector redirect, drain of E2 and W, then push and claim in one cycle, or the
// shadow-stack overflow exception when the stack is full; MRET pops (interrupt return), chains,
// raises the underflow exception or returns as standard. Owns odlevel, odthresh, odvtab,
// odssctl, odssidx, odssdata (CSR unit response) and the architectural next PC (return PC).
// Latency: flush_o and the W CSR updates are combinational in the W cycle (effect at its edge);
// redirect_o, claim_o, complete_o are registered (valid for one cycle, the cycle after); the
// push is registered state only. irq_kill_o is the only output combinational from irq_req_i.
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
    output logic                        irq_kill_o,      // take: kill D and E1 this cycle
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
  localparam int unsigned ItcmAw = $clog2(Cfg.itcm_bytes);  // ITCM offset bits
  localparam int unsigned VtabW = ItcmAw - VTAB_LSB;  // odvtab bits kept
  localparam int unsigned IdN = Cfg.irq_sources;
  localparam irq_id_t IdTimer = irq_id_t'(IdN + od_irq_pkg::IRQ_INT_TIMER);
  localparam irq_id_t IdSoft = irq_id_t'(IdN + od_irq_pkg::IRQ_INT_SOFT);

  if (VtabW < 1) begin : g_check_vtab
    $error("od_trap: the ITCM must be larger than one 512-byte vector table");
  end

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,  // takes allowed
    SEQ_ENTRY = 2'd1,  // from the take to the push
    SEQ_OVF   = 2'd2,  // from the take to the overflow exception entry
    SEQ_FIRST = 2'd3   // until the first instruction after the entry leaves W
  } seq_e;

  // mcause of an interrupt of source id
  function automatic word_t irq_cause(irq_id_t id);
    word_t c;
    c                    = '0;
    c[XLEN-1]            = 1'b1;
    c[MCAUSE_CODE_W-1:0] = MCAUSE_CODE_W'(od_isa_pkg::IRQ_CAUSE_BASE) + MCAUSE_CODE_W'(id);
    return c;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Registered state (declarations; next state below, by function)
  // -----------------------------------------------------------------------------------------------
  seq_e                           seq_q;  // sequencer state
  irq_id_t                        id_q;  // latched source (take, late arrival)
  irq_prio_t                      prio_q;  // its priority
  logic                           mark_q;  // FIRST: mark the next record (0 after a chain)
  logic                           ovf_q;  // FIRST: the entry was the overflow trap
  logic                           old_e2_q;  // E2 holds an old instruction
  logic                           old_w_q;  // W holds an old instruction
  logic                           vec_seen_q;  // the vector word of the latest redirect was read
  logic                           push_q;  // push and claim this cycle (cycle p)
  logic                           ovf_go_q;  // overflow exception entry this cycle
  logic                           claim_q;
  irq_id_t                        claim_id_q;
  logic                           complete_q;
  irq_id_t                        complete_id_q;
  word_t                          arch_pc_q;  // next PC after the last committed instruction
  irq_prio_t                      level_q;  // odlevel
  irq_prio_t                      thresh_q;  // odthresh
  logic         [      VtabW-1:0] vtab_q;  // odvtab ITCM offset bits [ItcmAw-1:9]
  ss_idx_t                        ssidx_q;  // odssidx
  logic                           exc_q;  // odssctl.EXC

  // Shadow stack
  od_ss_entry_t                   ss_top;
  od_ss_entry_t                   ss_push_entry;
  logic                           ss_empty;
  logic                           ss_full;
  logic         [SSCTL_CNT_W-1:0] ss_count;
  logic         [SSCTL_SPL_W-1:0] ss_spilled;
  word_t                          ss_win_rdata;

  word_t                          vtab_base;  // odvtab as read

  assign vtab_base = Cfg.itcm_base | (word_t'(vtab_q) << VTAB_LSB);

  // Vector-table entry of source id: {odvtab[31:9], id, 2'b00}
  logic [XLEN-1:VTAB_LSB] vtab_hi;

  assign vtab_hi = vtab_base[XLEN-1:VTAB_LSB];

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
                      (cand_prio_i > thresh_q) & (seq_q != SEQ_FIRST);
  assign mret_std = w_mret & (exc_q | (ss_empty & (ss_spilled == '0)));
  assign mret_irq = w_mret & ~exc_q & ~ss_empty;
  assign mret_ufl = w_mret & ~exc_q & ss_empty & (ss_spilled != '0);
  assign mret_chain = mret_irq & chain_ok;
  assign mret_pop = mret_irq & ~chain_ok;

  // -----------------------------------------------------------------------------------------------
  // Take and late arrival
  // -----------------------------------------------------------------------------------------------
  logic take;  // cycle c
  logic late;  // late arrival in ENTRY
  logic seq_busy;  // ENTRY or OVF
  logic drained_d;  // no old instruction in E2 or W next cycle

  assign seq_busy = (seq_q == SEQ_ENTRY) || (seq_q == SEQ_OVF);
  assign take = irq_req_i & mstatus_mie_i & (seq_q == SEQ_IDLE) & ~w_event & ~serial_e2w_i;
  assign late = irq_req_i & mstatus_mie_i & (seq_q == SEQ_ENTRY) & ~vec_seen_q & ~w_exc &
                (cand_prio_i > prio_q) & (cand_id_i != id_q);

  // -----------------------------------------------------------------------------------------------
  // Old-instruction tracking: E2 and W at the take, following the stage advance. A refetch at W
  // commits the W instruction and flushes the younger old ones (re-executed after the return).
  // -----------------------------------------------------------------------------------------------
  logic old_e2_d;
  logic old_w_d;

  always_comb begin : p_old
    old_e2_d = 1'b0;
    old_w_d  = 1'b0;
    if (take) begin
      old_w_d  = (w_any_i & ~w_adv_i) | (e2_any_i & e2_adv_i);
      old_e2_d = e2_any_i & ~e2_adv_i;
    end else if (seq_busy && !w_refetch) begin
      old_w_d  = (old_w_q & ~w_adv_i) | (old_e2_q & e2_adv_i);
      old_e2_d = old_e2_q & ~e2_adv_i;
    end
  end

  assign drained_d = ~old_e2_d & ~old_w_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_old_q
    if (!rst_ni) begin
      old_e2_q <= 1'b0;
      old_w_q  <= 1'b0;
    end else begin
      old_e2_q <= old_e2_d;
      old_w_q  <= old_w_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Sequencer state
  // -----------------------------------------------------------------------------------------------
  seq_e seq_d;
  logic mark_d;
  logic ovf_d;

  always_comb begin : p_seq
    seq_d  = seq_q;
    mark_d = mark_q;
    ovf_d  = ovf_q;
    unique case (seq_q)
      SEQ_IDLE: begin
        if (take) begin
          seq_d = ss_full ? SEQ_OVF : SEQ_ENTRY;
        end else if (mret_chain) begin
          seq_d  = SEQ_FIRST;
          mark_d = 1'b0;
          ovf_d  = 1'b0;
        end
      end
      SEQ_ENTRY: begin
        if (w_exc) begin
          seq_d = SEQ_IDLE;
        end else if (push_q) begin
          seq_d  = SEQ_FIRST;
          mark_d = 1'b1;
          ovf_d  = 1'b0;
        end
      end
      SEQ_OVF: begin
        if (w_exc) begin
          seq_d = SEQ_IDLE;
        end else if (ovf_go_q) begin
          seq_d  = SEQ_FIRST;
          mark_d = 1'b1;
          ovf_d  = 1'b1;
        end
      end
      SEQ_FIRST: begin
        if (w_retire_i) begin
          seq_d = SEQ_IDLE;
        end
      end
      default: seq_d = SEQ_IDLE;
    endcase
  end

  // Vector word seen for the latest vector redirect; a new vector redirect forgets it
  logic revector;  // refetch at W in ENTRY: the vector redirect is registered again
  logic vec_seen_d;
  logic push_d;
  logic ovf_go_d;

  assign revector   = w_refetch & (seq_q == SEQ_ENTRY);
  assign vec_seen_d = (seq_d == SEQ_ENTRY) & ~take & ~late & ~revector & (vec_seen_q | vec_done_i);
  // Cycle p is the first cycle with the drain complete and the vector word read; the condition
  // is computed one cycle ahead so that the push, the claim and the issue hold are registers.
  assign push_d     = (seq_d == SEQ_ENTRY) & vec_seen_d & drained_d & ~push_q;
  assign ovf_go_d   = (seq_d == SEQ_OVF) & drained_d & ~ovf_go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_seq_q
    if (!rst_ni) begin
      seq_q      <= SEQ_IDLE;
      mark_q     <= 1'b0;
      ovf_q      <= 1'b0;
      vec_seen_q <= 1'b0;
      push_q     <= 1'b0;
      ovf_go_q   <= 1'b0;
    end else begin
      seq_q      <= seq_d;
      mark_q     <= mark_d;
      ovf_q      <= ovf_d;
      vec_seen_q <= vec_seen_d;
      push_q     <= push_d;
      ovf_go_q   <= ovf_go_d;
    end
  end

  // Latched source: take, late arrival
  always_ff @(posedge clk_i) begin : p_src_q
    if (take || late) begin
      id_q   <= cand_id_i;
      prio_q <= cand_prio_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Claim and complete (registers)
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cc_q
    if (!rst_ni) begin
      claim_q    <= 1'b0;
      complete_q <= 1'b0;
    end else begin
      claim_q    <= push_d | mret_chain;
      complete_q <= mret_pop | mret_chain;
    end
  end

  // In the cycle before p the latched source is final (no late arrival once the word is read).
  always_ff @(posedge clk_i) begin : p_cc_id_q
    if (mret_chain) begin
      claim_id_q <= cand_id_i;
    end else if (push_d) begin
      claim_id_q <= id_q;
    end
    if (mret_pop || mret_chain) begin
      complete_id_q <= ss_top.id;
    end
  end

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
  assign irq_enter_o  = push_q;
  assign irq_return_o = mret_pop;
  assign irq_chain_o  = mret_chain;
  assign irq_mepc_o   = push_q ? arch_pc_q : {ss_top.mepc, 1'b0};
  assign irq_priv_o   = ss_top.priv;
  assign irq_mpie_o   = ss_top.mpie;
  assign irq_mpp_o    = ss_top.mpp;

  always_comb begin : p_irq_cause
    if (push_q) begin
      irq_mcause_o = irq_cause(id_q);
    end else if (mret_chain) begin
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
    end else if ((w_refetch && (seq_q == SEQ_OVF)) || (take && ss_full)) begin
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
    end else if (pc_wr_i) begin
      arch_pc_q <= pc_wr_pc_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Own CSRs: write decode (W)
  // -----------------------------------------------------------------------------------------------
  function automatic logic wr_to(logic we, logic [11:0] addr, logic [11:0] num);
    return we && (addr == num);
  endfunction

  word_t wd;
  logic  wr_level;
  logic  wr_thresh;
  logic  wr_ssctl;
  logic  wr_vtab;
  logic  wr_ssidx;
  logic  wr_ssdata;
  logic  cmd_spill;
  logic  cmd_fill;

  assign wd        = csr_wr_i.wdata;
  assign wr_level  = wr_to(csr_wr_i.we, csr_wr_i.addr, od_isa_pkg::CSR_ODLEVEL);
  assign wr_thresh = wr_to(csr_wr_i.we, csr_wr_i.addr, od_isa_pkg::CSR_ODTHRESH);
  assign wr_ssctl  = wr_to(csr_wr_i.we, csr_wr_i.addr, od_isa_pkg::CSR_ODSSCTL);
  assign wr_vtab   = wr_to(csr_wr_i.we, csr_wr_i.addr, od_isa_pkg::CSR_ODVTAB);
  assign wr_ssidx  = wr_to(csr_wr_i.we, csr_wr_i.addr, od_isa_pkg::CSR_ODSSIDX);
  assign wr_ssdata = wr_to(csr_wr_i.we, csr_wr_i.addr, od_isa_pkg::CSR_ODSSDATA);
  // SPILL and FILL together do nothing
  assign cmd_spill = wr_ssctl & wd[od_isa_pkg::SSCTL_SPILL] & ~wd[od_isa_pkg::SSCTL_FILL];
  assign cmd_fill  = wr_ssctl & wd[od_isa_pkg::SSCTL_FILL] & ~wd[od_isa_pkg::SSCTL_SPILL];

  // odlevel: CSR write, entry, chain, return; EXC: exception entry, exception return, entry,
  // return, CSR write (never two in one cycle, asserted)
  irq_prio_t level_d;
  logic      exc_d;

  always_comb begin : p_level
    level_d = level_q;
    if (push_q) begin
      level_d = prio_q;
    end else if (mret_chain) begin
      level_d = cand_prio_i;
    end else if (mret_pop) begin
      level_d = ss_top.level;
    end else if (wr_level) begin
      level_d = wd[od_irq_pkg::IRQ_PRIO_W-1:0];
    end
  end

  always_comb begin : p_exc
    exc_d = exc_q;
    if (exc_enter) begin
      exc_d = 1'b1;
    end else if (mret_std || push_q) begin
      exc_d = 1'b0;
    end else if (mret_pop) begin
      exc_d = ss_top.exc;
    end else if (wr_ssctl) begin
      exc_d = wd[od_isa_pkg::SSCTL_EXC];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_csr_q
    if (!rst_ni) begin
      level_q  <= '0;
      thresh_q <= '0;
      exc_q    <= 1'b0;
      vtab_q   <= '0;  // odvtab reads the ITCM base
      ssidx_q  <= '0;
    end else begin
      level_q <= level_d;
      exc_q   <= exc_d;
      if (wr_thresh) begin
        thresh_q <= wd[od_irq_pkg::IRQ_PRIO_W-1:0];
      end
      if (wr_vtab) begin
        vtab_q <= wd[ItcmAw-1:VTAB_LSB];
      end
      if (wr_ssidx) begin
        ssidx_q <= wd[SS_IDX_W-1:0];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Own CSRs: E1 read
  // -----------------------------------------------------------------------------------------------
  word_t ssctl_value;

  always_comb begin : p_ssctl
    ssctl_value                                         = '0;
    ssctl_value[od_isa_pkg::SSCTL_COUNT+:SSCTL_CNT_W]   = ss_count;
    ssctl_value[od_isa_pkg::SSCTL_DEPTH+:SSCTL_CNT_W]   = SSCTL_CNT_W'(Cfg.shadow_depth);
    ssctl_value[od_isa_pkg::SSCTL_SPILLED+:SSCTL_SPL_W] = ss_spilled;
    ssctl_value[od_isa_pkg::SSCTL_EXC]                  = exc_q;
  end

  always_comb begin : p_csr_rd
    csr_rd_rsp_o       = '0;
    csr_rd_rsp_o.hit   = 1'b1;
    csr_rd_rsp_o.rdata = '0;
    unique case (csr_rd_req_i.addr)
      od_isa_pkg::CSR_ODLEVEL:  csr_rd_rsp_o.rdata = word_t'(level_q);
      od_isa_pkg::CSR_ODTHRESH: csr_rd_rsp_o.rdata = word_t'(thresh_q);
      od_isa_pkg::CSR_ODSSCTL:  csr_rd_rsp_o.rdata = ssctl_value;
      od_isa_pkg::CSR_ODVTAB:   csr_rd_rsp_o.rdata = vtab_base;
      od_isa_pkg::CSR_ODSSIDX:  csr_rd_rsp_o.rdata = word_t'(ssidx_q);
      od_isa_pkg::CSR_ODSSDATA: csr_rd_rsp_o.rdata = ss_win_rdata;
      default:                  csr_rd_rsp_o.hit = 1'b0;
    endcase
  end

  // -----------------------------------------------------------------------------------------------
  // Shadow stack
  // -----------------------------------------------------------------------------------------------
  always_comb begin : p_push_entry
    ss_push_entry             = '0;
    ss_push_entry.ret_pc      = arch_pc_q[XLEN-1:1];
    ss_push_entry.mepc        = mepc_i[XLEN-1:1];
    ss_push_entry.mcause_irq  = mcause_i[XLEN-1];
    ss_push_entry.mcause_code = mcause_i[MCAUSE_CODE_W-1:0];
    ss_push_entry.id          = id_q;
    ss_push_entry.level       = level_q;
    ss_push_entry.priv        = priv_i;
    ss_push_entry.mpie        = mstatus_mpie_i;
    ss_push_entry.mpp         = mstatus_mpp_i;
    ss_push_entry.exc         = exc_q;
    ss_push_entry.ctx         = ctx_i;
  end

  od_shadow_stack #(
      .Cfg(Cfg)
  ) u_ss (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_q),
      .push_entry_i(ss_push_entry),
      .pop_i       (mret_pop),
      .upd_id_i    (mret_chain),
      .upd_id_val_i(cand_id_i),
      .spill_i     (cmd_spill),
      .fill_i      (cmd_fill),
      .stg_we_i    (wr_ssdata),
      .stg_idx_i   (ssidx_q),
      .stg_wdata_i (wd),
      .win_idx_i   (ssidx_q),
      .win_rdata_o (ss_win_rdata),
      .top_o       (ss_top),
      .empty_o     (ss_empty),
      .full_o      (ss_full),
      .count_o     (ss_count),
      .spilled_o   (ss_spilled)
  );

  // -----------------------------------------------------------------------------------------------
  // Outputs to the controller, the pipeline, the retire record and the context units
  // -----------------------------------------------------------------------------------------------
  assign claim_o       = claim_q;
  assign claim_id_o    = claim_id_q;
  assign complete_o    = complete_q;
  assign complete_id_o = complete_id_q;
  assign level_o       = level_q;
  assign thresh_o      = thresh_q;
  assign irq_kill_o    = take;
  assign issue_hold_o  = seq_busy;
  assign intr_mark_o   = (seq_q == SEQ_FIRST) & mark_q;
  assign intr_ovf_o    = ovf_q;
  assign intr_id_o     = mret_chain ? cand_id_i : id_q;
  assign intr_prio_o   = mret_chain ? cand_prio_i : prio_q;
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

  a_trap_seq_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(seq_q))
  else $error("od_trap: sequencer state unknown");

  a_trap_take_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_kill_o |-> (seq_q == SEQ_IDLE))
  else $error("od_trap: take outside IDLE");

  a_trap_claim_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |=> !claim_o)
  else $error("od_trap: claim in two consecutive cycles");

  a_trap_complete_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete_o |=> !complete_o)
  else $error("od_trap: complete in two consecutive cycles");

  a_trap_push_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |-> issue_hold_o)
  else $error("od_trap: push without the issue hold");

  a_trap_push_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_q || ovf_go_q) |-> (!w_any_i && !e2_any_i && !w_retire_i && !w_event))
  else $error("od_trap: push or overflow entry with instructions in E2 or W");

  a_trap_push_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_q || ovf_go_q) |-> (seq_q == (push_q ? SEQ_ENTRY : SEQ_OVF)))
  else $error("od_trap: push or overflow entry outside its state");

  // The pop and the chain happen in the W cycle of the MRET, which is alone in W and writes no
  // DSP state; the push happens with W empty: no other instruction commits with a restore.
  a_trap_ctx_restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctx_restore_o || (ctx_clear_o && !push_q)) |-> trap_req_i.mret)
  else $error("od_trap: context restore or chain clear without the MRET alone in W");

  a_trap_ctx_clear_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_q |-> !w_retire_i)
  else $error("od_trap: context clear in a cycle in which an instruction commits");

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

  a_trap_vec_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vec_done_i |-> (seq_q != SEQ_IDLE))
  else $error("od_trap: vector word read without a vector redirect");

  a_trap_claim_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_o |-> ((seq_q == SEQ_FIRST) || push_q))
  else $error("od_trap: claim outside the push cycle and FIRST");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
