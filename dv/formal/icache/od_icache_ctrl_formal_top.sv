// od_icache_ctrl_formal_top: formal harness of od_icache_ctrl. Every input is free (chosen by the
// solver in every cycle: fetch, the control registers, the array outputs, valid bits and fill
// buffers); the checker bound by od_icache_ctrl_bind.sv holds the model, the environment
// assumption and the assertions. Outstanding sets axim_rd_outstanding (the queue depth) of the
// sensor-hub configuration (od_icache_ctrl.sby runs the shipped values 2 and 4 and the extremes
// 1 and 8).
module od_icache_ctrl_formal_top
  import od_pkg::*;
  import od_icache_pkg::*;
#(
    parameter  int unsigned Outstanding = 2,
    // the sizes read icache_bytes only (od_icache_pkg)
    localparam int unsigned IdxW        = ic_idx_w(OD_CFG_SENSOR_HUB),
    localparam int unsigned TagW        = ic_tag_w(OD_CFG_SENSOR_HUB),
    localparam int unsigned Sets        = ic_sets(OD_CFG_SENSOR_HUB)
) (
    // Clock and reset
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Fetch side
    input  od_ic_req_t                                 req_i,
    output logic                                       req_ready_o,
    input  logic                                       kill_i,
    output od_ic_rsp_t                                 rsp_o,
    // Control
    input  od_ic_ctl_t                                 ctl_i,
    input  od_ic_nc_t                                  nc_i,
    // L1 slot
    input  logic                                       p1_req_i,
    output logic                                       slot_free_o,
    output logic                                       lk_rd_o,
    output logic         [      IdxW+1:0]              lk_sp_o,
    // Array outputs (L2)
    input  logic         [   IC_WAYS-1:0][   TagW-1:0] tag_cur_i,
    input  logic         [   IC_WAYS-1:0]              tag_cur_perr_i,
    input  logic         [   IC_WAYS-1:0][   TagW-1:0] tag_nxt_i,
    input  logic         [   IC_WAYS-1:0]              tag_nxt_perr_i,
    input  logic         [   IC_WAYS-1:0][       63:0] dat_a_i,
    input  logic         [   IC_WAYS-1:0][        1:0] dat_a_perr_i,
    input  logic         [   IC_WAYS-1:0][       63:0] dat_b_i,
    input  logic         [   IC_WAYS-1:0][        1:0] dat_b_perr_i,
    // Valid, LRU and parity invalidation (od_icache_state): [0] part A's set, [1] the next set
    input  logic         [   IC_WAYS-1:0][   Sets-1:0] valid_i,
    output logic         [           1:0][IC_WAYS-1:0] perr_inv_o,
    output logic         [           1:0][   IdxW-1:0] perr_set_o,
    input  logic         [   IC_WAYS-1:0]              pf_perr_i,
    input  logic         [      IdxW-1:0]              pf_perr_set_i,
    output logic         [           1:0]              lru_upd_o,
    output logic         [           1:0][   IdxW-1:0] lru_set_o,
    output logic         [           1:0]              lru_way_o,
    // Fill buffers (od_icache_fill)
    input  logic                                       alloc_ok_i,
    output logic                                       alloc_o,
    output line_addr_t                                 alloc_line_o,
    output logic                                       byp_valid_o,
    output line_addr_t                                 byp_line_o,
    input  logic                                       byp_taken_i,
    input  od_line_rsp_t                               byp_beat_i,
    output line_addr_t   [           1:0]              lkf_line_o,
    input  logic         [           1:0]              lkf_match_i,
    input  logic         [           1:0]              lkf_idx_i,
    input  logic         [           1:0]              lkf_ready_i,
    input  logic         [           1:0][       63:0] lkf_data_i,
    input  logic         [           1:0]              lkf_err_i,
    output logic         [IC_NUM_LFB-1:0]              hold_o,
    output logic                                       pf_load_o,
    output cl_addr_t                                   pf_cl_o,
    input  logic                                       pf_busy_i,
    input  logic                                       fill_busy_i,
    // Parity event (to the registers and the ECC status)
    output logic                                       perr_o,
    output logic         [           2:0]              perr_n_o,
    output logic                                       perr_pulse_o,
    output logic                                       perr_tag_o,
    output logic                                       perr_way_o,
    output cl_addr_t                                   perr_cl_o,
    // Events
    output logic                                       evt_hit_o,
    output logic                                       evt_miss_cycle_o
);


  function automatic od_cfg_t cfg_with(int unsigned n);
    od_cfg_t c;
    c                     = OD_CFG_SENSOR_HUB;
    c.axim_rd_outstanding = n;
    return c;
  endfunction

  localparam od_cfg_t Cfg = cfg_with(Outstanding);

  od_icache_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (req_i),
      .req_ready_o     (req_ready_o),
      .kill_i          (kill_i),
      .rsp_o           (rsp_o),
      .ctl_i           (ctl_i),
      .nc_i            (nc_i),
      .p1_req_i        (p1_req_i),
      .slot_free_o     (slot_free_o),
      .lk_rd_o         (lk_rd_o),
      .lk_sp_o         (lk_sp_o),
      .tag_cur_i       (tag_cur_i),
      .tag_cur_perr_i  (tag_cur_perr_i),
      .tag_nxt_i       (tag_nxt_i),
      .tag_nxt_perr_i  (tag_nxt_perr_i),
      .dat_a_i         (dat_a_i),
      .dat_a_perr_i    (dat_a_perr_i),
      .dat_b_i         (dat_b_i),
      .dat_b_perr_i    (dat_b_perr_i),
      .valid_i         (valid_i),
      .perr_inv_o      (perr_inv_o),
      .perr_set_o      (perr_set_o),
      .pf_perr_i       (pf_perr_i),
      .pf_perr_set_i   (pf_perr_set_i),
      .lru_upd_o       (lru_upd_o),
      .lru_set_o       (lru_set_o),
      .lru_way_o       (lru_way_o),
      .alloc_ok_i      (alloc_ok_i),
      .alloc_o         (alloc_o),
      .alloc_line_o    (alloc_line_o),
      .byp_valid_o     (byp_valid_o),
      .byp_line_o      (byp_line_o),
      .byp_taken_i     (byp_taken_i),
      .byp_beat_i      (byp_beat_i),
      .lkf_line_o      (lkf_line_o),
      .lkf_match_i     (lkf_match_i),
      .lkf_idx_i       (lkf_idx_i),
      .lkf_ready_i     (lkf_ready_i),
      .lkf_data_i      (lkf_data_i),
      .lkf_err_i       (lkf_err_i),
      .hold_o          (hold_o),
      .pf_load_o       (pf_load_o),
      .pf_cl_o         (pf_cl_o),
      .pf_busy_i       (pf_busy_i),
      .fill_busy_i     (fill_busy_i),
      .perr_o          (perr_o),
      .perr_n_o        (perr_n_o),
      .perr_pulse_o    (perr_pulse_o),
      .perr_tag_o      (perr_tag_o),
      .perr_way_o      (perr_way_o),
      .perr_cl_o       (perr_cl_o),
      .evt_hit_o       (evt_hit_o),
      .evt_miss_cycle_o(evt_miss_cycle_o)
  );

endmodule
