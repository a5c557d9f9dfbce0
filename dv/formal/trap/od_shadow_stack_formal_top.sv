// od_shadow_stack_formal_top: formal harness of od_shadow_stack. Every input is free (chosen by
// the solver in every cycle); the checker bound by od_shadow_stack_bind.sv holds the model, the
// environment assumptions and the assertions. Depth sets shadow_depth of the npu-control
// configuration (od_shadow_stack.sby runs the shipped depths 2 and 4 and the extremes 1 and 15).
module od_shadow_stack_formal_top
  import od_trap_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Hardware operations
    input  logic                                  push_i,
    input  od_ss_entry_t                          push_entry_i,
    input  logic                                  pop_i,
    input  logic                                  upd_id_i,
    input  od_irq_pkg::irq_id_t                   upd_id_val_i,
    // Software commands, staging entry and window
    input  logic                                  spill_i,
    input  logic                                  fill_i,
    input  logic                                  stg_we_i,
    input  ss_idx_t                               stg_idx_i,
    input  od_pkg::word_t                         stg_wdata_i,
    input  ss_idx_t                               win_idx_i,
    output od_pkg::word_t                         win_rdata_o,
    // State
    output od_ss_entry_t                          top_o,
    output logic                                  empty_o,
    output logic                                  full_o,
    output logic                [SSCTL_CNT_W-1:0] count_o,
    output logic                [SSCTL_SPL_W-1:0] spilled_o
);

  function automatic od_pkg::od_cfg_t cfg_with(int unsigned n);
    od_pkg::od_cfg_t c;
    c              = od_pkg::OD_CFG_NPU_CONTROL;
    c.shadow_depth = n;
    return c;
  endfunction

  od_shadow_stack #(
      .Cfg(cfg_with(Depth))
  ) u_ss (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_entry_i(push_entry_i),
      .pop_i       (pop_i),
      .upd_id_i    (upd_id_i),
      .upd_id_val_i(upd_id_val_i),
      .spill_i     (spill_i),
      .fill_i      (fill_i),
      .stg_we_i    (stg_we_i),
      .stg_idx_i   (stg_idx_i),
      .stg_wdata_i (stg_wdata_i),
      .win_idx_i   (win_idx_i),
      .win_rdata_o (win_rdata_o),
      .top_o       (top_o),
      .empty_o     (empty_o),
      .full_o      (full_o),
      .count_o     (count_o),
      .spilled_o   (spilled_o)
  );

endmodule
