// od_tb_ic_probe.svh: the instruction-cache probes of the top-level test bench, included in
// tb_top, for the cache's covergroups (od_ic_coverage). Read only; each probe connects a port of
// a unit (the port names of doc/icache.rst, Interfaces and Integration in od_dsp_top):
//   dut.u_icache          od_icache: events, fill port, CSR writes, FENCE.I,
//                         debug inspection, debug write (its grant), route_en_o
//   dut.u_icache.u_regs   od_icache_regs: ctl_o (ALLOC, LOCK), the parity events it counts
//   dut.u_icache.u_ctrl   od_icache_ctrl pf_load_o: a next-line prefetch is decided
//   dut.u_icache.u_state  od_icache_state pf_load_o: an odicpf probe found a line to load
//   dut.u_icache_port     od_icache_port: fetch's uncached reads that the BIU takes
  assign tb_if.ic_hit        = dut.u_icache.evt_o.hit;
  assign tb_if.ic_miss       = dut.u_icache.evt_o.miss;
  assign tb_if.ic_prefetch   = dut.u_icache.evt_o.prefetch;
  assign tb_if.ic_nl_pf      = dut.u_icache.u_ctrl.pf_load_o;
  assign tb_if.ic_cmd_pf     = dut.u_icache.u_state.pf_load_o;
  assign tb_if.ic_bypass     = dut.u_icache_port.unc_req_i.valid & dut.u_icache_port.unc_ready_o;
  assign tb_if.ic_en         = dut.u_icache.route_en_o;
  assign tb_if.ic_alloc      = dut.u_icache.u_regs.ctl_o.alloc;
  assign tb_if.ic_lock       = dut.u_icache.u_regs.ctl_o.lock;
  assign tb_if.ic_fill_take  = dut.u_icache.fill_req_o.valid & dut.u_icache.fill_ready_i;
  assign tb_if.ic_fill_burst = dut.u_icache.fill_req_o.burst;
  assign tb_if.ic_fill_beat  = dut.u_icache.fill_rsp_i.valid;
  assign tb_if.ic_fill_err   = dut.u_icache.fill_rsp_i.valid & dut.u_icache.fill_rsp_i.err;
  assign tb_if.ic_perr       = dut.u_icache.u_regs.perr_i;
  assign tb_if.ic_perr_tag   = dut.u_icache.u_regs.perr_tag_i;
  assign tb_if.ic_csr_we     = dut.u_icache.csr_wr_i.we;
  assign tb_if.ic_csr_addr   = dut.u_icache.csr_wr_i.addr;
  assign tb_if.ic_fencei     = dut.u_icache.fencei_i;
  assign tb_if.ic_dbg_rd     = dut.u_icache.dbg_rd_i.valid;
  assign tb_if.ic_dbg_inval  = dut.u_icache.dbg_wr_i;
