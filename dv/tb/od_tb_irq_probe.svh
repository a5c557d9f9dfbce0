// od_tb_irq_probe.svh: the interrupt probes of the top-level test bench, included in tb_top.
// This file and od_tb_backdoor_if.sv are the only test-bench files that name design instances
// for the interrupt tests. Every probe is read only and connects a port of a unit (the port
// names are those of the unit's specification page):
//   dut.u_irq             od_irq_ctrl (doc/irq.rst, od_irq_ctrl ports and Trap unit interface)
//   dut.u_irq.u_sync.q_o  the synchronized external inputs, s(t) of doc/irq.rst
//   dut.u_core.u_cs.u_trap     od_trap (doc/trap.rst, od_trap and Core hooks)
//   dut.u_core.u_cs.u_csr      od_csr (mstatus_mie_o, priv_o)
//   dut.u_core.u_front.u_align    od_align bundle_o (doc/align.rst): the D stage
//   dut.sb_full, dut.i_drain_req   store buffer full and its ITCM drain request (od_dsp_top)
// The probes are compiled when OD_TB_IRQ_PROBES is defined (dv/dv.mk defines it when the top
// level has the interrupt controller and the trap unit its interrupt hooks); without them every
// probe reads 0, irq_probes is 0 and the interrupt agent fails every test that asks for
// interrupts (a check that cannot run fails).
`ifdef OD_TB_IRQ_PROBES
  assign tb_if.irq_probes       = 1'b1;
  assign tb_if.irq_rst_n        = dut.u_irq.rst_ni;
  assign tb_if.irq_sync         = 64'(dut.u_irq.u_sync.q_o);
  assign tb_if.irq_level        = dut.u_irq.level_i;
  assign tb_if.irq_thresh       = dut.u_irq.thresh_i;
  assign tb_if.irq_msie         = dut.u_irq.msie_i;
  assign tb_if.irq_mtie         = dut.u_irq.mtie_i;
  assign tb_if.irq_meie         = dut.u_irq.meie_i;
  assign tb_if.irq_cand_valid   = dut.u_irq.cand_valid_o;
  assign tb_if.irq_cand_id      = dut.u_irq.cand_id_o;
  assign tb_if.irq_cand_prio    = dut.u_irq.cand_prio_o;
  assign tb_if.irq_req          = dut.u_irq.irq_req_o;
  assign tb_if.irq_claim        = dut.u_irq.claim_i;
  assign tb_if.irq_claim_id     = dut.u_irq.claim_id_i;
  assign tb_if.irq_complete     = dut.u_irq.complete_i;
  assign tb_if.irq_complete_id  = dut.u_irq.complete_id_i;
  assign tb_if.irq_msip         = dut.u_irq.msip_o;
  assign tb_if.irq_mtip         = dut.u_irq.mtip_o;
  assign tb_if.irq_meip         = dut.u_irq.meip_o;
  assign tb_if.irq_berr_in      = dut.u_irq.bus_err_i;
  assign tb_if.irq_berr_addr    = dut.u_irq.bus_err_addr_i;
  assign tb_if.irq_ecc_rdata    = dut.u_irq.ecc_rdata_i;
  assign tb_if.irq_ecc_ce       = dut.u_irq.ecc_ce_i;
  assign tb_if.irq_ecc_ue       = dut.u_irq.ecc_ue_i;
  assign tb_if.irq_berr_out     = dut.u_irq.bus_err_o;
  assign tb_if.irq_reg_valid    = dut.u_irq.reg_req_i.valid;
  assign tb_if.irq_reg_we       = dut.u_irq.reg_req_i.we;
  assign tb_if.irq_reg_addr     = 32'(dut.u_irq.reg_req_i.addr);
  assign tb_if.irq_reg_be       = dut.u_irq.reg_req_i.be;
  assign tb_if.irq_reg_wdata    = dut.u_irq.reg_req_i.wdata;
  assign tb_if.irq_rsp_valid    = dut.u_irq.reg_rsp_o.valid;
  assign tb_if.irq_rsp_rdata    = dut.u_irq.reg_rsp_o.rdata;
  assign tb_if.irq_rsp_err      = dut.u_irq.reg_rsp_o.err;

  assign tb_if.trap_kill        = dut.u_core.u_cs.u_trap.irq_kill_o;
  assign tb_if.trap_hold        = dut.u_core.u_cs.u_trap.issue_hold_o;
  assign tb_if.trap_mark        = dut.u_core.u_cs.u_trap.intr_mark_o;
  assign tb_if.trap_mark_ovf    = dut.u_core.u_cs.u_trap.intr_ovf_o;
  assign tb_if.trap_chain       = dut.u_core.u_cs.u_trap.mret_chain_o;
  assign tb_if.trap_vec_done    = dut.u_core.u_cs.u_trap.vec_done_i;
  assign tb_if.trap_exc         = dut.u_core.u_cs.u_trap.trap_req_i.exc;
  assign tb_if.trap_mret        = dut.u_core.u_cs.u_trap.trap_req_i.mret;
  assign tb_if.trap_wfi         = dut.u_core.u_cs.u_trap.trap_req_i.wfi;
  assign tb_if.trap_serial      = dut.u_core.u_cs.u_trap.serial_e2w_i;
  assign tb_if.trap_redir_valid = dut.u_core.u_cs.u_trap.redirect_o.valid;
  assign tb_if.trap_redir_cause = 3'(dut.u_core.u_cs.u_trap.redirect_o.cause);
  assign tb_if.trap_redir_pc    = dut.u_core.u_cs.u_trap.redirect_o.pc;
  assign tb_if.csr_mie          = dut.u_core.u_cs.u_csr.mstatus_mie_o;
  assign tb_if.csr_priv         = dut.u_core.u_cs.u_csr.priv_o;

  for (genvar s = 0; s < 2; s++) begin : g_d_probe
    assign tb_if.d_valid[s]    = dut.u_core.u_front.u_align.bundle_o[s].valid;
    assign tb_if.d_pc[s]       = dut.u_core.u_front.u_align.bundle_o[s].pc;
    assign tb_if.d_loop_end[s] = |dut.u_core.u_front.u_align.bundle_o[s].loop_end;
  end
  assign tb_if.sb_full       = dut.sb_full;
  assign tb_if.sb_itcm_drain = dut.i_drain_req.valid;
`else
  assign tb_if.irq_probes       = 1'b0;
  assign tb_if.irq_rst_n        = 1'b0;
  assign tb_if.irq_sync         = '0;
  assign tb_if.irq_level        = '0;
  assign tb_if.irq_thresh       = '0;
  assign tb_if.irq_msie         = 1'b0;
  assign tb_if.irq_mtie         = 1'b0;
  assign tb_if.irq_meie         = 1'b0;
  assign tb_if.irq_cand_valid   = 1'b0;
  assign tb_if.irq_cand_id      = '0;
  assign tb_if.irq_cand_prio    = '0;
  assign tb_if.irq_req          = 1'b0;
  assign tb_if.irq_claim        = 1'b0;
  assign tb_if.irq_claim_id     = '0;
  assign tb_if.irq_complete     = 1'b0;
  assign tb_if.irq_complete_id  = '0;
  assign tb_if.irq_msip         = 1'b0;
  assign tb_if.irq_mtip         = 1'b0;
  assign tb_if.irq_meip         = 1'b0;
  assign tb_if.irq_berr_in      = 1'b0;
  assign tb_if.irq_berr_addr    = '0;
  assign tb_if.irq_ecc_rdata    = '0;
  assign tb_if.irq_ecc_ce       = 1'b0;
  assign tb_if.irq_ecc_ue       = 1'b0;
  assign tb_if.irq_berr_out     = 1'b0;
  assign tb_if.irq_reg_valid    = 1'b0;
  assign tb_if.irq_reg_we       = 1'b0;
  assign tb_if.irq_reg_addr     = '0;
  assign tb_if.irq_reg_be       = '0;
  assign tb_if.irq_reg_wdata    = '0;
  assign tb_if.irq_rsp_valid    = 1'b0;
  assign tb_if.irq_rsp_rdata    = '0;
  assign tb_if.irq_rsp_err      = 1'b0;
  assign tb_if.trap_kill        = 1'b0;
  assign tb_if.trap_hold        = 1'b0;
  assign tb_if.trap_mark        = 1'b0;
  assign tb_if.trap_mark_ovf    = 1'b0;
  assign tb_if.trap_chain       = 1'b0;
  assign tb_if.trap_vec_done    = 1'b0;
  assign tb_if.trap_exc         = 1'b0;
  assign tb_if.trap_mret        = 1'b0;
  assign tb_if.trap_wfi         = 1'b0;
  assign tb_if.trap_serial      = 1'b0;
  assign tb_if.trap_redir_valid = 1'b0;
  assign tb_if.trap_redir_cause = '0;
  assign tb_if.trap_redir_pc    = '0;
  assign tb_if.csr_mie          = 1'b0;
  assign tb_if.csr_priv         = '0;
  assign tb_if.d_valid          = '0;
  assign tb_if.d_pc             = '0;
  assign tb_if.d_loop_end       = '0;
  assign tb_if.sb_full          = 1'b0;
  assign tb_if.sb_itcm_drain    = 1'b0;
`endif
