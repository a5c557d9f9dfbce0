// od_dsp_top: Omaha-DSP core complex top level.
// Function: instantiates the pipeline (od_core), the ITCM and the X and Y DTCM (two banks each,
// one od_tcm_arb per TCM), the AXI4 slave (od_axi_slave), the AXI4 master (od_biu, fetches and
// data accesses outside the TCMs), the core-local interrupt controller (od_irq_ctrl: the LSU's
// register port, the trap unit's interrupt signals, the BIU's write errors, the TCM arbiters'
// starvation limit; the ECC registers of od_tcm_ecc through it), the instruction cache
// (od_icache, sharing the BIU's fetch port with uncached fetches through od_icache_port), the
// trace encoder (od_trace), the debug unit (od_dbg: APB slave in the debug clock domain, run
// control, register access through od_core's debug ports, memory access through the debug
// requesters of the three TCM arbiters and the BIU) and the reset synchronizers: the core reset
// in clk_i, the debug reset in dbg_clk_i and, for the core-side half of the debug unit, in clk_i;
// the boot straps boot_addr_i and hart_id_i are sampled into registers during the core reset.
// doc/integration.rst lists ports, clocks, resets and the memory map.
// Latency: instruction fetch from the ITCM one cycle; data loads from a DTCM one cycle (E1 to E2).
// retire_o leaves two cycles after the instructions leave W (od_core registers the records for the
// FPU results of FW, od_retire_port once more).
// Handshakes: AXI4 and APB per their protocols; retire_o is a trace port without back-pressure.
module od_dsp_top
  import od_pkg::*;
#(
    parameter od_cfg_t Cfg        = OD_CFG_NPU_CONTROL,
    parameter type     axim_req_t = od_axi_pkg::mst_req_t,
    parameter type     axim_rsp_t = od_axi_pkg::mst_rsp_t,
    parameter type     axis_req_t = od_axi_pkg::slv_req_t,
    parameter type     axis_rsp_t = od_axi_pkg::slv_rsp_t,
    parameter type     apb_req_t  = od_apb_pkg::apb_req_t,
    parameter type     apb_rsp_t  = od_apb_pkg::apb_rsp_t
) (
    // Core and AXI clock domain
    input logic clk_i,  // core and AXI clock (400 MHz)
    input logic rst_ni,  // asynchronous reset, active low
    // Debug clock domain
    input logic dbg_clk_i,  // debug clock (100 MHz)
    input logic dbg_rst_ni,  // asynchronous reset, active low
    // Test
    input logic test_mode_i,  // scan test: bypass reset synchronizers
    // Boot configuration, sampled when reset is released
    input logic [31:0] boot_addr_i,  // first instruction address
    input logic [31:0] hart_id_i,  // mhartid value
    input logic ecc_init_i,  // initialize every TCM word with valid check bits (doc/tcm.rst, ECC)
    // AXI4 master (instruction and data accesses outside the TCMs)
    output axim_req_t axim_req_o,
    input axim_rsp_t axim_rsp_i,
    // AXI4 slave (system access to the TCMs)
    input axis_req_t axis_req_i,
    output axis_rsp_t axis_rsp_o,
    // APB debug port (debug clock domain)
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    // Interrupt sources (asynchronous, level or edge)
    input logic [Cfg.irq_sources-1:0] irq_i,
    // Status
    output logic sleep_o,  // core waits in WFI
    output logic halted_o,  // core halted by debug
    output logic bus_err_o,  // imprecise bus error pending
    // Retire trace (verification; the trace encoder's input)
    output od_retire_bundle_t retire_o,
    // Instruction trace port (doc/trace.rst, Sinks)
    output od_trace_port_t trace_o,  // trace words; valid does not wait on ready
    input logic trace_ready_i  // the SoC trace funnel takes the word
);

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_cfg_error
    $error("od_dsp_top: illegal configuration (see od_pkg::od_cfg_check)");
  end

  // ---------------------------------------------------------------------------------------------
  // Resets: asynchronous assert, synchronous release per domain
  // ---------------------------------------------------------------------------------------------
  logic rst_core_n;
  logic rst_dbg_n;
  logic rst_dbg_core_n;  // debug reset released in clk_i (core-side half of od_dbg)

  od_rst_sync u_rst_sync_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_core_n)
  );

  od_rst_sync u_rst_sync_dbg (
      .clk_i      (dbg_clk_i),
      .rst_ni     (dbg_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_dbg_n)
  );

  od_rst_sync u_rst_sync_dbg_core (
      .clk_i      (clk_i),
      .rst_ni     (dbg_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_dbg_core_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Boot straps: boot_addr_i and hart_id_i are sampled at core clock edges while the core reset
  // is asserted (boot_live_q low, up to the first edge after the release) and held from then on,
  // so the core reads them from registers: F1's boot select and mhartid start no path at the
  // ports. od_rst_sync releases rst_core_n only after two clk_i edges with rst_ni high, so every
  // reset gives at least two sampling edges. boot_live_q is control state (reset); the two
  // strap registers are datapath with an enable (no reset).
  // ---------------------------------------------------------------------------------------------
  logic  boot_live_q;  // core out of reset for at least one clock edge
  word_t boot_addr_q;  // sampled boot address
  word_t hart_id_q;  // sampled hart ID

  always_ff @(posedge clk_i or negedge rst_core_n) begin : p_boot_live_q
    if (!rst_core_n) begin
      boot_live_q <= 1'b0;
    end else begin
      boot_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : p_boot_straps_q
    if (!boot_live_q) begin
      boot_addr_q <= boot_addr_i;
      hart_id_q   <= hart_id_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Core
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NB = od_tcm_pkg::TCM_NUM_BANKS;

  typedef od_tcm_pkg::od_itcm_req_t itcm_req_t;
  typedef od_tcm_pkg::od_itcm_rsp_t itcm_rsp_t;
  typedef od_tcm_pkg::od_dtcm_req_t dtcm_req_t;
  typedef od_tcm_pkg::od_dtcm_rsp_t dtcm_rsp_t;
  // Core port of a DTCM: one read per bank
  typedef od_tcm_pkg::od_dtcm_core_req_t dtcm_core_req_t;
  typedef od_tcm_pkg::od_dtcm_core_rsp_t dtcm_core_rsp_t;

  od_itcm_fetch_req_t            fetch_req;
  od_itcm_fetch_rsp_t            fetch_rsp;
  od_line_req_t                  line_req;  // fetch's uncached line reads
  logic                          line_req_ready;
  od_line_rsp_t                  line_rsp;
  od_line_req_t                  biu_line_req;  // the BIU's fetch port (od_icache_port)
  logic                          biu_line_ready;
  od_line_rsp_t                  biu_line_rsp;

  // Instruction cache (doc/icache.rst, Integration in od_dsp_top)
  logic                          ic_en;
  od_icache_pkg::od_ic_nc_t      ic_nc;
  od_ic_req_t                    ic_req;
  logic                          ic_req_ready;
  od_ic_rsp_t                    ic_rsp;
  logic                          ic_kill;
  od_line_req_t                  ic_fill_req;
  logic                          ic_fill_ready;
  od_line_rsp_t                  ic_fill_rsp;
  od_csr_rd_req_t                ic_csr_rd_req;
  od_csr_rd_rsp_t                ic_csr_rd_rsp;
  od_csr_wr_t                    ic_csr_wr;
  logic                          ic_fencei;
  od_icache_pkg::od_ic_evt_t     ic_evt;
  logic                          ic_perr;
  logic                          ic_reg_mapped;
  word_t                         ic_reg_rdata;
  od_icache_pkg::od_ic_dbg_req_t ic_dbg_rd_req;
  od_icache_pkg::od_ic_dbg_rsp_t ic_dbg_rd_rsp;
  od_dbg_pkg::od_dbg_ic_req_t    dbg_ic_req;  // the debug window's side (IC_SEL fields)
  od_dbg_pkg::od_dbg_ic_rsp_t    dbg_ic_rsp;
  logic                          ic_dbg_wr;
  od_icache_pkg::cl_addr_t       ic_dbg_wr_cl;

  dtcm_core_req_t                x_core_req;
  logic                          x_core_gnt;
  dtcm_core_rsp_t                x_core_rsp;
  dtcm_req_t                     x_drain_req;
  logic                          x_drain_gnt;
  dtcm_core_req_t                y_core_req;
  logic                          y_core_gnt;
  dtcm_core_rsp_t                y_core_rsp;
  dtcm_req_t                     y_drain_req;
  logic                          y_drain_gnt;
  itcm_req_t                     i_core_req;
  logic                          i_core_gnt;
  itcm_rsp_t                     i_core_rsp;
  itcm_req_t                     i_drain_req;
  logic                          i_drain_gnt;
  logic                          sb_full;
  logic                          tcm_force;
  logic                          x_force;  // forced slot (X DTCM arbiter; all three are equal)
  logic                          core_sleep;
  od_retire_bundle_t             core_retire;
  logic                          evt_conflict;
  logic                          evt_stolen;
  logic                          itcm_conflict;
  logic                          xdtcm_conflict;
  logic                          ydtcm_conflict;

  od_biu_pkg::od_biu_ld_req_t    biu_ld_req;
  logic                          biu_ld_gnt;
  od_biu_pkg::od_biu_ld_rsp_t    biu_ld_rsp;
  logic                          biu_ld_overlap;
  od_biu_pkg::od_biu_st_req_t    biu_st_req;
  logic                          biu_st_gnt;
  logic                          biu_wr_idle;

  od_irq_pkg::od_reg_req_t       periph_req;
  od_irq_pkg::od_reg_rsp_t       periph_rsp;
  logic                          irq_req;
  logic                          irq_cand_valid;
  od_irq_pkg::irq_id_t           irq_cand_id;
  od_irq_pkg::irq_prio_t         irq_cand_prio;
  logic                          irq_claim;
  od_irq_pkg::irq_id_t           irq_claim_id;
  logic                          irq_complete;
  od_irq_pkg::irq_id_t           irq_complete_id;
  od_irq_pkg::irq_prio_t         irq_level;
  od_irq_pkg::irq_prio_t         irq_thresh;
  logic                          irq_msie;
  logic                          irq_mtie;
  logic                          irq_meie;
  logic                          irq_msip;
  logic                          irq_mtip;
  logic                          irq_meip;

  // Debug unit <-> core
  localparam int unsigned NumWp = (Cfg.num_watchpoints > 0) ? Cfg.num_watchpoints : 1;
  localparam int unsigned LbSets = Cfg.lb_lines / Cfg.lb_ways;
  localparam int unsigned LbIdxPW = ($clog2(LbSets) > 0) ? $clog2(LbSets) : 1;
  localparam int unsigned LbWayPW = ($clog2(Cfg.lb_ways) > 0) ? $clog2(Cfg.lb_ways) : 1;

  logic                                        dbg_halt_req;
  logic                       [           1:0] core_issue_block;  // debug block or trace hold
  logic                                        dbg_live;  // the debug reset, synchronized (u_dbg)
  logic                                        trc_hold;
  logic                       [           1:0] trc_priv;
  word_t                      [NUM_HWLOOP-1:0] trc_lp_start;
  word_t                      [NUM_HWLOOP-1:0] trc_lp_end;
  word_t                      [NUM_HWLOOP-1:0] trc_lp_count;
  od_retire_bundle_t                           retire;
  logic                                        halted;
  logic                                        dbg_irq_mask;
  logic                                        dbg_ebreak_halt;
  logic                                        dbg_halted;
  logic                                        dbg_issue;
  logic                                        dbg_pipe_empty;
  logic                       [           1:0] dbg_d_valid;
  word_t                      [           1:0] dbg_d_pc;
  logic                       [           1:0] dbg_issue_block;
  od_dbg_pkg::od_dbg_acc_t                     dbg_e2_acc;
  logic                       [     NumWp-1:0] dbg_wp_hit;
  logic                       [     NumWp-1:0] dbg_wp_commit;
  logic                                        dbg_ebreak;
  od_dbg_pkg::od_dbg_rf_req_t                  dbg_gpr_req;
  od_dbg_pkg::od_dbg_rf_rsp_t                  dbg_gpr_rsp;
  od_dbg_pkg::od_dbg_rf_req_t                  dbg_fpr_req;
  od_dbg_pkg::od_dbg_rf_rsp_t                  dbg_fpr_rsp;
  od_csr_rd_req_t                              dbg_csr_rd_req;
  logic                                        dbg_csr_rd_we;
  word_t                                       dbg_csr_rdata;
  logic                                        dbg_csr_illegal;
  od_csr_wr_t                                  dbg_csr_wr;
  word_t                                       dbg_dpc;
  od_dbg_pkg::od_dbg_pc_wr_t                   dbg_dpc_wr;
  logic                                        dbg_lb_inval;
  logic                                        lb_inval_ext;  // ITCM write: debug or AXI slave
  logic                                        dbg_lb_req;
  logic                       [   LbIdxPW-1:0] dbg_lb_set;
  logic                       [   LbWayPW-1:0] dbg_lb_way;
  logic                                        dbg_lb_valid;
  line_addr_t                                  dbg_lb_line;
  logic                                        dbg_lb_v;
  logic                                        dbg_lb_e;
  logic                                        dbg_lb_l;
  logic                       [          63:0] dbg_lb_data;

  od_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_core_n),
      .test_mode_i        (test_mode_i),
      .boot_addr_i        (boot_addr_q),
      .hart_id_i          (hart_id_q),
      .itcm_fetch_req_o   (fetch_req),
      .itcm_fetch_rsp_i   (fetch_rsp),
      .line_req_o         (line_req),
      .line_req_ready_i   (line_req_ready),
      .line_rsp_i         (line_rsp),
      .ic_en_i            (ic_en),
      .ic_nc_i            (ic_nc),
      .ic_req_o           (ic_req),
      .ic_req_ready_i     (ic_req_ready),
      .ic_rsp_i           (ic_rsp),
      .ic_kill_o          (ic_kill),
      .ic_csr_rd_o        (ic_csr_rd_req),
      .ic_csr_rd_i        (ic_csr_rd_rsp),
      .ic_csr_wr_o        (ic_csr_wr),
      .ic_fencei_o        (ic_fencei),
      .ic_evt_i           (ic_evt),
      .xdtcm_core_req_o   (x_core_req),
      .xdtcm_core_gnt_i   (x_core_gnt),
      .xdtcm_core_rsp_i   (x_core_rsp),
      .xdtcm_drain_req_o  (x_drain_req),
      .xdtcm_drain_gnt_i  (x_drain_gnt),
      .ydtcm_core_req_o   (y_core_req),
      .ydtcm_core_gnt_i   (y_core_gnt),
      .ydtcm_core_rsp_i   (y_core_rsp),
      .ydtcm_drain_req_o  (y_drain_req),
      .ydtcm_drain_gnt_i  (y_drain_gnt),
      .itcm_core_req_o    (i_core_req),
      .itcm_core_gnt_i    (i_core_gnt),
      .itcm_core_rsp_i    (i_core_rsp),
      .itcm_drain_req_o   (i_drain_req),
      .itcm_drain_gnt_i   (i_drain_gnt),
      .sb_full_o          (sb_full),
      .tcm_force_i        (tcm_force),
      .evt_bank_conflict_i(evt_conflict),
      .evt_stolen_slot_i  (evt_stolen),
      .biu_ld_req_o       (biu_ld_req),
      .biu_ld_gnt_i       (biu_ld_gnt),
      .biu_ld_rsp_i       (biu_ld_rsp),
      .biu_ld_overlap_i   (biu_ld_overlap),
      .biu_st_req_o       (biu_st_req),
      .biu_st_gnt_i       (biu_st_gnt),
      .biu_wr_idle_i      (biu_wr_idle),
      .periph_req_o       (periph_req),
      .periph_rsp_i       (periph_rsp),
      .irq_req_i          (irq_req),
      .irq_cand_valid_i   (irq_cand_valid),
      .irq_cand_id_i      (irq_cand_id),
      .irq_cand_prio_i    (irq_cand_prio),
      .irq_msip_i         (irq_msip),
      .irq_mtip_i         (irq_mtip),
      .irq_meip_i         (irq_meip),
      .irq_claim_o        (irq_claim),
      .irq_claim_id_o     (irq_claim_id),
      .irq_complete_o     (irq_complete),
      .irq_complete_id_o  (irq_complete_id),
      .irq_level_o        (irq_level),
      .irq_thresh_o       (irq_thresh),
      .irq_msie_o         (irq_msie),
      .irq_mtie_o         (irq_mtie),
      .irq_meie_o         (irq_meie),
      .dbg_halt_req_i     (dbg_halt_req),
      .dbg_irq_mask_i     (dbg_irq_mask),
      .dbg_ebreak_halt_i  (dbg_ebreak_halt),
      .dbg_halted_o       (dbg_halted),
      .dbg_issue_o        (dbg_issue),
      .dbg_pipe_empty_o   (dbg_pipe_empty),
      .dbg_d_valid_o      (dbg_d_valid),
      .dbg_d_pc_o         (dbg_d_pc),
      .dbg_issue_block_i  (core_issue_block),
      .dbg_e2_acc_o       (dbg_e2_acc),
      .dbg_wp_hit_i       (dbg_wp_hit),
      .dbg_wp_commit_o    (dbg_wp_commit),
      .dbg_ebreak_o       (dbg_ebreak),
      .dbg_gpr_req_i      (dbg_gpr_req),
      .dbg_gpr_rsp_o      (dbg_gpr_rsp),
      .dbg_fpr_req_i      (dbg_fpr_req),
      .dbg_fpr_rsp_o      (dbg_fpr_rsp),
      .dbg_csr_rd_req_i   (dbg_csr_rd_req),
      .dbg_csr_rd_we_i    (dbg_csr_rd_we),
      .dbg_csr_rdata_o    (dbg_csr_rdata),
      .dbg_csr_illegal_o  (dbg_csr_illegal),
      .dbg_csr_wr_i       (dbg_csr_wr),
      .dbg_dpc_o          (dbg_dpc),
      .dbg_dpc_wr_i       (dbg_dpc_wr),
      .dbg_lb_inval_i     (lb_inval_ext),
      .dbg_lb_req_i       (dbg_lb_req),
      .dbg_lb_set_i       (dbg_lb_set),
      .dbg_lb_way_i       (dbg_lb_way),
      .dbg_lb_valid_o     (dbg_lb_valid),
      .dbg_lb_line_o      (dbg_lb_line),
      .dbg_lb_v_o         (dbg_lb_v),
      .dbg_lb_e_o         (dbg_lb_e),
      .dbg_lb_l_o         (dbg_lb_l),
      .dbg_lb_data_o      (dbg_lb_data),
      .sleep_o            (core_sleep),
      .retire_o           (core_retire),
      .trc_priv_o         (trc_priv),
      .trc_lp_start_o     (trc_lp_start),
      .trc_lp_end_o       (trc_lp_end),
      .trc_lp_count_o     (trc_lp_count)
  );

  // ---------------------------------------------------------------------------------------------
  // BIU: AXI4 master for fetch, loads and stores outside the TCMs and the core-local region
  // ---------------------------------------------------------------------------------------------
  logic                               biu_wr_err;
  logic                        [31:0] biu_wr_err_addr;
  od_dbg_pkg::od_dbg_biu_req_t        dbg_biu_req;
  logic                               dbg_biu_gnt;
  od_dbg_pkg::od_dbg_biu_rsp_t        dbg_biu_rsp;

  od_biu #(
      .Cfg      (Cfg),
      .axi_req_t(axim_req_t),
      .axi_rsp_t(axim_rsp_t)
  ) u_biu (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .line_req_i      (biu_line_req),
      .line_req_ready_o(biu_line_ready),
      .line_rsp_o      (biu_line_rsp),
      .ld_req_i        (biu_ld_req),
      .ld_gnt_o        (biu_ld_gnt),
      .ld_rsp_o        (biu_ld_rsp),
      .ld_overlap_o    (biu_ld_overlap),
      .st_req_i        (biu_st_req),
      .st_gnt_o        (biu_st_gnt),
      .wr_idle_o       (biu_wr_idle),
      .wr_err_o        (biu_wr_err),
      .wr_err_addr_o   (biu_wr_err_addr),
      .dbg_req_i       (dbg_biu_req),
      .dbg_gnt_o       (dbg_biu_gnt),
      .dbg_rsp_o       (dbg_biu_rsp),
      .axi_req_o       (axim_req_o),
      .axi_rsp_i       (axim_rsp_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Instruction cache between fetch's cached line requests and the BIU's fetch port; fetch's
  // uncached reads (cache disabled, non-cacheable window) pass od_icache_port to the BIU with the
  // first release's timing (doc/icache.rst, Integration in od_dsp_top)
  // ---------------------------------------------------------------------------------------------
  // A debug write through the BIU invalidates the cache line of its address: the grant goes to
  // the cache, which registers it as the invalidation command of the next cycle
  assign ic_dbg_wr    = dbg_biu_req.valid & dbg_biu_req.we & dbg_biu_gnt;
  assign ic_dbg_wr_cl = dbg_biu_req.addr[31:5];

  // Debug inspection window (doc/debug.rst, 0x3400 to 0x3414): IC_SEL fields to the cache's read
  // request, its answer to the IC_TAG, IC_DLO, IC_DHI and IC_DPAR words
  always_comb begin : p_ic_dbg
    ic_dbg_rd_req = '0;
    ic_dbg_rd_req.valid = dbg_ic_req.valid;
    ic_dbg_rd_req.way = dbg_ic_req.sel[0];
    ic_dbg_rd_req.line = dbg_ic_req.sel[2:1];
    ic_dbg_rd_req.set = dbg_ic_req.sel[15:4];
    dbg_ic_rsp = '0;
    dbg_ic_rsp.valid = ic_dbg_rd_rsp.valid;
    dbg_ic_rsp.tag = {
      ic_dbg_rd_rsp.line,
      ic_dbg_rd_rsp.tag_par,
      ic_dbg_rd_rsp.tag_perr,
      ic_dbg_rd_rsp.locked,
      ic_dbg_rd_rsp.lru,
      ic_dbg_rd_rsp.v
    };
    dbg_ic_rsp.data = ic_dbg_rd_rsp.data;
    dbg_ic_rsp.dpar = {ic_dbg_rd_rsp.dperr, ic_dbg_rd_rsp.dpar};
  end

  od_icache #(
      .Cfg(Cfg)
  ) u_icache (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .req_i       (ic_req),
      .req_ready_o (ic_req_ready),
      .kill_i      (ic_kill),
      .rsp_o       (ic_rsp),
      .fill_req_o  (ic_fill_req),
      .fill_ready_i(ic_fill_ready),
      .fill_rsp_i  (ic_fill_rsp),
      .fencei_i    (ic_fencei),
      .csr_rd_i    (ic_csr_rd_req),
      .csr_rd_o    (ic_csr_rd_rsp),
      .csr_wr_i    (ic_csr_wr),
      .reg_req_i   (periph_req),
      .reg_mapped_o(ic_reg_mapped),
      .reg_rdata_o (ic_reg_rdata),
      .dbg_rd_i    (ic_dbg_rd_req),
      .dbg_rd_o    (ic_dbg_rd_rsp),
      .dbg_wr_i    (ic_dbg_wr),
      .dbg_wr_cl_i (ic_dbg_wr_cl),
      .perr_o      (ic_perr),
      .evt_o       (ic_evt),
      .route_en_o  (ic_en),
      .route_nc_o  (ic_nc)
  );

  od_icache_port #(
      .Cfg(Cfg)
  ) u_icache_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .unc_req_i   (line_req),
      .unc_ready_o (line_req_ready),
      .unc_rsp_o   (line_rsp),
      .fill_req_i  (ic_fill_req),
      .fill_ready_o(ic_fill_ready),
      .fill_rsp_o  (ic_fill_rsp),
      .biu_req_o   (biu_line_req),
      .biu_ready_i (biu_line_ready),
      .biu_rsp_i   (biu_line_rsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Core-local interrupt controller: register port of the LSU (core-local region), interrupt
  // signals of the trap unit, write errors of the BIU, starvation limit of the TCM arbiters
  // ---------------------------------------------------------------------------------------------
  od_tcm_pkg::od_tcm_limit_wr_t limit_wr;
  od_tcm_pkg::starve_cnt_t      itcm_limit;

  // TCM ECC: registers (od_tcm_ecc) and the side band of the banks, index t: 0 ITCM, 1 X, 2 Y
  localparam int unsigned NT = od_irq_pkg::ECC_NUM_TCM;

  word_t                                    ecc_rdata;
  logic                                     ecc_ce;
  logic                                     ecc_ue;
  logic                    [NT-1:0]         ecc_chk_en;
  od_tcm_pkg::od_tcm_inj_t [NT-1:0][NB-1:0] ecc_inj;
  logic                    [NT-1:0][NB-1:0] ecc_inj_used;
  // ecc_init_i is a boot strap, stable around the reset release: a register takes it in every
  // cycle, reset or not (it has no reset, so that the cycle after the release sees the value the
  // port had before it), and the engines' boot request starts from that register instead of the
  // port (doc/tcm.rst, ECC)
  logic                                     ecc_init_q;

  always_ff @(posedge clk_i) begin : p_ecc_init
    ecc_init_q <= ecc_init_i;
  end

  logic                        [NT-1:0]         ecc_init_start;
  logic                        [NT-1:0][NB-1:0] ecc_bank_busy;
  logic                        [NT-1:0]         ecc_init_busy;
  od_tcm_pkg::od_tcm_ecc_evt_t [NT-1:0][NB-1:0] ecc_evt;
  od_tcm_pkg::od_tcm_src_e     [NT-1:0][NB-1:0] bank_src;

  // A TCM's two engines run in lockstep; the arbiter takes their OR
  for (genvar t = 0; t < NT; t++) begin : g_ecc_busy
    assign ecc_init_busy[t] = |ecc_bank_busy[t];
  end

  od_tcm_ecc #(
      .Cfg(Cfg)
  ) u_ecc (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .reg_req_i   (periph_req),
      .rdata_o     (ecc_rdata),
      .ce_pend_o   (ecc_ce),
      .ue_pend_o   (ecc_ue),
      .chk_en_o    (ecc_chk_en),
      .inj_o       (ecc_inj),
      .inj_used_i  (ecc_inj_used),
      .init_start_o(ecc_init_start),
      .init_busy_i (ecc_init_busy),
      .evt_i       (ecc_evt),
      .ic_perr_i   (ic_perr)
  );

  word_t trc_rdata;
  logic  trc_late;
  word_t trc_late_rdata;

  od_irq_ctrl #(
      .Cfg(Cfg)
  ) u_irq (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .irq_i           (irq_i),
      .bus_err_i       (biu_wr_err),
      .bus_err_addr_i  (biu_wr_err_addr),
      .bus_err_o       (bus_err_o),
      .reg_req_i       (periph_req),
      .reg_rsp_o       (periph_rsp),
      .level_i         (irq_level),
      .thresh_i        (irq_thresh),
      .msie_i          (irq_msie),
      .mtie_i          (irq_mtie),
      .meie_i          (irq_meie),
      .cand_valid_o    (irq_cand_valid),
      .cand_id_o       (irq_cand_id),
      .cand_prio_o     (irq_cand_prio),
      .irq_req_o       (irq_req),
      .claim_i         (irq_claim),
      .claim_id_i      (irq_claim_id),
      .complete_i      (irq_complete),
      .complete_id_i   (irq_complete_id),
      .msip_o          (irq_msip),
      .mtip_o          (irq_mtip),
      .meip_o          (irq_meip),
      .tcm_limit_wr_o  (limit_wr),
      .tcm_limit_i     (itcm_limit),
      .ecc_rdata_i     (ecc_rdata),
      .ecc_ce_i        (ecc_ce),
      .ecc_ue_i        (ecc_ue),
      .ic_mapped_i     (ic_reg_mapped),
      .ic_rdata_i      (ic_reg_rdata),
      .trc_rdata_i     (trc_rdata),
      .trc_late_i      (trc_late),
      .trc_late_rdata_i(trc_late_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // TCM arbiters and banks
  // ---------------------------------------------------------------------------------------------
  logic itcm_starve;
  logic xdtcm_starve;
  logic ydtcm_starve;
  logic tcm_force_any;

  assign tcm_force_any = itcm_starve | xdtcm_starve | ydtcm_starve;
  assign evt_conflict  = itcm_conflict | xdtcm_conflict | ydtcm_conflict;

  itcm_req_t [NB-1:0] itcm_bank_req;
  logic      [NB-1:0] itcm_bank_busy;
  logic      [NB-1:0] itcm_scrub_hold;
  logic      [NB-1:0] itcm_bank_lb_hit;  // fetch hit the loop buffer: the bank reads no RAM
  itcm_rsp_t [NB-1:0] itcm_bank_rsp;
  dtcm_req_t [NB-1:0] xdtcm_bank_req;
  logic      [NB-1:0] xdtcm_bank_busy;
  logic      [NB-1:0] xdtcm_scrub_hold;
  dtcm_rsp_t [NB-1:0] xdtcm_bank_rsp;
  dtcm_req_t [NB-1:0] ydtcm_bank_req;
  logic      [NB-1:0] ydtcm_bank_busy;
  logic      [NB-1:0] ydtcm_scrub_hold;
  dtcm_rsp_t [NB-1:0] ydtcm_bank_rsp;

  // AXI-slave requester ports, one per bank of each TCM
  itcm_req_t [NB-1:0] itcm_slv_req;
  logic      [NB-1:0] itcm_slv_gnt;
  itcm_rsp_t [NB-1:0] itcm_slv_rsp;
  dtcm_req_t [NB-1:0] xdtcm_slv_req;
  logic      [NB-1:0] xdtcm_slv_gnt;
  dtcm_rsp_t [NB-1:0] xdtcm_slv_rsp;
  dtcm_req_t [NB-1:0] ydtcm_slv_req;
  logic      [NB-1:0] ydtcm_slv_gnt;
  dtcm_rsp_t [NB-1:0] ydtcm_slv_rsp;

  // Debug requester ports (od_dbg), one per TCM
  itcm_req_t          itcm_dbg_req;
  logic               itcm_dbg_gnt;
  itcm_rsp_t          itcm_dbg_rsp;
  dtcm_req_t          xdtcm_dbg_req;
  logic               xdtcm_dbg_gnt;
  dtcm_rsp_t          xdtcm_dbg_rsp;
  dtcm_req_t          ydtcm_dbg_req;
  logic               ydtcm_dbg_gnt;
  dtcm_rsp_t          ydtcm_dbg_rsp;

  // ---------------------------------------------------------------------------------------------
  // AXI4 slave: system access to the three TCMs through the arbiters' slave ports
  // ---------------------------------------------------------------------------------------------
  od_axi_slave #(
      .Cfg       (Cfg),
      .axi_req_t (axis_req_t),
      .axi_rsp_t (axis_rsp_t),
      .itcm_req_t(itcm_req_t),
      .itcm_rsp_t(itcm_rsp_t),
      .dtcm_req_t(dtcm_req_t),
      .dtcm_rsp_t(dtcm_rsp_t)
  ) u_axi_slave (
      .clk_i      (clk_i),
      .rst_ni     (rst_core_n),
      .axi_req_i  (axis_req_i),
      .axi_rsp_o  (axis_rsp_o),
      .itcm_req_o (itcm_slv_req),
      .itcm_gnt_i (itcm_slv_gnt),
      .itcm_rsp_i (itcm_slv_rsp),
      .xdtcm_req_o(xdtcm_slv_req),
      .xdtcm_gnt_i(xdtcm_slv_gnt),
      .xdtcm_rsp_i(xdtcm_slv_rsp),
      .ydtcm_req_o(ydtcm_slv_req),
      .ydtcm_gnt_i(ydtcm_slv_gnt),
      .ydtcm_rsp_i(ydtcm_slv_rsp)
  );

  // An AXI-slave write into the ITCM invalidates the loop buffer one cycle after its grant, as a
  // debug ITCM write does: the loop buffer may hold the old line (doc/loop_buffer.rst).
  logic [NB-1:0] itcm_slv_wr_gnt;
  logic          itcm_slv_wr_q;

  for (genvar b = 0; b < NB; b++) begin : g_itcm_slv_wr
    assign itcm_slv_wr_gnt[b] = itcm_slv_req[b].valid & itcm_slv_req[b].we & itcm_slv_gnt[b];
  end

  always_ff @(posedge clk_i or negedge rst_core_n) begin : p_itcm_slv_wr
    if (!rst_core_n) begin
      itcm_slv_wr_q <= 1'b0;
    end else begin
      itcm_slv_wr_q <= |itcm_slv_wr_gnt;
    end
  end

  assign lb_inval_ext = dbg_lb_inval | itcm_slv_wr_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // Outputs left open: the X and Y DTCM copies of the limit and the ITCM and Y DTCM copies of
  // the forced-slot state and stolen-slot event (all three arbiters take the same limit write and
  // the same force_i, so the copies are equal to the ones used).
  od_tcm_arb #(
      .Cfg  (Cfg),
      .Tcm  (od_tcm_pkg::TCM_ITCM),
      .req_t(itcm_req_t),
      .rsp_t(itcm_rsp_t)
  ) u_itcm_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_core_n),
      .core_req_i    (i_core_req),
      .core_gnt_o    (i_core_gnt),
      .core_rsp_o    (i_core_rsp),
      .fetch_req_i   (fetch_req),
      .fetch_rsp_o   (fetch_rsp),
      .drain_req_i   (i_drain_req),
      .drain_first_i (sb_full),
      .drain_gnt_o   (i_drain_gnt),
      .slv_req_i     (itcm_slv_req),
      .slv_gnt_o     (itcm_slv_gnt),
      .slv_rsp_o     (itcm_slv_rsp),
      .dbg_req_i     (itcm_dbg_req),
      .dbg_gnt_o     (itcm_dbg_gnt),
      .dbg_rsp_o     (itcm_dbg_rsp),
      .bank_req_o    (itcm_bank_req),
      .bank_src_o    (bank_src[0]),
      .bank_lb_hit_o (itcm_bank_lb_hit),
      .bank_busy_i   (itcm_bank_busy),
      .scrub_hold_o  (itcm_scrub_hold),
      .bank_rsp_i    (itcm_bank_rsp),
      .hold_i        (ecc_init_busy[0]),
      .starve_o      (itcm_starve),
      .force_i       (tcm_force_any),
      .force_o       (),
      .limit_wr_i    (limit_wr),
      .limit_o       (itcm_limit),
      .evt_conflict_o(itcm_conflict),
      .evt_stolen_o  ()
  );

  od_tcm_arb #(
      .Cfg       (Cfg),
      .Tcm       (od_tcm_pkg::TCM_XDTCM),
      .req_t     (dtcm_req_t),
      .rsp_t     (dtcm_rsp_t),
      .core_req_t(dtcm_core_req_t),
      .core_rsp_t(dtcm_core_rsp_t)
  ) u_xdtcm_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_core_n),
      .core_req_i    (x_core_req),
      .core_gnt_o    (x_core_gnt),
      .core_rsp_o    (x_core_rsp),
      .fetch_req_i   ('0),
      .fetch_rsp_o   (),
      .drain_req_i   (x_drain_req),
      .drain_first_i (sb_full),
      .drain_gnt_o   (x_drain_gnt),
      .slv_req_i     (xdtcm_slv_req),
      .slv_gnt_o     (xdtcm_slv_gnt),
      .slv_rsp_o     (xdtcm_slv_rsp),
      .dbg_req_i     (xdtcm_dbg_req),
      .dbg_gnt_o     (xdtcm_dbg_gnt),
      .dbg_rsp_o     (xdtcm_dbg_rsp),
      .bank_req_o    (xdtcm_bank_req),
      .bank_src_o    (bank_src[1]),
      .bank_lb_hit_o (),
      .bank_busy_i   (xdtcm_bank_busy),
      .scrub_hold_o  (xdtcm_scrub_hold),
      .bank_rsp_i    (xdtcm_bank_rsp),
      .hold_i        (ecc_init_busy[1]),
      .starve_o      (xdtcm_starve),
      .force_i       (tcm_force_any),
      .force_o       (x_force),
      .limit_wr_i    (limit_wr),
      .limit_o       (),
      .evt_conflict_o(xdtcm_conflict),
      .evt_stolen_o  (evt_stolen)
  );

  od_tcm_arb #(
      .Cfg       (Cfg),
      .Tcm       (od_tcm_pkg::TCM_YDTCM),
      .req_t     (dtcm_req_t),
      .rsp_t     (dtcm_rsp_t),
      .core_req_t(dtcm_core_req_t),
      .core_rsp_t(dtcm_core_rsp_t)
  ) u_ydtcm_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_core_n),
      .core_req_i    (y_core_req),
      .core_gnt_o    (y_core_gnt),
      .core_rsp_o    (y_core_rsp),
      .fetch_req_i   ('0),
      .fetch_rsp_o   (),
      .drain_req_i   (y_drain_req),
      .drain_first_i (sb_full),
      .drain_gnt_o   (y_drain_gnt),
      .slv_req_i     (ydtcm_slv_req),
      .slv_gnt_o     (ydtcm_slv_gnt),
      .slv_rsp_o     (ydtcm_slv_rsp),
      .dbg_req_i     (ydtcm_dbg_req),
      .dbg_gnt_o     (ydtcm_dbg_gnt),
      .dbg_rsp_o     (ydtcm_dbg_rsp),
      .bank_req_o    (ydtcm_bank_req),
      .bank_src_o    (bank_src[2]),
      .bank_lb_hit_o (),
      .bank_busy_i   (ydtcm_bank_busy),
      .scrub_hold_o  (ydtcm_scrub_hold),
      .bank_rsp_i    (ydtcm_bank_rsp),
      .hold_i        (ecc_init_busy[2]),
      .starve_o      (ydtcm_starve),
      .force_i       (tcm_force_any),
      .force_o       (),
      .limit_wr_i    (limit_wr),
      .limit_o       (),
      .evt_conflict_o(ydtcm_conflict),
      .evt_stolen_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar b = 0; b < NB; b++) begin : g_itcm
    od_tcm_bank #(
        .Cfg  (Cfg),
        .Tcm  (od_tcm_pkg::TCM_ITCM),
        .req_t(itcm_req_t),
        .rsp_t(itcm_rsp_t)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_core_n),
        .req_i       (itcm_bank_req[b]),
        .src_i       (bank_src[0][b]),
        .lb_hit_i    (itcm_bank_lb_hit[b]),
        .busy_o      (itcm_bank_busy[b]),
        .scrub_hold_i(itcm_scrub_hold[b]),
        .rsp_o       (itcm_bank_rsp[b]),
        .chk_en_i    (ecc_chk_en[0]),
        .inj_i       (ecc_inj[0][b]),
        .inj_used_o  (ecc_inj_used[0][b]),
        .init_start_i(ecc_init_start[0]),
        .boot_init_i (ecc_init_q),
        .init_busy_o (ecc_bank_busy[0][b]),
        .evt_o       (ecc_evt[0][b])
    );
  end

  for (genvar b = 0; b < NB; b++) begin : g_xdtcm
    od_tcm_bank #(
        .Cfg  (Cfg),
        .Tcm  (od_tcm_pkg::TCM_XDTCM),
        .req_t(dtcm_req_t),
        .rsp_t(dtcm_rsp_t)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_core_n),
        .req_i       (xdtcm_bank_req[b]),
        .src_i       (bank_src[1][b]),
        .lb_hit_i    (1'b0),
        .busy_o      (xdtcm_bank_busy[b]),
        .scrub_hold_i(xdtcm_scrub_hold[b]),
        .rsp_o       (xdtcm_bank_rsp[b]),
        .chk_en_i    (ecc_chk_en[1]),
        .inj_i       (ecc_inj[1][b]),
        .inj_used_o  (ecc_inj_used[1][b]),
        .init_start_i(ecc_init_start[1]),
        .boot_init_i (ecc_init_q),
        .init_busy_o (ecc_bank_busy[1][b]),
        .evt_o       (ecc_evt[1][b])
    );
  end

  for (genvar b = 0; b < NB; b++) begin : g_ydtcm
    od_tcm_bank #(
        .Cfg  (Cfg),
        .Tcm  (od_tcm_pkg::TCM_YDTCM),
        .req_t(dtcm_req_t),
        .rsp_t(dtcm_rsp_t)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_core_n),
        .req_i       (ydtcm_bank_req[b]),
        .src_i       (bank_src[2][b]),
        .lb_hit_i    (1'b0),
        .busy_o      (ydtcm_bank_busy[b]),
        .scrub_hold_i(ydtcm_scrub_hold[b]),
        .rsp_o       (ydtcm_bank_rsp[b]),
        .chk_en_i    (ecc_chk_en[2]),
        .inj_i       (ecc_inj[2][b]),
        .inj_used_o  (ecc_inj_used[2][b]),
        .init_start_i(ecc_init_start[2]),
        .boot_init_i (ecc_init_q),
        .init_busy_o (ecc_bank_busy[2][b]),
        .evt_o       (ecc_evt[2][b])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Retire trace port and halted status, registered (od_retire_port)
  // ---------------------------------------------------------------------------------------------
  od_retire_port u_retire_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .core_retire_i(core_retire),
      .halted_i     (dbg_halted),
      .retire_o     (retire),
      .halted_o     (halted)
  );

  assign retire_o = retire;
  assign halted_o = halted;

  // ---------------------------------------------------------------------------------------------
  // Instruction trace encoder: the registered retire port, the core-local registers (answered
  // through u_irq), the APB window 0x3800 to 0x3FFF (PSEL split by PADDR), the stall-mode hold
  // of issue (ORed into the debug unit's issue block: both only delay issue) and trace_o
  // ---------------------------------------------------------------------------------------------
  apb_req_t apb_dbg_req;
  apb_rsp_t apb_dbg_rsp;
  apb_req_t apb_trc_req;
  apb_rsp_t apb_trc_rsp;
  logic     apb_trc_sel;

  assign apb_trc_sel = apb_req_i.paddr[15:11] == 5'b00111;

  always_comb begin : p_apb_split
    apb_dbg_req      = apb_req_i;
    apb_trc_req      = apb_req_i;
    apb_dbg_req.psel = apb_req_i.psel && !apb_trc_sel;
    apb_trc_req.psel = apb_req_i.psel && apb_trc_sel;
    apb_rsp_o        = apb_trc_sel ? apb_trc_rsp : apb_dbg_rsp;
  end

  od_trace #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_trace (
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .retire_i       (retire),
      .halted_i       (halted),
      .priv_i         (trc_priv),
      .lp_start_i     (trc_lp_start),
      .lp_end_i       (trc_lp_end),
      .lp_count_i     (trc_lp_count),
      .reg_req_i      (periph_req),
      .reg_rdata_o    (trc_rdata),
      .late_o         (trc_late),
      .late_rdata_o   (trc_late_rdata),
      .hold_o         (trc_hold),
      .trace_o        (trace_o),
      .trace_ready_i  (trace_ready_i),
      .dbg_clk_i      (dbg_clk_i),
      .dbg_rst_ni     (rst_dbg_n),
      .dbg_core_rst_ni(rst_dbg_core_n),
      .test_mode_i    (test_mode_i),
      .dbg_live_i     (dbg_live),
      .apb_req_i      (apb_trc_req),
      .apb_rsp_o      (apb_trc_rsp)
  );

  assign core_issue_block = dbg_issue_block | {2{trc_hold}};

  // ---------------------------------------------------------------------------------------------
  // Debug unit: APB slave (debug clock), run control and access ports (core clock). step_o is
  // not used by the core: od_dbg's issue block already lets only the stepped instruction issue.
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */
  od_dbg #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_dbg (
      .dbg_clk_i      (dbg_clk_i),
      .dbg_rst_ni     (rst_dbg_n),
      .apb_req_i      (apb_dbg_req),
      .apb_rsp_o      (apb_dbg_rsp),
      .clk_i          (clk_i),
      .rst_ni         (rst_core_n),
      .dbg_core_rst_ni(rst_dbg_core_n),
      .test_mode_i    (test_mode_i),
      .halt_req_o     (dbg_halt_req),
      .step_o         (),
      .irq_mask_o     (dbg_irq_mask),
      .halted_i       (dbg_halted),
      .issue_i        (dbg_issue),
      .pipe_empty_i   (dbg_pipe_empty),
      .d_valid_i      (dbg_d_valid),
      .d_pc_i         (dbg_d_pc),
      .issue_block_o  (dbg_issue_block),
      .e2_acc_i       (dbg_e2_acc),
      .wp_hit_o       (dbg_wp_hit),
      .wp_commit_i    (dbg_wp_commit),
      .ebreak_halt_o  (dbg_ebreak_halt),
      .ebreak_i       (dbg_ebreak),
      .gpr_req_o      (dbg_gpr_req),
      .gpr_rsp_i      (dbg_gpr_rsp),
      .fpr_req_o      (dbg_fpr_req),
      .fpr_rsp_i      (dbg_fpr_rsp),
      .csr_rd_req_o   (dbg_csr_rd_req),
      .csr_rd_we_o    (dbg_csr_rd_we),
      .csr_rdata_i    (dbg_csr_rdata),
      .csr_illegal_i  (dbg_csr_illegal),
      .csr_wr_o       (dbg_csr_wr),
      .dpc_i          (dbg_dpc),
      .dpc_wr_o       (dbg_dpc_wr),
      .itcm_req_o     (itcm_dbg_req),
      .itcm_gnt_i     (itcm_dbg_gnt),
      .itcm_rsp_i     (itcm_dbg_rsp),
      .xdtcm_req_o    (xdtcm_dbg_req),
      .xdtcm_gnt_i    (xdtcm_dbg_gnt),
      .xdtcm_rsp_i    (xdtcm_dbg_rsp),
      .ydtcm_req_o    (ydtcm_dbg_req),
      .ydtcm_gnt_i    (ydtcm_dbg_gnt),
      .ydtcm_rsp_i    (ydtcm_dbg_rsp),
      .lb_inval_o     (dbg_lb_inval),
      .biu_req_o      (dbg_biu_req),
      .biu_gnt_i      (dbg_biu_gnt),
      .biu_rsp_i      (dbg_biu_rsp),
      .ic_rd_o        (dbg_ic_req),
      .ic_rd_i        (dbg_ic_rsp),
      .lb_req_o       (dbg_lb_req),
      .lb_set_o       (dbg_lb_set),
      .lb_way_o       (dbg_lb_way),
      .lb_valid_i     (dbg_lb_valid),
      .lb_line_i      (dbg_lb_line),
      .lb_v_i         (dbg_lb_v),
      .lb_e_i         (dbg_lb_e),
      .lb_l_i         (dbg_lb_l),
      .lb_data_i      (dbg_lb_data),
      .dbg_live_o     (dbg_live)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The load-store unit holds its E1 DTCM loads in a forced cycle and while the X or Y DTCM
  // initialization engine runs (both flags are registered state or the static boot input).
  assign tcm_force = x_force | ecc_init_busy[1] | ecc_init_busy[2];

  // bus_err_o is the controller's BERRST pending bit.
  assign sleep_o   = core_sleep;

  // ---------------------------------------------------------------------------------------------
  // Assertions: handshakes between the sub-units (doc/tcm.rst, Starvation counters and forced
  // slot; doc/debug.rst): the three arbiters take the same limit write and the same force_i, so
  // they hold the same limit and forced-slot state; the debug unit has at most one TCM access
  // presented at a time
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  a_top_force_same :
  assert property (@(posedge clk_i) disable iff (!rst_core_n)
    (u_itcm_arb.force_o == x_force) && (u_ydtcm_arb.force_o == x_force))
  else $error("od_dsp_top: the TCM arbiters disagree on the forced slot");

  a_top_limit_same :
  assert property (@(posedge clk_i) disable iff (!rst_core_n)
    (u_xdtcm_arb.limit_o == itcm_limit) && (u_ydtcm_arb.limit_o == itcm_limit))
  else $error("od_dsp_top: the TCM arbiters disagree on the starvation limit");

  a_top_dbg_one :
  assert property (@(posedge clk_i) disable iff (!rst_core_n) $onehot0(
      {itcm_dbg_req.valid, xdtcm_dbg_req.valid, ydtcm_dbg_req.valid}
  ))
  else $error("od_dsp_top: debug requests at two TCMs");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
