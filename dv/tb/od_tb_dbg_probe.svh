// od_tb_dbg_probe.svh: the debug-control probes of the top-level test bench, included in tb_top.
// Read only. They connect the debug controls where the core takes them, the run-control and
// EBREAK ports of od_core (doc/debug.rst, od_dbg_core ports: halt_req_o, ebreak_halt_o), and the
// core's reset after its synchronizer (od_dsp_top rst_core_n, doc/integration.rst, Clocks and
// resets), for the reset-crossing checker od_dbg_rdc_checker.
  assign tb_if.dbg_core_halt_req    = dut.u_core.dbg_halt_req_i;
  assign tb_if.dbg_core_ebreak_halt = dut.u_core.dbg_ebreak_halt_i;
  assign tb_if.core_rst_n           = dut.rst_core_n;
