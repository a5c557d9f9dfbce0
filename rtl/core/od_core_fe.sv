// od_core_fe: fetch side of od_core's front end: F1 and F2 (od_fetch), the loop buffer
// (od_loop_buffer) and the hardware loops (od_hwloop), whose fetch-side state steers F2 and
// whose commit side sits at W. The align unit (od_align) that takes the lines is in od_core.
// Function: the registered redirects of od_trap (trap, return, refetch, vector) and of the E1
// branch unit reach F1; od_hwloop rebuilds its fetch-side state from the loop marks of the E2 and
// W instructions that survive (rb_marks_i), and a vector redirect disarms it. The loop buffer is
// invalidated by LBCTL and odlbctl, by a committing FENCE.I, before the refetch reaches F1, and
// after a debug ITCM write; its debug read port is the debug unit's.
// The vector read of an interrupt entry (vec_done_o, vec_valid_o/vec_pc_o) is od_fetch's, and
// so is the fetch privilege of the PMP check of the F1 line (od_pmp sits in od_core). The static
// prediction bit is a copy of odcfg[0] here, written from the CSR write bus as od_csr's is.
// Latency: a redirect valid in cycle t is fetched in F1 in t and its line written into the
// fetch queue at the end of t + 1 (ITCM). Handshakes: ITCM req/gnt, line request valid/ready.
module od_core_fe
  import od_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type itcm_fetch_req_t = od_pkg::od_itcm_fetch_req_t,
    parameter type itcm_fetch_rsp_t = od_pkg::od_itcm_fetch_rsp_t,
    parameter type line_req_t = od_pkg::od_line_req_t,
    parameter type line_rsp_t = od_pkg::od_line_rsp_t,
    localparam int unsigned LbSets = Cfg.lb_lines / Cfg.lb_ways,
    localparam int unsigned LbIdxPW = ($clog2(LbSets) > 0) ? $clog2(LbSets) : 1,
    localparam int unsigned LbWayPW = ($clog2(Cfg.lb_ways) > 0) ? $clog2(Cfg.lb_ways) : 1
) (
    // Clock, reset, scan
    input logic clk_i,  // core clock
    input logic rst_ni,  // asynchronous reset
    input logic test_mode_i,  // scan: gates on
    input logic [31:0] boot_addr_i,  // first fetch address
    // Redirects and prediction
    input od_redirect_t redirect_trap_i,  // od_trap (registered)
    input od_redirect_t redirect_br_i,  // E1 (registered)
    input od_bp_update_t bp_update_i,  // resolution
    // odcfg[0] of od_csr: read by the assertion only (the prediction reads this unit's copy)
    /* verilator lint_off UNUSEDSIGNAL */
    input logic static_pred_i,  // odcfg[0]
    /* verilator lint_on UNUSEDSIGNAL */
    // ITCM fetch port and line requests
    output itcm_fetch_req_t itcm_fetch_req_o,  // F1 line request
    input itcm_fetch_rsp_t itcm_fetch_rsp_i,  // grant and line data
    output line_req_t line_req_o,  // F1 line request
    input logic line_req_ready_i,  // request taken
    input line_rsp_t line_rsp_i,  // in-order response
    // Instruction cache (od_icache): class registers, cached line requests
    input logic ic_en_i,  // odicctl.EN
    input od_icache_pkg::od_ic_nc_t ic_nc_i,  // non-cacheable window
    output od_pkg::od_ic_req_t ic_req_o,  // F1 request of a cached line
    input logic ic_req_ready_i,  // request taken
    input od_pkg::od_ic_rsp_t ic_rsp_i,  // in-order response
    output logic ic_kill_o,  // earlier cached requests are discarded
    // Line write into the fetch queue (od_align)
    output logic fl_valid_o,  // a line is written
    output line_addr_t fl_addr_o,  // line address
    output logic [1:0] fl_start_o,  // first halfword
    output logic [1:0] fl_end_o,  // last halfword
    output logic [FETCH_W-1:0] fl_data_o,  // line data
    output logic [1:0] fl_fault_o,  // [k]: access fault on bytes 4k..4k+3
    output logic fl_taken_o,  // predicted taken
    output logic [31:0] fl_target_o,  // its target
    output logic [1:0] fl_loop_end_o,  // back edge marks
    output logic fl2_valid_o,  // second line of a pair
    output logic [FETCH_W-1:0] fl2_data_o,  // its data
    output logic [1:0] fl2_fault_o,  // its fault words
    input logic [2:0] fq_count_i,  // queue lines
    // Interrupt vector read (od_trap, retire record)
    output logic vec_done_o,  // vector word read
    output logic vec_valid_o,  // handler redirect
    output word_t vec_pc_o,  // handler address
    // PMP fetch check (od_pmp fetch port, combinational)
    input logic [1:0] priv_i,  // current privilege (od_csr)
    output line_addr_t pmp_line_o,  // F1 line address
    output logic [1:0] pmp_priv_o,  // privilege of the F1 fetch
    input logic [1:0] pmp_allow_i,  // [k]: bytes 4k..4k+3 may be executed
    // Loop-state rebuild and loop-buffer invalidation (od_core, from stage registers)
    input logic [3:0][NUM_HWLOOP-1:0] rb_marks_i,  // surviving marks
    input logic fencei_commit_i,  // FENCE.I commits
    // Hardware loops, W side (od_core_wb, age order)
    input word_t [NUM_SLOT-1:0] hw_e2_end_pc_i,  // E2 pc + length
    input logic hw_w_load_i,  // E2/W register loads
    input logic [NUM_SLOT-1:0] hw_commit_i,  // leaves W committed
    input line_addr_t [NUM_SLOT-1:0] hw_commit_line_i,  // line of its first parcel
    input logic [NUM_SLOT-1:0] hw_taken_i,  // taken transfer
    input logic [NUM_SLOT-1:0][NUM_HWLOOP-1:0] hw_mark_i,  // loop marks
    // Hardware loops, loop setup leaving E1 (od_core_ex) and in E2 (od_core)
    input logic hw_e1_lp_wr_i,  // setup leaves E1
    input logic hw_e1_lp_lid_i,  // its loop
    input word_t hw_e1_lp_start_i,  // pc + 4
    input word_t hw_e1_lp_last_i,  // pc + offset - 2
    input word_t hw_e1_lp_count_i,  // count
    input logic hw_e2_lp_valid_i,  // E2 holds a loop setup
    input logic hw_e2_lp_lid_i,  // its loop
    input logic hw_e2_flush_i,  // E2 discarded
    input logic hw_lp_valid_i,  // LPSETUP commits
    input logic hw_lp_lid_i,  // its loop
    input word_t hw_lp_end_i,  // its end
    input word_t hw_lp_count_i,  // its count
    input logic hw_lbctl_valid_i,  // LBCTL commits
    input logic [1:0] hw_lbctl_op_i,  // its operation
    output word_t [NUM_SLOT-1:0] hw_next_pc_o,  // next PC unless taken
    output logic hw_kill_young_o,  // the older refetches
    output od_redirect_t hw_redirect_o,  // loop refetch
    // CSR bus (loop registers, odlbctl)
    input od_csr_rd_req_t csr_rd_req_i,  // E1 read
    output od_csr_rd_rsp_t csr_rd_rsp_o,  // hit and data
    input od_csr_wr_t csr_wr_i,  // W write
    // Shadow stack: the loop part of the DSP context
    output word_t [NUM_HWLOOP-1:0] ss_start_o,  // loop start
    output word_t [NUM_HWLOOP-1:0] ss_end_o,  // loop end
    output word_t [NUM_HWLOOP-1:0] ss_count_o,  // remaining iterations
    output logic ss_lock_o,  // lock mode
    input logic ss_restore_i,  // load the context
    input word_t [NUM_HWLOOP-1:0] ss_start_i,  // loop start
    input word_t [NUM_HWLOOP-1:0] ss_end_i,  // loop end
    input word_t [NUM_HWLOOP-1:0] ss_count_i,  // remaining iterations
    input logic ss_lock_i,  // lock mode
    input logic ss_clear_i,  // counts, lock to 0
    // Loop-buffer debug read port and the debug invalidation (od_dbg)
    input logic dbg_lb_inval_i,  // an ITCM write (debug, AXI slave) was granted last cycle
    input logic dbg_lb_req_i,  // read one line
    input logic [LbIdxPW-1:0] dbg_lb_set_i,  // its set
    input logic [LbWayPW-1:0] dbg_lb_way_i,  // its way
    output logic dbg_lb_valid_o,  // response (next cycle)
    output line_addr_t dbg_lb_line_o,  // line address held
    output logic dbg_lb_v_o,  // valid bit
    output logic dbg_lb_e_o,  // executed bit
    output logic dbg_lb_l_o,  // lock bit
    output logic [FETCH_W-1:0] dbg_lb_data_o,  // line data
    // Events
    output logic itcm_read_o,  // ITCM bank read
    output logic lb_hit_o  // loop-buffer hit
);

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_core_fe: illegal configuration");
  end

  // -----------------------------------------------------------------------------------------------
  // Signals
  // -----------------------------------------------------------------------------------------------
  // hardware loops, fetch side
  logic       [NUM_HWLOOP-1:0]       hwl_arm;
  logic       [NUM_HWLOOP-1:0][31:1] hwl_start;
  logic       [NUM_HWLOOP-1:0][31:1] hwl_last;
  logic       [NUM_HWLOOP-1:0]       hwl_edge;
  logic       [NUM_HWLOOP-1:0]       hwl_undo;
  logic                              rb_valid;
  logic                              rb_vector;
  logic                              lb_lock_mode;
  logic                              lb_unlock_all;
  logic                              lb_inval_all;
  logic                              lb_inval;
  // loop buffer
  line_addr_t [           6:0]       lk_cand;
  logic       [           6:0]       lk_sel;
  line_addr_t                        lk_line;
  logic                              lk_fire;
  logic                              lk_hit;
  logic                              lk_pair;
  logic                              lk_hit2;
  logic                              lb_f2_hit2;
  logic       [   FETCH_W-1:0]       lb_f2_rdata2;
  logic                              lb_f2_kill;
  logic                              lb_f2_fault;
  logic       [   FETCH_W-1:0]       lb_f2_wdata;
  logic                              lb_f2_hit;
  logic       [   FETCH_W-1:0]       lb_f2_rdata;

  // Every registered redirect rebuilds the loop state; a vector redirect disarms it.
  assign rb_valid  = redirect_trap_i.valid || redirect_br_i.valid;
  assign rb_vector = redirect_trap_i.valid && (redirect_trap_i.cause == REDIR_VECTOR);

  // The loop buffer is invalidated by LBCTL and odlbctl (od_hwloop) and by a committing FENCE.I,
  // whose refetch must see the ITCM as the stores before it left it; the clear takes effect at
  // the end of the commit cycle, before the refetch reaches F1.
  assign lb_inval  = lb_inval_all || fencei_commit_i || dbg_lb_inval_i;

  // Static prediction mode: a copy of odcfg[0], written from the CSR write bus as od_csr writes
  // its own, so it equals static_pred_i in every cycle. The F2 taken decision reads it from this
  // register rather than through the port.
  logic static_pred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      static_pred_q <= 1'b0;
    end else if (csr_wr_i.we && (csr_wr_i.addr == od_isa_pkg::CSR_ODCFG)) begin
      static_pred_q <= csr_wr_i.wdata[0];
    end
  end

  // -----------------------------------------------------------------------------------------------
  // F1 and F2
  // -----------------------------------------------------------------------------------------------
  od_fetch #(
      .Cfg       (Cfg),
      .itcm_req_t(itcm_fetch_req_t),
      .itcm_rsp_t(itcm_fetch_rsp_t),
      .line_req_t(line_req_t),
      .line_rsp_t(line_rsp_t)
  ) u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boot_addr_i     (boot_addr_i),
      .redirect_trap_i (redirect_trap_i),
      .redirect_br_i   (redirect_br_i),
      .bp_update_i     (bp_update_i),
      .static_pred_i   (static_pred_q),
      .itcm_req_o      (itcm_fetch_req_o),
      .itcm_rsp_i      (itcm_fetch_rsp_i),
      .line_req_o      (line_req_o),
      .line_req_ready_i(line_req_ready_i),
      .line_rsp_i      (line_rsp_i),
      .ic_en_i         (ic_en_i),
      .ic_nc_i         (ic_nc_i),
      .ic_req_o        (ic_req_o),
      .ic_req_ready_i  (ic_req_ready_i),
      .ic_rsp_i        (ic_rsp_i),
      .ic_kill_o       (ic_kill_o),
      .fl_valid_o      (fl_valid_o),
      .fl_addr_o       (fl_addr_o),
      .fl_start_o      (fl_start_o),
      .fl_end_o        (fl_end_o),
      .fl_data_o       (fl_data_o),
      .fl_fault_o      (fl_fault_o),
      .fl_taken_o      (fl_taken_o),
      .fl_target_o     (fl_target_o),
      .fl_loop_end_o   (fl_loop_end_o),
      .fl2_valid_o     (fl2_valid_o),
      .fl2_data_o      (fl2_data_o),
      .fl2_fault_o     (fl2_fault_o),
      .fq_count_i      (fq_count_i),
      .hwl_arm_i       (hwl_arm),
      .hwl_start_i     (hwl_start),
      .hwl_last_i      (hwl_last),
      .hwl_edge_o      (hwl_edge),
      .hwl_undo_o      (hwl_undo),
      .lk_cand_o       (lk_cand),
      .lk_sel_o        (lk_sel),
      .lk_line_o       (lk_line),
      .lk_fire_o       (lk_fire),
      .lk_hit_i        (lk_hit),
      .lk_pair_o       (lk_pair),
      .lk_hit2_i       (lk_hit2),
      .lb_f2_kill_o    (lb_f2_kill),
      .lb_f2_fault_o   (lb_f2_fault),
      .lb_f2_wdata_o   (lb_f2_wdata),
      .lb_f2_hit_i     (lb_f2_hit),
      .lb_f2_rdata_i   (lb_f2_rdata),
      .lb_f2_hit2_i    (lb_f2_hit2),
      .lb_f2_rdata2_i  (lb_f2_rdata2),
      .vec_done_o      (vec_done_o),
      .vec_valid_o     (vec_valid_o),
      .vec_pc_o        (vec_pc_o),
      .priv_i          (priv_i),
      .pmp_line_o      (pmp_line_o),
      .pmp_priv_o      (pmp_priv_o),
      .pmp_allow_i     (pmp_allow_i),
      .itcm_read_o     (itcm_read_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Loop buffer: lookup of fetch's F1 candidates, line data in F2. The debug read port waits for
  // the debug module. PMP does not enter the buffer: every fetch, hit or not, is checked on its
  // F1 address; f2_fault_i (a line the buffer must neither use nor allocate) is an uncorrectable
  // ECC word of the F2 ITCM line; fault lines of the non-executable regions and of AXI space never
  // reach it.
  // -----------------------------------------------------------------------------------------------
  od_loop_buffer #(
      .Cfg      (Cfg),
      .NumLookup(7),
      // od_trap's redirect and the E1 mispredict: each discards F2 (lb_f2_kill) when selected
      .KillCand (7'b000_0101)
  ) u_loop_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_mode_i),
      .lk_cand_i   (lk_cand),
      .lk_sel_i    (lk_sel),
      .lk_line_i   (lk_line),
      .lk_fire_i   (lk_fire),
      .lk_hit_o    (lk_hit),
      .lk_pair_i   (lk_pair),
      .lk_hit2_o   (lk_hit2),
      .f2_kill_i   (lb_f2_kill),
      .f2_fault_i  (lb_f2_fault),
      .f2_wdata_i  (lb_f2_wdata),
      .f2_hit_o    (lb_f2_hit),
      .f2_rdata_o  (lb_f2_rdata),
      .f2_hit2_o   (lb_f2_hit2),
      .f2_rdata2_o (lb_f2_rdata2),
      .cm_valid_i  (hw_commit_i),
      .cm_line_i   (hw_commit_line_i),
      .hwl_arm_i   (hwl_arm),
      .hwl_start_i (hwl_start),
      .hwl_last_i  (hwl_last),
      .lock_mode_i (lb_lock_mode),
      .unlock_all_i(lb_unlock_all),
      .inval_all_i (lb_inval),
      .dbg_req_i   (dbg_lb_req_i),
      .dbg_set_i   (dbg_lb_set_i),
      .dbg_way_i   (dbg_lb_way_i),
      .dbg_valid_o (dbg_lb_valid_o),
      .dbg_line_o  (dbg_lb_line_o),
      .dbg_v_o     (dbg_lb_v_o),
      .dbg_e_o     (dbg_lb_e_o),
      .dbg_l_o     (dbg_lb_l_o),
      .dbg_data_o  (dbg_lb_data_o),
      .evt_hit_o   (lb_hit_o)
  );

  // -----------------------------------------------------------------------------------------------
  // Hardware loops
  // -----------------------------------------------------------------------------------------------
  od_hwloop #(
      .Cfg(Cfg)
  ) u_hwloop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hwl_arm_o      (hwl_arm),
      .hwl_start_o    (hwl_start),
      .hwl_last_o     (hwl_last),
      .hwl_edge_i     (hwl_edge),
      .hwl_undo_i     (hwl_undo),
      .e1_lp_wr_i     (hw_e1_lp_wr_i),
      .e1_lp_lid_i    (hw_e1_lp_lid_i),
      .e1_lp_start_i  (hw_e1_lp_start_i),
      .e1_lp_last_i   (hw_e1_lp_last_i),
      .e1_lp_count_i  (hw_e1_lp_count_i),
      .e2_lp_valid_i  (hw_e2_lp_valid_i),
      .e2_lp_lid_i    (hw_e2_lp_lid_i),
      .e2_flush_i     (hw_e2_flush_i),
      .rb_valid_i     (rb_valid),
      .rb_vector_i    (rb_vector),
      .rb_marks_i     (rb_marks_i),
      .e2_end_pc_i    (hw_e2_end_pc_i),
      .w_load_i       (hw_w_load_i),
      .w_commit_i     (hw_commit_i),
      .w_taken_i      (hw_taken_i),
      .w_mark_i       (hw_mark_i),
      .w_lp_valid_i   (hw_lp_valid_i),
      .w_lp_lid_i     (hw_lp_lid_i),
      .w_lp_end_i     (hw_lp_end_i),
      .w_lp_count_i   (hw_lp_count_i),
      .w_lbctl_valid_i(hw_lbctl_valid_i),
      .w_lbctl_op_i   (hw_lbctl_op_i),
      .csr_rd_req_i   (csr_rd_req_i),
      .csr_rd_rsp_o   (csr_rd_rsp_o),
      .csr_wr_i       (csr_wr_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .cm_edge_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .cm_next_pc_o   (hw_next_pc_o),
      .cm_kill_young_o(hw_kill_young_o),
      .cm_redirect_o  (hw_redirect_o),
      .lb_lock_mode_o (lb_lock_mode),
      .lb_unlock_all_o(lb_unlock_all),
      .lb_inval_all_o (lb_inval_all),
      .ss_start_o     (ss_start_o),
      .ss_end_o       (ss_end_o),
      .ss_count_o     (ss_count_o),
      .ss_lock_o      (ss_lock_o),
      .ss_restore_i   (ss_restore_i),
      .ss_start_i     (ss_start_i),
      .ss_end_i       (ss_end_i),
      .ss_count_i     (ss_count_i),
      .ss_lock_i      (ss_lock_i),
      .ss_clear_i     (ss_clear_i)
  );

  // -----------------------------------------------------------------------------------------------
  // Assertions: handshakes between fetch, the loop buffer and the hardware loops (doc/fetch.rst,
  // doc/loop_buffer.rst, doc/hwloop.rst) and the ITCM pair rule (doc/tcm.rst)
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset for the assertions only; no logic is built from it.
  /* verilator lint_off SYNCASYNCNET */
  // F2 takes the back edge of at most one loop, and only of an armed one
  a_fe_edge_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hwl_edge))
  else $error("od_core_fe: back edge of two loops in one cycle");

  a_fe_edge_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hwl_edge & ~hwl_arm) == '0)
  else $error("od_core_fe: back edge of a loop that is not armed");

  // A back edge is undone only in the cycle after it was taken
  for (genvar i = 0; i < NUM_HWLOOP; i++) begin : g_sva_undo
    a_fe_undo :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !hwl_edge[i] |=> !hwl_undo[i])
    else $error("od_core_fe: loop %0d back edge undone without one taken last cycle", i);
  end

  // The F1 candidate select is one-hot (zero for the boot address); a second-line hit only for
  // a pair, and the F2 second-line hit only after a fired pair lookup that hit
  a_fe_lk_sel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lk_sel))
  else $error("od_core_fe: loop-buffer candidate select not one-hot");

  a_fe_lk_hit2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lk_hit2 |-> lk_pair)
  else $error("od_core_fe: second-line hit without a pair lookup");

  a_fe_f2_hit2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lk_fire && lk_pair && lk_hit2) |=> !lb_f2_hit2)
  else $error("od_core_fe: F2 second-line hit without a fired pair lookup that hit");

  // The loop-buffer debug read answers in the next cycle, once per request
  a_fe_dbg_lb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_lb_req_i |=> dbg_lb_valid_o)
  else $error("od_core_fe: loop-buffer debug read not answered in the next cycle");

  a_fe_dbg_lb_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dbg_lb_req_i |=> !dbg_lb_valid_o)
  else $error("od_core_fe: loop-buffer debug response without a request");

  // A pair reads the line after the first one; the second line is written only with the first
  a_fe_pair_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    itcm_fetch_req_o.req && itcm_fetch_req_o.pair |->
        (itcm_fetch_req_o.addr2 == itcm_fetch_req_o.addr + 1'b1))
  else $error("od_core_fe: ITCM pair whose second line is not the next line");

  // The copy of odcfg[0] follows od_csr's register
  a_fe_static_pred :
  assert property (@(posedge clk_i) disable iff (!rst_ni) static_pred_q == static_pred_i)
  else $error("od_core_fe: copy of odcfg[0] differs from od_csr's");

  a_fe_fl2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fl2_valid_o |-> fl_valid_o)
  else $error("od_core_fe: second line written without the first");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
