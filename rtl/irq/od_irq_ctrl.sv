// od_irq_ctrl: core-local interrupt controller: N = Cfg.irq_sources external sources (od_sync,
// then level or edge) and internal sources N bus error, N+1 timer (od_mtimer), N+2 software,
// N+3 ECC corrected and N+4 ECC uncorrectable (status bits of od_tcm_ecc);
// per-source morphing (od_irq_src); arbitration of the highest effective priority, lowest ID on a
// tie, in two register stages (od_irq_arb_tree); register port for the core-local region.
// Register map (offsets in the region, 32-bit words; doc/irq.rst):
//   0x0000+4*ID CTRL  [0] en [1] edge [7:4] prio [8] men [9] mdown [15:12] mlim;
//                     read only [19:16] eff prio [20] pending [21] in service [22] requesting
//   0x0400+4*ID MINT [15:0] interval (0: 65536)   0x0800+4*w PEND (write 1 sets an edge)
//   0x0880+4*w PCLR (write 1 clears)   0x0900+4*w INSERV   0x0C00 INFO   0x0C04 CAND
//   0x1000 BERRST [1] ovf [0] pend (write 1 clears)   0x1004 BERRADDR   0x2000 MSIP
//   0x2008/0x200C MTIMECMP lo/hi   0x2010/0x2014 MTIME lo/hi   0x3000 TCMSTARVE (tcm_limit_*);
//   0x3100-0x3138 ECC (od_tcm_ecc, ecc_rdata_i); 0x3200-0x3210 the instruction cache (od_icache,
//   ic_*_i); trace (od_trace, trc_*_i); else err
// irq_req_o: the candidate is above level_i and thresh_i and its class is enabled in mie.
// Latency: source input (synchronized) to candidate and irq_req_o 2 cycles; register response
// the cycle after the request (read data of the request cycle); writes act at its end.
// Handshakes: reg_req_i always accepted, one per cycle; claim_i/complete_i single-cycle events
// from trap-unit registers: claim sets in service, clears the edge latch and restarts morphing,
// complete clears in service. A claim or a write that lowers the candidate's source drops it.
module od_irq_ctrl
  import od_pkg::*;
  import od_irq_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg        = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             reg_req_t  = od_irq_pkg::od_reg_req_t,
    parameter type             reg_rsp_t  = od_irq_pkg::od_reg_rsp_t,
    parameter type             limit_wr_t = od_tcm_pkg::od_tcm_limit_wr_t
) (
    // Clock and reset
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset, active low
    // Interrupt sources
    input logic [Cfg.irq_sources-1:0] irq_i,  // external sources, asynchronous
    // Imprecise bus error (BIU)
    input logic bus_err_i,  // AXI write error, one-cycle pulse
    input word_t bus_err_addr_i,  // its address
    output logic bus_err_o,  // bus error pending (status)
    // Register port (LSU, core-local region)
    input reg_req_t reg_req_i,  // request
    output reg_rsp_t reg_rsp_o,  // response, the next cycle
    // Trap unit: level, threshold and class enables (registers of the trap unit)
    input irq_prio_t level_i,  // current level (odlevel)
    input irq_prio_t thresh_i,  // threshold (odthresh)
    input logic msie_i,  // mie.MSIE
    input logic mtie_i,  // mie.MTIE
    input logic meie_i,  // mie.MEIE
    // Trap unit: candidate and request
    output logic cand_valid_o,  // a candidate is presented
    output irq_id_t cand_id_o,  // its ID
    output irq_prio_t cand_prio_o,  // its effective priority
    output logic irq_req_o,  // the candidate is to be taken
    // Trap unit: claim and complete
    input logic claim_i,  // the handler of claim_id_i entered
    input irq_id_t claim_id_i,  // claimed ID
    input logic complete_i,  // the handler of complete_id_i returns
    input irq_id_t complete_id_i,  // completed ID
    // Interrupt pending bits for mip
    output logic msip_o,  // mip.MSIP
    output logic mtip_o,  // mip.MTIP
    output logic meip_o,  // mip.MEIP
    // TCM arbiters: starvation limit (TCMSTARVE)
    output limit_wr_t tcm_limit_wr_o,  // write, to all three arbiters
    input od_tcm_pkg::starve_cnt_t tcm_limit_i,  // current limit (ITCM arbiter)
    // TCM ECC (od_tcm_ecc): register read data and the two status bits
    input word_t ecc_rdata_i,  // read data of the addressed ECC register
    input logic ecc_ce_i,  // ECCSTAT.CEP: input of source N+3
    input logic ecc_ue_i,  // ECCSTAT.UEP: input of source N+4
    // Instruction cache registers (od_icache): decode and read data of the request
    input logic ic_mapped_i,  // the offset is a cache register
    input word_t ic_rdata_i,  // read data of the addressed cache register
    // Instruction trace registers (od_trace): read data, RAM data of the response cycle
    input word_t trc_rdata_i,  // read data of the addressed trace register
    input logic trc_late_i,  // this cycle's response carries trace RAM data
    input word_t trc_late_rdata_i  // ... this word
);

  localparam int unsigned NExt = Cfg.irq_sources;
  localparam int unsigned N = irq_num_src(Cfg);
  localparam int unsigned IdW = $clog2(N);
  localparam int unsigned IdBerr = NExt + IRQ_INT_BERR;
  localparam int unsigned IdTimer = NExt + IRQ_INT_TIMER;
  localparam int unsigned IdSoft = NExt + IRQ_INT_SOFT;
  localparam int unsigned IdEccCe = NExt + IRQ_INT_ECCCE;
  localparam int unsigned IdEccUe = NExt + IRQ_INT_ECCUE;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_irq_ctrl: illegal configuration");
  end
  if (IdW > IRQ_ID_W) begin : g_check_id
    $error("od_irq_ctrl: IDs do not fit irq_id_t");
  end
  if (($bits(
          reg_req_t
      ) != $bits(
          od_reg_req_t
      )) || ($bits(
          reg_rsp_t
      ) != $bits(
          od_reg_rsp_t
      ))) begin : g_check_types
    $error("od_irq_ctrl: register port types must have the layout of the od_irq_pkg structs");
  end

  // -----------------------------------------------------------------------------------------------
  // External inputs: two-flop synchronizer; edge detection follows in od_irq_src
  // -----------------------------------------------------------------------------------------------
  logic [NExt-1:0] irq_sync;

  od_sync #(
      .Stages    (2),
      .Width     (NExt),
      .ResetValue('0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_i),
      .q_o   (irq_sync)
  );

  // -----------------------------------------------------------------------------------------------
  // Register block, timer and software interrupt
  // -----------------------------------------------------------------------------------------------
  irq_ctrl_t [  N-1:0] src_ctrl;
  irq_mint_t [  N-1:0] src_mint;
  logic      [  N-1:0] src_pending;
  logic      [  N-1:0] src_ins;
  logic      [  N-1:0] src_req;
  irq_prio_t [  N-1:0] src_prio;
  logic      [  N-1:0] ctrl_we;
  logic      [  N-1:0] mint_we;
  logic      [  N-1:0] pset;
  logic      [  N-1:0] pclr;
  logic      [  N-1:0] pclr_wr;
  word_t               wdata;
  logic      [    3:0] be;
  logic                berr_pend;
  logic                berr_wr;
  logic                tmr_hit;
  word_t               tmr_data;
  logic                soft_wr;
  logic                timer_wr;
  logic                msip;
  logic                mtip;
  logic                tree_valid;
  logic      [IdW-1:0] tree_id;
  irq_prio_t           tree_prio;
  logic                irq_req;
  logic                ecc_stat_wr;

  od_mtimer #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t)
  ) u_mtimer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .reg_req_i (reg_req_i),
      .rd_hit_o  (tmr_hit),
      .rd_data_o (tmr_data),
      .soft_wr_o (soft_wr),
      .timer_wr_o(timer_wr),
      .msip_o    (msip),
      .mtip_o    (mtip)
  );

  od_irq_regs #(
      .Cfg       (Cfg),
      .reg_req_t (reg_req_t),
      .reg_rsp_t (reg_rsp_t),
      .limit_wr_t(limit_wr_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .ctrl_i          (src_ctrl),
      .mint_i          (src_mint),
      .pending_i       (src_pending),
      .ins_i           (src_ins),
      .req_i           (src_req),
      .prio_i          (src_prio),
      .cand_valid_i    (tree_valid),
      .cand_id_i       (cand_id_o),
      .cand_prio_i     (tree_prio),
      .irq_req_i       (irq_req),
      .tmr_hit_i       (tmr_hit),
      .tmr_data_i      (tmr_data),
      .ctrl_we_o       (ctrl_we),
      .mint_we_o       (mint_we),
      .pset_o          (pset),
      .pclr_o          (pclr),
      .pclr_wr_o       (pclr_wr),
      .wdata_o         (wdata),
      .be_o            (be),
      .bus_err_i       (bus_err_i),
      .bus_err_addr_i  (bus_err_addr_i),
      .berr_pend_o     (berr_pend),
      .berr_wr_o       (berr_wr),
      .tcm_limit_wr_o  (tcm_limit_wr_o),
      .tcm_limit_i     (tcm_limit_i),
      .ecc_rdata_i     (ecc_rdata_i),
      .ecc_stat_wr_o   (ecc_stat_wr),
      .ic_mapped_i     (ic_mapped_i),
      .ic_rdata_i      (ic_rdata_i),
      .trc_rdata_i     (trc_rdata_i),
      .trc_late_i      (trc_late_i),
      .trc_late_rdata_i(trc_late_rdata_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Sources
  // -----------------------------------------------------------------------------------------------
  logic [N-1:0] src_in;
  logic [N-1:0] cls_en;
  logic [N-1:0] claim_hit;
  logic [N-1:0] complete_hit;
  logic [N-1:0] drop;

  for (genvar k = 0; k < N; k++) begin : g_src
    // Input and class of the source
    if (k < NExt) begin : g_ext
      assign src_in[k] = irq_sync[k];
      assign cls_en[k] = meie_i;
    end else if (k == IdBerr) begin : g_berr
      assign src_in[k] = berr_pend;
      assign cls_en[k] = meie_i;
    end else if (k == IdTimer) begin : g_timer
      assign src_in[k] = mtip;
      assign cls_en[k] = mtie_i;
    end else if (k == IdSoft) begin : g_soft
      assign src_in[k] = msip;
      assign cls_en[k] = msie_i;
    end else if (k == IdEccCe) begin : g_ecc_ce
      assign src_in[k] = ecc_ce_i;
      assign cls_en[k] = meie_i;
    end else begin : g_ecc_ue
      assign src_in[k] = ecc_ue_i;
      assign cls_en[k] = meie_i;
    end

    assign claim_hit[k]    = claim_i & (claim_id_i == IRQ_ID_W'(k));
    assign complete_hit[k] = complete_i & (complete_id_i == IRQ_ID_W'(k));

    od_irq_src #(
        .Cfg(Cfg)
    ) u_src (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .src_i     (src_in[k]),
        .cls_en_i  (cls_en[k]),
        .ctrl_we_i (ctrl_we[k]),
        .mint_we_i (mint_we[k]),
        .wdata_i   (wdata),
        .be_i      (be),
        .pset_i    (pset[k]),
        .pclr_i    (pclr[k]),
        .claim_i   (claim_hit[k]),
        .complete_i(complete_hit[k]),
        .ctrl_o    (src_ctrl[k]),
        .mint_o    (src_mint[k]),
        .pending_o (src_pending[k]),
        .ins_o     (src_ins[k]),
        .req_o     (src_req[k]),
        .prio_o    (src_prio[k])
    );
  end

  // Drop: the events that lower a source's request or priority at the end of this cycle
  always_comb begin
    drop          = claim_hit | ctrl_we | mint_we | pclr_wr;
    drop[IdBerr]  = drop[IdBerr] | berr_wr;
    drop[IdTimer] = drop[IdTimer] | timer_wr;
    drop[IdSoft]  = drop[IdSoft] | soft_wr;
    drop[IdEccCe] = drop[IdEccCe] | ecc_stat_wr;
    drop[IdEccUe] = drop[IdEccUe] | ecc_stat_wr;
  end

  // -----------------------------------------------------------------------------------------------
  // Arbitration and request
  // -----------------------------------------------------------------------------------------------
  od_irq_arb_tree #(
      .Cfg(Cfg)
  ) u_tree (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (src_req),
      .prio_i      (src_prio),
      .drop_i      (drop),
      .cand_valid_o(tree_valid),
      .cand_id_o   (tree_id),
      .cand_prio_o (tree_prio)
  );

  // The class enables, the level and the threshold are the trap unit's current registers, so a
  // CSR write acts on the request in the cycle after it commits.
  logic cand_cls_en;

  always_comb begin
    cand_cls_en = meie_i;
    if (32'(tree_id) == IdTimer) begin
      cand_cls_en = mtie_i;
    end else if (32'(tree_id) == IdSoft) begin
      cand_cls_en = msie_i;
    end
  end

  assign irq_req = tree_valid & cand_cls_en & (tree_prio > level_i) & (tree_prio > thresh_i);

  // IDs are zero-extended to the port width
  always_comb begin
    cand_id_o          = '0;
    cand_id_o[IdW-1:0] = tree_id;
  end

  assign cand_valid_o = tree_valid;
  assign cand_prio_o  = tree_prio;
  assign irq_req_o    = irq_req;

  // -----------------------------------------------------------------------------------------------
  // Pending bits for mip and the bus-error status
  // -----------------------------------------------------------------------------------------------
  logic meip_q;
  logic meip_d;

  always_comb begin
    meip_d = 1'b0;
    for (int unsigned k = 0; k <= IdBerr; k++) begin
      meip_d = meip_d | (src_pending[k] & src_ctrl[k].en);
    end
    meip_d = meip_d | (src_pending[IdEccCe] & src_ctrl[IdEccCe].en) |
        (src_pending[IdEccUe] & src_ctrl[IdEccUe].en);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meip_q <= 1'b0;
    end else begin
      meip_q <= meip_d;
    end
  end

  assign msip_o    = msip;
  assign mtip_o    = mtip;
  assign meip_o    = meip_q;
  assign bus_err_o = berr_pend;

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_ctrl_claim_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_i |-> (32'(claim_id_i) < N))
  else $error("od_irq_ctrl: claimed ID out of range");

  a_ctrl_complete_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete_i |-> (32'(complete_id_i) < N))
  else $error("od_irq_ctrl: completed ID out of range");

  a_ctrl_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_i |-> ((src_ins & claim_hit & ~complete_hit) == '0))
  else $error("od_irq_ctrl: claim of a source already in service");

  a_ctrl_complete_ins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_i |-> ((src_ins & complete_hit) != '0))
  else $error("od_irq_ctrl: complete of a source not in service");

  a_ctrl_req_cand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_req_o |-> cand_valid_o)
  else $error("od_irq_ctrl: request without a candidate");

  a_ctrl_cand_not_ins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_o |-> !src_ins[tree_id])
  else $error("od_irq_ctrl: candidate in service");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
