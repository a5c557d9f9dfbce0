// od_trap_regs: the trap unit's own CSRs and the shadow stack (doc/trap.rst, Shadow stack,
// Sequencer implementation).
// Function: odlevel, odthresh, odvtab, odssctl (EXC and the SPILL/FILL commands; the counts are
// the stack's), odssidx and odssdata (staging entry write, oldest-entry window read), and
// od_shadow_stack. odlevel follows the push (latched priority), the chain (candidate priority)
// and the pop (the top entry's level) before a CSR write; EXC is set by an exception entry,
// cleared by a standard MRET and the push, restored by the pop, then written by software. The
// push entry is formed here from the return PC and the CSR state of the push cycle.
// Latency: CSR writes and updates take effect at the clock edge of their cycle (W); the E1 read
// answer is combinational from the registers (no forwarding of a write of the cycle).
// Handshakes: at most one of push, pop, chain, exception entry and standard MRET per cycle
// (od_trap asserts it); the CSR bus follows the CSR access protocol.
module od_trap_regs
  import od_pkg::*;
  import od_trap_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg          = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type             csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type             csr_wr_t     = od_pkg::od_csr_wr_t
) (
    input  logic                                    clk_i,           // clock
    input  logic                                    rst_ni,          // asynchronous reset, low
    // CSR bus: odlevel, odthresh, odssctl, odvtab, odssidx, odssdata
    // The number is decoded independent of the read strobe (the CSR access protocol).
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_rd_req_t                             csr_rd_req_i,    // E1 read (number decoded)
    /* verilator lint_on UNUSEDSIGNAL */
    output csr_rd_rsp_t                             csr_rd_rsp_o,    // hit and read data
    input  csr_wr_t                                 csr_wr_i,        // W write broadcast
    // Updates (sequencer and exception path, W cycle)
    input  logic                                    push_i,          // interrupt entry push
    input  od_irq_pkg::irq_id_t                     push_id_i,       // its source
    input  od_irq_pkg::irq_prio_t                   push_prio_i,     // its priority
    input  logic                                    pop_i,           // interrupt return (pop)
    input  logic                                    chain_i,         // tail chain to the candidate
    input  od_irq_pkg::irq_id_t                     cand_id_i,       // candidate ID (chain)
    input  od_irq_pkg::irq_prio_t                   cand_prio_i,     // candidate priority (chain)
    input  logic                                    exc_enter_i,     // exception entry
    input  logic                                    mret_std_i,      // standard MRET
    // Context saved by the push (bit 0 of a PC is zero and not stored)
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                                   ret_pc_i,        // return PC (architectural)
    input  word_t                                   mepc_i,          // mepc
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                                   mcause_i,        // mcause
    input  logic                  [            1:0] priv_i,          // current privilege
    input  logic                                    mstatus_mpie_i,  // mstatus.MPIE
    input  logic                  [            1:0] mstatus_mpp_i,   // mstatus.MPP
    input  od_ss_ctx_t                              ctx_i,           // committed DSP context
    // State
    output od_irq_pkg::irq_prio_t                   level_o,         // odlevel
    output od_irq_pkg::irq_prio_t                   thresh_o,        // odthresh
    output logic                                    exc_o,           // odssctl.EXC
    output logic                  [XLEN-1:VTAB_LSB] vtab_hi_o,       // odvtab, bits 31:9
    output od_ss_entry_t                            ss_top_o,        // top shadow-stack entry
    output logic                                    ss_empty_o,      // no hardware entry
    output logic                                    ss_full_o,       // no free entry
    output logic                  [SSCTL_SPL_W-1:0] ss_spilled_o     // entries spilled
);

  import od_irq_pkg::irq_prio_t;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_trap_regs: illegal configuration");
  end

  localparam int unsigned ItcmAw = $clog2(Cfg.itcm_bytes);  // ITCM offset bits
  localparam int unsigned VtabW = ItcmAw - VTAB_LSB;  // odvtab bits kept

  if (VtabW < 1) begin : g_check_vtab
    $error("od_trap_regs: the ITCM must be larger than one 512-byte vector table");
  end

  // -----------------------------------------------------------------------------------------------
  // Registers (declarations; next state below)
  // -----------------------------------------------------------------------------------------------
  irq_prio_t                      level_q;  // odlevel
  irq_prio_t                      thresh_q;  // odthresh
  logic         [      VtabW-1:0] vtab_q;  // odvtab ITCM offset bits [ItcmAw-1:9]
  ss_idx_t                        ssidx_q;  // odssidx
  logic                           exc_q;  // odssctl.EXC

  // Shadow stack
  od_ss_entry_t                   ss_top;
  od_ss_entry_t                   ss_push_entry;
  logic         [SSCTL_CNT_W-1:0] ss_count;
  logic         [SSCTL_SPL_W-1:0] ss_spilled;
  word_t                          ss_win_rdata;

  word_t                          vtab_base;  // odvtab as read

  assign vtab_base = Cfg.itcm_base | (word_t'(vtab_q) << VTAB_LSB);

  // -----------------------------------------------------------------------------------------------
  // Write decode (W)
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
    if (push_i) begin
      level_d = push_prio_i;
    end else if (chain_i) begin
      level_d = cand_prio_i;
    end else if (pop_i) begin
      level_d = ss_top.level;
    end else if (wr_level) begin
      level_d = wd[od_irq_pkg::IRQ_PRIO_W-1:0];
    end
  end

  always_comb begin : p_exc
    exc_d = exc_q;
    if (exc_enter_i) begin
      exc_d = 1'b1;
    end else if (mret_std_i || push_i) begin
      exc_d = 1'b0;
    end else if (pop_i) begin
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
  // E1 read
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
    ss_push_entry.ret_pc      = ret_pc_i[XLEN-1:1];
    ss_push_entry.mepc        = mepc_i[XLEN-1:1];
    ss_push_entry.mcause_irq  = mcause_i[XLEN-1];
    ss_push_entry.mcause_code = mcause_i[MCAUSE_CODE_W-1:0];
    ss_push_entry.id          = push_id_i;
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
      .push_i      (push_i),
      .push_entry_i(ss_push_entry),
      .pop_i       (pop_i),
      .upd_id_i    (chain_i),
      .upd_id_val_i(cand_id_i),
      .spill_i     (cmd_spill),
      .fill_i      (cmd_fill),
      .stg_we_i    (wr_ssdata),
      .stg_idx_i   (ssidx_q),
      .stg_wdata_i (wd),
      .win_idx_i   (ssidx_q),
      .win_rdata_o (ss_win_rdata),
      .top_o       (ss_top),
      .empty_o     (ss_empty_o),
      .full_o      (ss_full_o),
      .count_o     (ss_count),
      .spilled_o   (ss_spilled)
  );

  // -----------------------------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------------------------
  assign level_o      = level_q;
  assign thresh_o     = thresh_q;
  assign exc_o        = exc_q;
  assign vtab_hi_o    = vtab_base[XLEN-1:VTAB_LSB];
  assign ss_top_o     = ss_top;
  assign ss_spilled_o = ss_spilled;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // The level and EXC updates have one source per cycle; none comes with a CSR write.
  a_trap_regs_upd_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {push_i, pop_i, chain_i, exc_enter_i, mret_std_i}
  ))
  else $error("od_trap_regs: two level or EXC updates in one cycle");

  a_trap_regs_upd_no_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_i || pop_i || chain_i || exc_enter_i) |-> !(wr_level || wr_ssctl))
  else $error("od_trap_regs: level or EXC update together with its CSR write");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
