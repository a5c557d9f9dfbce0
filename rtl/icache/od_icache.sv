// od_icache: instruction cache between fetch's line-request interface and the BIU fetch port
// (doc/icache.rst). Two ways, 32-byte lines, Cfg.icache_bytes (16 KB npu-control, 4 KB
// sensor-hub); way locking, two line-fill buffers with critical-beat-first wrapping bursts,
// next-line prefetch, a non-cacheable window, parity on tags and data words.
// Function: od_icache_ctrl (queue, lookup, answers), od_icache_arrays (tag and data RAMs),
// od_icache_fill (fill buffers, bus side), od_icache_state (valid, LRU, replacement, array
// writes, maintenance, debug reads), od_icache_regs (CSRs 0x7C8 to 0x7CD, core-local 0x3200).
// Latency: a hit answers in the cycle after the request (F2); a miss L + 3 cycles later; a
// debug write granted in cycle g invalidates its line from g + 1.
// Handshakes: req valid/ready (ready is 1), rsp valid only and in order, kill_i; fill_req_o
// valid/ready, fill_rsp_i valid only (one per beat, in issue order).
module od_icache
  import od_pkg::*;
  import od_icache_pkg::*;
#(
    parameter od_pkg::od_cfg_t Cfg       = od_pkg::OD_CFG_NPU_CONTROL,
    parameter type             reg_req_t = od_irq_pkg::od_reg_req_t
) (
    // Clock and reset
    input  logic           clk_i,         // core clock
    input  logic           rst_ni,        // asynchronous reset, active low
    // Fetch side
    input  od_ic_req_t     req_i,         // F1 request (late address)
    output logic           req_ready_o,   // always 1
    input  logic           kill_i,        // fetch's kill: earlier requests are discarded
    output od_ic_rsp_t     rsp_o,         // in request order
    // BIU fetch port
    output od_line_req_t   fill_req_o,    // line fill or single read
    input  logic           fill_ready_i,  // taken
    input  od_line_rsp_t   fill_rsp_i,    // one per beat
    // FENCE.I commit (invalidate all unlocked lines)
    input  logic           fencei_i,
    // CSR bus
    input  od_csr_rd_req_t csr_rd_i,
    output od_csr_rd_rsp_t csr_rd_o,
    input  od_csr_wr_t     csr_wr_i,
    // Core-local registers
    input  reg_req_t       reg_req_i,
    output logic           reg_mapped_o,
    output word_t          reg_rdata_o,
    // Debug: inspection read and the invalidation of a debug write
    input  od_ic_dbg_req_t dbg_rd_i,
    output od_ic_dbg_rsp_t dbg_rd_o,
    input  logic           dbg_wr_i,      // the BIU grants a debug write in this cycle
    input  cl_addr_t       dbg_wr_cl_i,   // its line
    // Parity events (one cycle each, to od_tcm_ecc: ECCSTAT.CEP) and the event counters
    output logic           perr_o,
    output od_ic_evt_t     evt_o,
    // Class of a fetch (registers): fetch sends uncached lines around the unit
    output logic           route_en_o,    // odicctl.EN
    output od_ic_nc_t      route_nc_o     // the non-cacheable window
);

  localparam int unsigned IdxW = ic_idx_w(Cfg);
  localparam int unsigned TagW = ic_tag_w(Cfg);
  localparam int unsigned Sets = ic_sets(Cfg);
  localparam int unsigned NL = IC_NUM_LFB;

  // -----------------------------------------------------------------------------------------------
  // Parameter checks
  // -----------------------------------------------------------------------------------------------
  if (!od_cfg_check(Cfg)) begin : g_check_cfg
    $error("od_icache: illegal configuration");
  end
  if ((Cfg.icache_ways != IC_WAYS) || !is_pow2(Cfg.icache_bytes)) begin : g_check_size
    $error("od_icache: two ways and a power-of-two size");
  end

  // -----------------------------------------------------------------------------------------------
  // Nets
  // -----------------------------------------------------------------------------------------------
  od_ic_ctl_t                                   ctl;
  od_ic_nc_t                                    nc;
  od_ic_inj_t                                   inj;
  logic                                         inj_used;
  logic                                         inval_all;
  logic                                         inv_csr;
  cl_addr_t                                     inv_csr_cl;
  logic                                         pf_cmd;
  line_addr_t                                   pf_cmd_line;
  logic                                         pf_probe_busy;
  logic                                         fill_pf_busy;
  logic                                         pf_busy;
  logic                                         fill_busy;
  logic                                         p1_req;
  logic                                         slot_free;
  logic                                         st_rd;
  logic         [        IdxW+1:0]              st_rd_sp;
  logic                                         lk_rd;
  logic         [        IdxW+1:0]              lk_sp;
  logic                                         arr_rd;
  logic         [        IdxW+1:0]              arr_sp;
  logic         [     IC_WAYS-1:0][   TagW-1:0] tag_cur;
  logic         [     IC_WAYS-1:0]              tag_cur_par;
  logic         [     IC_WAYS-1:0]              tag_cur_perr;
  logic         [     IC_WAYS-1:0][   TagW-1:0] tag_nxt;
  logic         [     IC_WAYS-1:0]              tag_nxt_perr;
  logic         [     IC_WAYS-1:0][       63:0] dat_a;
  logic         [     IC_WAYS-1:0][        1:0] dat_a_par;
  logic         [     IC_WAYS-1:0][        1:0] dat_a_perr;
  logic         [     IC_WAYS-1:0][       63:0] dat_b;
  logic         [     IC_WAYS-1:0][        1:0] dat_b_perr;
  logic                                         wr;
  logic                                         wr_way;
  logic                                         wr_half;
  logic         [        IdxW-1:0]              wr_set;
  logic         [        TagW-1:0]              wr_tag;
  logic         [             1:0][       63:0] wr_data;
  logic                                         wr_inj_tag;
  logic         [             1:0][        1:0] wr_inj_dat;
  logic         [          NL-1:0]              wr_cand;
  logic         [          NL-1:0]              wr_nowrite;
  cl_addr_t     [          NL-1:0]              wr_cl;
  logic                                         wr_idx;
  logic         [  IC_LINE_FL-1:0][       63:0] wr_fdata;
  logic                                         wr_done;
  logic         [IC_INV_PORTS-1:0]              fill_inval;
  cl_addr_t     [IC_INV_PORTS-1:0]              fill_inval_cl;
  logic                                         st_pf_load;
  line_addr_t                                   st_pf_line;
  logic                                         ct_pf_load;
  cl_addr_t                                     ct_pf_cl;
  logic         [     IC_WAYS-1:0][   Sets-1:0] valid;
  logic         [             1:0][IC_WAYS-1:0] perr_inv;
  logic         [             1:0][   IdxW-1:0] perr_set;
  logic         [     IC_WAYS-1:0]              pf_perr;
  logic         [        IdxW-1:0]              pf_perr_set;
  logic         [             1:0]              lru_upd;
  logic         [             1:0][   IdxW-1:0] lru_set;
  logic         [             1:0]              lru_way;
  logic                                         alloc_ok;
  logic                                         alloc;
  line_addr_t                                   alloc_line;
  logic                                         byp_valid;
  line_addr_t                                   byp_line;
  logic                                         byp_taken;
  od_line_rsp_t                                 byp_beat;
  line_addr_t   [             1:0]              lkf_line;
  logic         [             1:0]              lkf_match;
  logic         [             1:0]              lkf_idx;
  logic         [             1:0]              lkf_ready;
  logic         [             1:0][       63:0] lkf_data;
  logic         [             1:0]              lkf_err;
  logic         [          NL-1:0]              hold;
  logic                                         perr_tag;
  logic                                         perr_way;
  cl_addr_t                                     perr_cl;
  logic                                         perr;
  logic         [             2:0]              perr_n;
  logic                                         perr_pulse;
  logic                                         dbg_inval_q;
  cl_addr_t                                     dbg_inval_cl_q;

  assign pf_busy    = fill_pf_busy || pf_probe_busy;
  // od_icache_state's reads take the slot before a lookup (p1_req), so the two never coincide
  assign arr_rd     = st_rd || lk_rd;
  assign arr_sp     = st_rd ? st_rd_sp : lk_sp;
  assign perr_o     = perr_pulse;
  assign route_en_o = ctl.en;
  assign route_nc_o = nc;

  // -----------------------------------------------------------------------------------------------
  // Debug-write command: the grant of cycle g is the invalidation command of g + 1. The register
  // keeps the ports off the slot select, the RAM address and the fill buffers' line compares,
  // which take the command in its own cycle.
  // -----------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_inval_q <= 1'b0;
    end else begin
      dbg_inval_q <= dbg_wr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dbg_wr_i) begin
      dbg_inval_cl_q <= dbg_wr_cl_i;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------------------------------
  od_icache_regs #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr_rd_i    (csr_rd_i),
      .csr_rd_o    (csr_rd_o),
      .csr_wr_i    (csr_wr_i),
      .reg_req_i   (reg_req_i),
      .reg_mapped_o(reg_mapped_o),
      .reg_rdata_o (reg_rdata_o),
      .fencei_i    (fencei_i),
      .ctl_o       (ctl),
      .nc_o        (nc),
      .inval_all_o (inval_all),
      .inv_o       (inv_csr),
      .inv_cl_o    (inv_csr_cl),
      .pf_o        (pf_cmd),
      .pf_line_o   (pf_cmd_line),
      .inj_o       (inj),
      .inj_used_i  (inj_used),
      .pf_busy_i   (pf_busy),
      .fill_busy_i (fill_busy),
      .perr_i      (perr),
      .perr_n_i    (perr_n),
      .perr_tag_i  (perr_tag),
      .perr_way_i  (perr_way),
      .perr_cl_i   (perr_cl)
  );

  // -----------------------------------------------------------------------------------------------
  // Request queue, lookup and answers
  // -----------------------------------------------------------------------------------------------
  od_icache_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (req_i),
      .req_ready_o     (req_ready_o),
      .kill_i          (kill_i),
      .rsp_o           (rsp_o),
      .ctl_i           (ctl),
      .nc_i            (nc),
      .p1_req_i        (p1_req),
      .slot_free_o     (slot_free),
      .lk_rd_o         (lk_rd),
      .lk_sp_o         (lk_sp),
      .tag_cur_i       (tag_cur),
      .tag_cur_perr_i  (tag_cur_perr),
      .tag_nxt_i       (tag_nxt),
      .tag_nxt_perr_i  (tag_nxt_perr),
      .dat_a_i         (dat_a),
      .dat_a_perr_i    (dat_a_perr),
      .dat_b_i         (dat_b),
      .dat_b_perr_i    (dat_b_perr),
      .valid_i         (valid),
      .perr_inv_o      (perr_inv),
      .perr_set_o      (perr_set),
      .pf_perr_i       (pf_perr),
      .pf_perr_set_i   (pf_perr_set),
      .lru_upd_o       (lru_upd),
      .lru_set_o       (lru_set),
      .lru_way_o       (lru_way),
      .alloc_ok_i      (alloc_ok),
      .alloc_o         (alloc),
      .alloc_line_o    (alloc_line),
      .byp_valid_o     (byp_valid),
      .byp_line_o      (byp_line),
      .byp_taken_i     (byp_taken),
      .byp_beat_i      (byp_beat),
      .lkf_line_o      (lkf_line),
      .lkf_match_i     (lkf_match),
      .lkf_idx_i       (lkf_idx),
      .lkf_ready_i     (lkf_ready),
      .lkf_data_i      (lkf_data),
      .lkf_err_i       (lkf_err),
      .hold_o          (hold),
      .pf_load_o       (ct_pf_load),
      .pf_cl_o         (ct_pf_cl),
      .pf_busy_i       (pf_busy),
      .fill_busy_i     (fill_busy),
      .perr_o          (perr),
      .perr_n_o        (perr_n),
      .perr_pulse_o    (perr_pulse),
      .perr_tag_o      (perr_tag),
      .perr_way_o      (perr_way),
      .perr_cl_o       (perr_cl),
      .evt_hit_o       (evt_o.hit),
      .evt_miss_cycle_o(evt_o.miss_cycle)
  );

  // -----------------------------------------------------------------------------------------------
  // Arrays
  // -----------------------------------------------------------------------------------------------
  od_icache_arrays #(
      .Cfg(Cfg)
  ) u_arrays (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_i          (arr_rd),
      .rd_sp_i       (arr_sp),
      .wr_i          (wr),
      .wr_way_i      (wr_way),
      .wr_half_i     (wr_half),
      .wr_set_i      (wr_set),
      .wr_tag_i      (wr_tag),
      .wr_data_i     (wr_data),
      .wr_inj_tag_i  (wr_inj_tag),
      .wr_inj_dat_i  (wr_inj_dat),
      .tag_cur_o     (tag_cur),
      .tag_cur_par_o (tag_cur_par),
      .tag_cur_perr_o(tag_cur_perr),
      .tag_nxt_o     (tag_nxt),
      .tag_nxt_perr_o(tag_nxt_perr),
      .dat_a_o       (dat_a),
      .dat_a_par_o   (dat_a_par),
      .dat_a_perr_o  (dat_a_perr),
      .dat_b_o       (dat_b),
      .dat_b_perr_o  (dat_b_perr)
  );

  // -----------------------------------------------------------------------------------------------
  // Valid, LRU, array writes and maintenance
  // -----------------------------------------------------------------------------------------------
  od_icache_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (ctl.alloc),
      .lock_i         (ctl.lock),
      .pchk_i         (ctl.pchk),
      .inj_i          (inj),
      .inj_used_o     (inj_used),
      .inval_all_i    (inval_all),
      .inv_csr_i      (inv_csr),
      .inv_csr_cl_i   (inv_csr_cl),
      .inv_dbg_i      (dbg_inval_q),
      .inv_dbg_cl_i   (dbg_inval_cl_q),
      .pf_cmd_i       (pf_cmd),
      .pf_cmd_line_i  (pf_cmd_line),
      .pf_probe_busy_o(pf_probe_busy),
      .dbg_req_i      (dbg_rd_i),
      .dbg_rsp_o      (dbg_rd_o),
      .p1_req_o       (p1_req),
      .slot_free_i    (slot_free),
      .rd_o           (st_rd),
      .rd_sp_o        (st_rd_sp),
      .tag_cur_i      (tag_cur),
      .tag_cur_par_i  (tag_cur_par),
      .tag_cur_perr_i (tag_cur_perr),
      .dat_a_i        (dat_a),
      .dat_a_par_i    (dat_a_par),
      .dat_a_perr_i   (dat_a_perr),
      .wr_o           (wr),
      .wr_way_o       (wr_way),
      .wr_half_o      (wr_half),
      .wr_set_o       (wr_set),
      .wr_tag_o       (wr_tag),
      .wr_data_o      (wr_data),
      .wr_inj_tag_o   (wr_inj_tag),
      .wr_inj_dat_o   (wr_inj_dat),
      .wr_cand_i      (wr_cand),
      .wr_nowrite_i   (wr_nowrite),
      .wr_cl_i        (wr_cl),
      .wr_idx_o       (wr_idx),
      .wr_fdata_i     (wr_fdata),
      .wr_done_o      (wr_done),
      .fill_inval_o   (fill_inval),
      .fill_inval_cl_o(fill_inval_cl),
      .pf_load_o      (st_pf_load),
      .pf_line_o      (st_pf_line),
      .pf_perr_o      (pf_perr),
      .pf_perr_set_o  (pf_perr_set),
      .valid_o        (valid),
      .perr_inv_i     (perr_inv),
      .perr_set_i     (perr_set),
      .lru_upd_i      (lru_upd),
      .lru_set_i      (lru_set),
      .lru_way_i      (lru_way)
  );

  // -----------------------------------------------------------------------------------------------
  // Fill buffers and the BIU side
  // -----------------------------------------------------------------------------------------------
  od_icache_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fill_req_o     (fill_req_o),
      .fill_ready_i   (fill_ready_i),
      .fill_rsp_i     (fill_rsp_i),
      .kill_i         (kill_i),
      .alloc_ok_o     (alloc_ok),
      .alloc_i        (alloc),
      .alloc_line_i   (alloc_line),
      .byp_valid_i    (byp_valid),
      .byp_line_i     (byp_line),
      .byp_taken_o    (byp_taken),
      .byp_beat_o     (byp_beat),
      .pf_probe_i     (st_pf_load),
      .pf_probe_line_i(st_pf_line),
      .pf_load_i      (ct_pf_load),
      .pf_cl_i        (ct_pf_cl),
      .pf_busy_o      (fill_pf_busy),
      .lk_line_i      (lkf_line),
      .lk_match_o     (lkf_match),
      .lk_idx_o       (lkf_idx),
      .lk_ready_o     (lkf_ready),
      .lk_data_o      (lkf_data),
      .lk_err_o       (lkf_err),
      .hold_i         (hold),
      .inval_all_i    (inval_all),
      .inval_line_i   (fill_inval),
      .inval_cl_i     (fill_inval_cl),
      .wr_cand_o      (wr_cand),
      .wr_nowrite_o   (wr_nowrite),
      .wr_cl_o        (wr_cl),
      .wr_idx_i       (wr_idx),
      .wr_data_o      (wr_fdata),
      .wr_done_i      (wr_done),
      .busy_o         (fill_busy),
      .evt_miss_o     (evt_o.miss),
      .evt_pf_o       (evt_o.prefetch)
  );

  // -----------------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rd_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(st_rd && lk_rd))
  else $error("od_icache: an operation read and a lookup in one cycle");

  a_rsp_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_ready_o)
  else $error("od_icache: the request port must always be ready");
`endif

endmodule
