// od_csr: privilege mode and the standard CSRs (trap CSRs, counters, ID registers) plus odcfg;
// read merge and legality check for every CSR access.
// Function: E1 read of the number in rd_req_i: own read data ORed with the answers of the other
// CSR-owning units (unit_rsp_i, masked by hit), and illegal_o when nobody implements the number,
// user mode accesses a non-user number, a read-only number is written, or user mode reads a counter
// whose mcounteren bit is 0; illegal_m_o, the same check with machine privilege and no
// counter-enable check, answers a debug access of a halted core. W write from the wr_i broadcast
// with the WARL rules of the registers page. Trap entry, MRET and interrupt entry, return and chain
// updates from od_trap (doc/trap.rst, Interrupt entry and return). Counters: mcycle, minstret
// (+instret_inc_i) and mhpmcounter3..13 (+hpm_event_i), each with its mcountinhibit bit.
// Latency: read data and illegal_o combinational in E1; writes, trap updates and counter
// increments take effect at the clock edge. A counter written by a CSR instruction takes the
// written half and does not increment in that cycle. The hart ID is sampled in the first cycle
// after reset.
// mstatus.FS (privileged specification): written by CSR writes of mstatus, set to Dirty by
// fs_dirty_i (a committing FPU instruction or FLW) and by CSR writes of fflags, frm or fcsr;
// while it is Off, accesses of those three CSRs are illegal (F instructions are illegal in decode
// through fs_off_o); SD reads FS == Dirty.
module od_csr
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type csr_rd_req_t = od_pkg::od_csr_rd_req_t,
    parameter type csr_rd_rsp_t = od_pkg::od_csr_rd_rsp_t,
    parameter type csr_wr_t = od_pkg::od_csr_wr_t,
    parameter int unsigned NumRsp = 4  // other units that own CSRs
) (
    input  logic                                  clk_i,           // clock
    input  logic                                  rst_ni,          // asynchronous reset
    // Static input
    input  word_t                                 hart_id_i,       // sampled after reset
    // E1 read and legality
    input  csr_rd_req_t                           rd_req_i,        // read request
    input  logic                                  rd_we_i,         // the access also writes
    input  csr_rd_rsp_t [             NumRsp-1:0] unit_rsp_i,      // other units' answers
    output word_t                                 rdata_o,         // merged read data
    output logic                                  illegal_o,       // the access is illegal
    output logic                                  illegal_m_o,     // ... for a debug access
    // W write broadcast
    input  csr_wr_t                               wr_i,            // committed CSR write
    // Trap updates from od_trap (W)
    input  logic                                  trap_enter_i,    // exception entry
    input  word_t                                 trap_mcause_i,   // new mcause
    // mepc bit 0 is always 0 (IALIGN 16): bit 0 of the new value is dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                                 trap_mepc_i,     // new mepc
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                                 trap_mtval_i,    // new mtval
    input  logic                                  trap_mret_i,     // MRET
    // Interrupt updates from od_trap: entry (cycle p), return (pop at W), chain (W)
    input  logic                                  irq_enter_i,     // interrupt entry
    input  logic                                  irq_return_i,    // interrupt return
    input  logic                                  irq_chain_i,     // tail chain
    // mepc bit 0 is always 0 (IALIGN 16): bit 0 of the new value is dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    input  word_t                                 irq_mepc_i,      // mepc (entry, return)
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                                 irq_mcause_i,    // mcause (all three)
    input  logic        [                    1:0] irq_priv_i,      // privilege (return)
    input  logic                                  irq_mpie_i,      // MPIE (return)
    input  logic        [                    1:0] irq_mpp_i,       // MPP (return)
    // Counter events (registered at their sources)
    input  logic        [                    1:0] instret_inc_i,   // instructions retiring
    input  logic        [od_isa_pkg::NUM_HPM-1:0] hpm_event_i,     // event pulses, HPM_*
    // Floating-point state (mstatus.FS)
    input  logic                                  fs_dirty_i,      // FP state written at W
    output logic                                  fs_off_o,        // FS is Off
    // Interrupt pending inputs (interrupt controller)
    input  logic                                  irq_software_i,  // mip.MSIP
    input  logic                                  irq_timer_i,     // mip.MTIP
    input  logic                                  irq_external_i,  // mip.MEIP
    // State outputs
    output logic        [                    1:0] priv_o,          // 11 machine, 00 user
    output logic                                  mstatus_mie_o,   // mstatus.MIE
    output logic                                  mstatus_mpie_o,  // mstatus.MPIE
    output logic        [                    1:0] mstatus_mpp_o,   // mstatus.MPP
    output word_t                                 mcause_o,        // mcause
    output logic                                  msie_o,          // mie.MSIE
    output logic                                  mtie_o,          // mie.MTIE
    output logic                                  meie_o,          // mie.MEIE
    output word_t                                 mtvec_o,         // exception entry address
    output word_t                                 mepc_o,          // return address
    output logic                                  irq_wake_o,      // (mip & mie) != 0
    output logic                                  static_pred_o    // odcfg[0]
);

  import od_isa_pkg::*;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (NumRsp < 1) begin : g_check_rsp
    $error("od_csr: NumRsp must be at least 1");
  end
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_csr: illegal configuration");
  end
  if ($bits(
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
    $error("od_csr: CSR bus types must have the layout of the od_pkg structs");
  end

  // -----------------------------------------------------------------------------------------------
  // Encodings and field positions
  // -----------------------------------------------------------------------------------------------
  localparam logic [1:0] PrivU = 2'b00;
  localparam logic [1:0] PrivM = 2'b11;

  localparam int unsigned MstatusMie = 3;
  localparam int unsigned MstatusMpie = 7;
  localparam int unsigned MstatusMpp = 11;  // [12:11]
  localparam int unsigned MstatusFs = 13;  // [14:13]
  localparam int unsigned MstatusSd = 31;
  localparam logic [1:0] FsOff = 2'b00;
  localparam logic [1:0] FsDirty = 2'b11;
  localparam int unsigned IrqSoft = 3;  // MSIE / MSIP
  localparam int unsigned IrqTimer = 7;  // MTIE / MTIP
  localparam int unsigned IrqExt = 11;  // MEIE / MEIP
  localparam int unsigned CauseW = 7;  // mcause code bits kept (interrupt codes 16 + ID)

  // misa: MXL = 1, extensions C, F, I, M, U, X
  localparam word_t MisaValue = 32'h4000_0000 | (32'd1 << 2)  // C
  | (32'd1 << 5)  // F
  | (32'd1 << 8)  // I
  | (32'd1 << 12)  // M
  | (32'd1 << 20)  // U
  | (32'd1 << 23);  // X

  // Counters: index 0 mcycle, 1 minstret, 2 + j mhpmcounter(3 + j)
  localparam int unsigned NumCtr = 2 + NUM_HPM;
  localparam int unsigned CtrW = 64;
  localparam int unsigned CtrIdxW = 5;  // counter number in CSR bits [4:0]
  localparam int unsigned FirstHpm = 3;  // CSR counter number of mhpmcounter3
  localparam int unsigned CtrEnW = FirstHpm + NUM_HPM;  // mcounteren/mcountinhibit bits
  localparam int unsigned CtrCy = 0;  // mcounteren/mcountinhibit bit of cycle
  localparam int unsigned CtrIr = 2;  // ... of instret
  localparam logic [CtrEnW-1:0] CtrEnMask = ~(CtrEnW'(1) << 1);  // bit 1 (time) absent

  // Counter number groups: addr[11:8], addr[7] high half, addr[6:5] 00, addr[4:0] counter
  localparam logic [3:0] CtrGrpMachine = 4'hB;
  localparam logic [3:0] CtrGrpUser = 4'hC;
  localparam logic [6:0] HpmEventGrp = 7'b0011001;  // 0x320..0x33F, addr[11:5]

  // -----------------------------------------------------------------------------------------------
  // State
  // -----------------------------------------------------------------------------------------------
  logic                         priv_m_q;  // 1: machine mode
  logic                         mie_q;  // mstatus.MIE
  logic                         mpie_q;  // mstatus.MPIE
  logic                         mpp_m_q;  // mstatus.MPP is M (else U)
  logic  [       1:0]           fs_q;  // mstatus.FS
  logic  [       2:0]           irq_en_q;  // mie: MEIE, MTIE, MSIE
  logic  [  XLEN-1:2]           mtvec_q;
  word_t                        mscratch_q;
  logic  [  XLEN-1:1]           mepc_q;
  logic                         mcause_irq_q;
  logic  [CauseW-1:0]           mcause_code_q;
  word_t                        mtval_q;
  logic  [CtrEnW-1:0]           mcounteren_q;
  logic  [CtrEnW-1:0]           mcountinhibit_q;
  logic  [NumCtr-1:0][CtrW-1:0] ctr_q;
  logic                         odcfg_q;
  word_t                        hartid_q;
  logic                         hartid_valid_q;

  // -----------------------------------------------------------------------------------------------
  // Address decode shared by read, legality and write
  // -----------------------------------------------------------------------------------------------
  // Counter number to counter index; valid for cycle, instret and hpm3..13
  function automatic logic ctr_impl(logic [CtrIdxW-1:0] n);
    return (n == 5'd0) || (n == 5'd2) || ((n >= 5'(FirstHpm)) && (n < 5'(FirstHpm + NUM_HPM)));
  endfunction

  function automatic int unsigned ctr_index(logic [CtrIdxW-1:0] n);
    if (n == 5'd0) return 0;
    if (n == 5'd2) return 1;
    return 2 + int'(n) - FirstHpm;
  endfunction

  // Counter group test on a[11:8] (group) and a[6:5] (must be 00); a[7] selects the high half
  // fflags, frm, fcsr (owned by od_fpu)
  function automatic logic is_fp_csr(logic [11:0] a);
    return (a == CSR_FFLAGS) || (a == CSR_FRM) || (a == CSR_FCSR);
  endfunction

  function automatic logic is_ctr_grp(logic [3:0] grp_bits, logic [1:0] zero_bits, logic [3:0] grp);
    return (grp_bits == grp) && (zero_bits == 2'b00);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // E1 read: own registers
  // -----------------------------------------------------------------------------------------------
  logic  [11:0] ra;
  logic         own_hit;
  word_t        own_rdata;
  word_t        mip_value;
  word_t        mie_value;
  word_t        mstatus_value;

  logic         ra_ctr_m;  // machine counter 0xB00..0xB1F, 0xB80..0xB9F
  logic         ra_ctr_u;  // user counter shadow 0xC00..0xC1F, 0xC80..0xC9F

  assign ra = rd_req_i.addr;
  assign ra_ctr_m = is_ctr_grp(ra[11:8], ra[6:5], CtrGrpMachine);
  assign ra_ctr_u = is_ctr_grp(ra[11:8], ra[6:5], CtrGrpUser);

  assign mstatus_value = word_t'({mpp_m_q, mpp_m_q}) << MstatusMpp
                       | word_t'(mpie_q) << MstatusMpie
                       | word_t'(mie_q) << MstatusMie
                       | word_t'(fs_q) << MstatusFs
                       | word_t'(fs_q == FsDirty) << MstatusSd;
  assign mie_value     = word_t'(irq_en_q[2]) << IrqExt
                       | word_t'(irq_en_q[1]) << IrqTimer
                       | word_t'(irq_en_q[0]) << IrqSoft;
  assign mip_value     = word_t'(irq_external_i) << IrqExt
                       | word_t'(irq_timer_i) << IrqTimer
                       | word_t'(irq_software_i) << IrqSoft;

  always_comb begin
    own_hit   = 1'b1;
    own_rdata = '0;
    if (ra_ctr_m || ra_ctr_u) begin
      // mcycle/minstret/mhpmcounter and their user shadows; 10..31 read 0, time absent
      own_hit = (ra[CtrIdxW-1:0] != 5'd1);
      if (ctr_impl(ra[CtrIdxW-1:0])) begin
        own_rdata = ra[7] ? ctr_q[ctr_index(ra[CtrIdxW-1:0])][CtrW-1:XLEN] :
            ctr_q[ctr_index(ra[CtrIdxW-1:0])][XLEN-1:0];
      end
    end else if (ra[11:5] == HpmEventGrp) begin
      // mhpmevent3..31 (0x320 itself is mcountinhibit, 0x321/0x322 do not exist)
      own_hit = (ra[CtrIdxW-1:0] >= 5'(FirstHpm)) || (ra == CSR_MCOUNTINHIBIT);
      if (ra == CSR_MCOUNTINHIBIT) begin
        own_rdata = word_t'(mcountinhibit_q);
      end else if (ctr_impl(ra[CtrIdxW-1:0])) begin
        own_rdata = word_t'(ra[CtrIdxW-1:0]);
      end
    end else begin
      unique case (ra)
        CSR_MSTATUS:    own_rdata = mstatus_value;
        CSR_MSTATUSH:   own_rdata = '0;
        CSR_MISA:       own_rdata = MisaValue;
        CSR_MIE:        own_rdata = mie_value;
        CSR_MIP:        own_rdata = mip_value;
        CSR_MTVEC:      own_rdata = {mtvec_q, 2'b00};
        CSR_MCOUNTEREN: own_rdata = word_t'(mcounteren_q);
        CSR_MSCRATCH:   own_rdata = mscratch_q;
        CSR_MEPC:       own_rdata = {mepc_q, 1'b0};
        CSR_MCAUSE:     own_rdata = {mcause_irq_q, {(XLEN - 1 - CauseW) {1'b0}}, mcause_code_q};
        CSR_MTVAL:      own_rdata = mtval_q;
        CSR_MVENDORID:  own_rdata = '0;
        CSR_MARCHID:    own_rdata = '0;
        CSR_MIMPID:     own_rdata = '0;
        CSR_MHARTID:    own_rdata = hartid_q;
        CSR_MCONFIGPTR: own_rdata = '0;
        CSR_ODCFG:      own_rdata = word_t'(odcfg_q);
        default:        own_hit = 1'b0;
      endcase
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Read merge over the other units
  // -----------------------------------------------------------------------------------------------
  word_t              unit_rdata;
  logic  [NumRsp-1:0] unit_hit;

  always_comb begin
    unit_rdata = '0;
    for (int unsigned k = 0; k < NumRsp; k++) begin
      unit_hit[k] = unit_rsp_i[k].hit;
      unit_rdata  = unit_rdata | (unit_rsp_i[k].hit ? unit_rsp_i[k].rdata : '0);
    end
  end

  assign rdata_o = (own_hit ? own_rdata : '0) | unit_rdata;

  // -----------------------------------------------------------------------------------------------
  // Legality
  // -----------------------------------------------------------------------------------------------
  logic            exists;
  logic            priv_ok;
  logic            write_ok;
  logic            counter_ok;
  logic            fp_ok;
  logic [XLEN-1:0] counteren_full;

  assign counteren_full = word_t'(mcounteren_q);
  assign exists         = own_hit | (|unit_hit);
  assign priv_ok        = priv_m_q | (ra[9:8] == PrivU);
  assign write_ok       = ~(rd_we_i & (ra[11:10] == 2'b11));
  assign counter_ok     = priv_m_q | ~ra_ctr_u | counteren_full[ra[CtrIdxW-1:0]];
  assign fp_ok          = (fs_q != FsOff) | ~is_fp_csr(ra);
  assign illegal_o      = rd_req_i.re & ~(exists & priv_ok & write_ok & counter_ok & fp_ok);
  // A debug access of a halted core has machine privilege and no counter-enable check
  assign illegal_m_o    = rd_req_i.re & ~(exists & write_ok & fp_ok);

  // -----------------------------------------------------------------------------------------------
  // W write decode
  // -----------------------------------------------------------------------------------------------
  logic  [11:0] wa;
  word_t        wd;

  assign wa = wr_i.addr;
  assign wd = wr_i.wdata;

  logic wr_we;

  assign wr_we = wr_i.we;

  function automatic logic wr_to(logic we, logic [11:0] a, logic [11:0] num);
    return we && (a == num);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Privilege and mstatus: trap updates first, then CSR writes
  // -----------------------------------------------------------------------------------------------
  logic priv_m_d;
  logic mie_d;
  logic mpie_d;
  logic mpp_m_d;

  always_comb begin
    priv_m_d = priv_m_q;
    mie_d    = mie_q;
    mpie_d   = mpie_q;
    mpp_m_d  = mpp_m_q;
    if (trap_enter_i) begin
      mpie_d   = mie_q;
      mie_d    = 1'b0;
      mpp_m_d  = priv_m_q;
      priv_m_d = 1'b1;
    end else if (trap_mret_i) begin
      priv_m_d = mpp_m_q;
      mie_d    = mpie_q;
      mpie_d   = 1'b1;
      mpp_m_d  = 1'b0;
    end else if (irq_enter_i) begin
      // MIE stays 1: handlers run with interrupts enabled (preemption by the level)
      mpie_d   = 1'b1;
      mpp_m_d  = priv_m_q;
      priv_m_d = 1'b1;
    end else if (irq_return_i) begin
      priv_m_d = (irq_priv_i == PrivM);
      mie_d    = 1'b1;
      mpie_d   = irq_mpie_i;
      mpp_m_d  = (irq_mpp_i == PrivM);
    end else if (wr_to(wr_we, wa, CSR_MSTATUS)) begin
      mie_d   = wd[MstatusMie];
      mpie_d  = wd[MstatusMpie];
      mpp_m_d = (wd[MstatusMpp+:2] == PrivM);  // 01 and 10 become U
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_m_q <= 1'b1;
      mie_q    <= 1'b0;
      mpie_q   <= 1'b0;
      mpp_m_q  <= 1'b1;
    end else begin
      priv_m_q <= priv_m_d;
      mie_q    <= mie_d;
      mpie_q   <= mpie_d;
      mpp_m_q  <= mpp_m_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // mstatus.FS: a CSR write of mstatus stores it; a committed FP state write sets Dirty (the two
  // never coincide: CSR instructions are serializing)
  // -----------------------------------------------------------------------------------------------
  logic [1:0] fs_d;

  always_comb begin : p_fs
    fs_d = fs_q;
    if (wr_to(wr_we, wa, CSR_MSTATUS)) begin
      fs_d = wd[MstatusFs+:2];
    end else if (fs_dirty_i || (wr_we && is_fp_csr(wa))) begin
      fs_d = FsDirty;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_fs_q
    if (!rst_ni) begin
      fs_q <= FsOff;
    end else begin
      fs_q <= fs_d;
    end
  end

  assign fs_off_o = (fs_q == FsOff);

  // -----------------------------------------------------------------------------------------------
  // Trap CSRs: mepc, mcause, mtval (trap entry first, then CSR writes)
  // -----------------------------------------------------------------------------------------------
  logic  [  XLEN-1:1] mepc_d;
  logic               mcause_irq_d;
  logic  [CauseW-1:0] mcause_code_d;
  word_t              mtval_d;

  always_comb begin
    mepc_d        = mepc_q;
    mcause_irq_d  = mcause_irq_q;
    mcause_code_d = mcause_code_q;
    mtval_d       = mtval_q;
    if (trap_enter_i) begin
      mepc_d        = trap_mepc_i[XLEN-1:1];
      mcause_irq_d  = trap_mcause_i[XLEN-1];
      mcause_code_d = trap_mcause_i[CauseW-1:0];
      mtval_d       = trap_mtval_i;
    end else if (irq_enter_i || irq_return_i) begin
      mepc_d        = irq_mepc_i[XLEN-1:1];
      mcause_irq_d  = irq_mcause_i[XLEN-1];
      mcause_code_d = irq_mcause_i[CauseW-1:0];
    end else if (irq_chain_i) begin
      mcause_irq_d  = irq_mcause_i[XLEN-1];
      mcause_code_d = irq_mcause_i[CauseW-1:0];
    end else begin
      if (wr_to(wr_we, wa, CSR_MEPC)) begin
        mepc_d = wd[XLEN-1:1];
      end
      if (wr_to(wr_we, wa, CSR_MCAUSE)) begin
        mcause_irq_d  = wd[XLEN-1];
        mcause_code_d = wd[CauseW-1:0];
      end
      if (wr_to(wr_we, wa, CSR_MTVAL)) begin
        mtval_d = wd;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mepc_q        <= '0;
      mcause_irq_q  <= 1'b0;
      mcause_code_q <= '0;
      mtval_q       <= '0;
    end else begin
      mepc_q        <= mepc_d;
      mcause_irq_q  <= mcause_irq_d;
      mcause_code_q <= mcause_code_d;
      mtval_q       <= mtval_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Other machine CSRs written only by CSR instructions
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_en_q        <= '0;
      mtvec_q         <= '0;
      mscratch_q      <= '0;
      mcounteren_q    <= '0;
      mcountinhibit_q <= '0;
      odcfg_q         <= 1'b0;
    end else begin
      if (wr_to(wr_we, wa, CSR_MIE)) begin
        irq_en_q <= {wd[IrqExt], wd[IrqTimer], wd[IrqSoft]};
      end
      if (wr_to(wr_we, wa, CSR_MTVEC)) begin
        mtvec_q <= wd[XLEN-1:2];
      end
      if (wr_to(wr_we, wa, CSR_MSCRATCH)) begin
        mscratch_q <= wd;
      end
      if (wr_to(wr_we, wa, CSR_MCOUNTEREN)) begin
        mcounteren_q <= wd[CtrEnW-1:0] & CtrEnMask;
      end
      if (wr_to(wr_we, wa, CSR_MCOUNTINHIBIT)) begin
        mcountinhibit_q <= wd[CtrEnW-1:0] & CtrEnMask;
      end
      if (wr_to(wr_we, wa, CSR_ODCFG)) begin
        odcfg_q <= wd[0];
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Counters: a CSR write of one half replaces that half and suppresses the increment
  // -----------------------------------------------------------------------------------------------
  logic [NumCtr-1:0][CtrW-1:0] ctr_d;
  logic [NumCtr-1:0][     1:0] ctr_inc;
  logic [NumCtr-1:0]           ctr_inhibit;
  logic                        wr_ctr;

  assign wr_ctr = wr_we & is_ctr_grp(wa[11:8], wa[6:5], CtrGrpMachine) & ctr_impl(wa[CtrIdxW-1:0]);

  logic [NUM_HPM-1:0] hpm_inhibit;

  assign hpm_inhibit = mcountinhibit_q[CtrEnW-1:FirstHpm];

  always_comb begin
    ctr_inc[0]     = 2'd1;
    ctr_inhibit[0] = mcountinhibit_q[CtrCy];
    ctr_inc[1]     = instret_inc_i;
    ctr_inhibit[1] = mcountinhibit_q[CtrIr];
    for (int unsigned j = 0; j < NUM_HPM; j++) begin
      ctr_inc[2+j]     = {1'b0, hpm_event_i[j]};
      ctr_inhibit[2+j] = hpm_inhibit[j];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumCtr; k++) begin
      if (wr_ctr && (ctr_index(wa[CtrIdxW-1:0]) == k)) begin
        ctr_d[k] = wa[7] ? {wd, ctr_q[k][XLEN-1:0]} : {ctr_q[k][CtrW-1:XLEN], wd};
      end else if (!ctr_inhibit[k]) begin
        ctr_d[k] = ctr_q[k] + CtrW'(ctr_inc[k]);
      end else begin
        ctr_d[k] = ctr_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_q <= '0;
    end else begin
      ctr_q <= ctr_d;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Hart ID: sampled in the first cycle after reset (the top holds it static)
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hartid_valid_q <= 1'b0;
    end else begin
      hartid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hartid_valid_q) begin
      hartid_q <= hart_id_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------------------------
  assign priv_o         = priv_m_q ? PrivM : PrivU;
  assign mstatus_mie_o  = mie_q;
  assign mstatus_mpie_o = mpie_q;
  assign mstatus_mpp_o  = {mpp_m_q, mpp_m_q};
  assign mcause_o       = {mcause_irq_q, {(XLEN - 1 - CauseW) {1'b0}}, mcause_code_q};
  assign msie_o         = irq_en_q[0];
  assign mtie_o         = irq_en_q[1];
  assign meie_o         = irq_en_q[2];
  assign mtvec_o        = {mtvec_q, 2'b00};
  assign mepc_o         = {mepc_q, 1'b0};
  assign irq_wake_o     = |(irq_en_q &{irq_external_i, irq_timer_i, irq_software_i});
  assign static_pred_o  = odcfg_q;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // At most one responder owns a number.
  a_csr_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i.re |-> $onehot0(
      {own_hit, unit_hit}
  ))
  else $error("od_csr: CSR number %h answered by more than one unit", ra);

  // Exception entry and MRET are exclusive, and neither coincides with a CSR write.
  a_csr_trap_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {trap_enter_i, trap_mret_i, irq_enter_i, irq_return_i, irq_chain_i}
  ))
  else $error("od_csr: two trap or interrupt updates in one cycle");

  a_csr_trap_wr_excl :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (trap_enter_i || trap_mret_i || irq_enter_i || irq_return_i || irq_chain_i) |-> !wr_i.we
  )
  else $error("od_csr: trap update in the same cycle as a CSR write");

  a_csr_instret_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) instret_inc_i != 2'd3)
  else $error("od_csr: more than two instructions retire in one cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
