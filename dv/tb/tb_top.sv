// tb_top: top level of the Omaha-DSP core-complex test bench. Core clock 400 MHz; debug clock
// asynchronous to it, period +dbg_period_ps (default 10000, the 400:100 ratio) with its first
// rising edge at 1 ns + dbg_phase_ps (+dbg_phase_ps, default random from the seed, within one
// period). The AXI4 slave port is driven by the AXI master agent and the AXI4 master port answered
// by the AXI slave agent, both through od_tb_if (idle until an agent drives them); the interrupt
// inputs are driven by the interrupt agent through od_tb_if, and the APB port by the APB agent
// through od_apb_if (idle unless a debug sequence runs). The ports of the Y DTCM arbiter are
// observed (read only) for the bank probe of the AXI tests, the interrupt controller, trap unit
// and D stage for the interrupt agent (od_tb_irq_probe.svh), the debug controls at the core's
// ports for the reset-crossing checker (od_tb_dbg_probe.svh), and the instruction cache's ports
// for its coverage (od_tb_ic_probe.svh). The test named by +test= (dv/tests)
// drives the resets and runs the program; the simulation exits non-zero when the test fails.
module tb_top;
  timeunit 1ns;
  timeprecision 1ps;

  localparam od_pkg::od_cfg_t Cfg = od_tb_cfg_pkg::TB_CFG;

  logic clk;
  logic dbg_clk;

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = ~clk;
  end

  // Debug clock and the APB agent's sampling strobe (0.25 ns before every rising edge)
  longint unsigned dbg_period_ps;
  longint unsigned dbg_phase_ps;
  initial begin
    dbg_clk = 1'b0;
    dbg_period_ps = 10000;
    if (!$value$plusargs("dbg_period_ps=%d", dbg_period_ps)) dbg_period_ps = 10000;
    if (dbg_period_ps < 2000) dbg_period_ps = 2000;
    if (!$value$plusargs("dbg_phase_ps=%d", dbg_phase_ps)) begin
      dbg_phase_ps = longint'($urandom_range(32'(dbg_period_ps - 1), 0));
    end
    // the first rising edge comes after the power-up reset pulse (1 ps), like the core clock's
    $display("debug clock: period %0d ps, first rising edge at %0d ps", dbg_period_ps,
             1000 + dbg_phase_ps);
    #(real'(1000 + dbg_phase_ps) * 1ps);
    forever begin
      dbg_clk = 1'b1;
      apb_if.smp = 1'b0;
      #(real'(dbg_period_ps / 2) * 1ps);
      dbg_clk = 1'b0;
      #(real'(dbg_period_ps - dbg_period_ps / 2 - 250) * 1ps);
      apb_if.smp = 1'b1;
      #250ps;
    end
  end

  od_tb_if          tb_if (
    .clk    (clk),
    .dbg_clk(dbg_clk)
  );
  od_tb_backdoor_if bd ();
  od_apb_if         apb_if (
    .clk  (dbg_clk),
    .rst_n(tb_if.dbg_rst_n)
  );

  // Sampling strobe of the bus agents: high from 0.25 ns before each rising clock edge up to
  // the edge (od_tb_if)
  initial begin
    tb_if.smp = 1'b0;
    forever begin
      @(negedge clk);
      #1ns tb_if.smp = 1'b1;
      @(posedge clk);
      tb_if.smp = 1'b0;
    end
  end

  // Y DTCM arbiter observation (read only, ports of od_tcm_arb)
  // The Y DTCM core port has one read per bank: valid when either bank is read, the address of
  // bank 0's read when it has one (a load holding both banks holds bank 0)
  assign tb_if.y_core_valid   = dut.u_ydtcm_arb.core_req_i[0].valid |
                                dut.u_ydtcm_arb.core_req_i[1].valid;
  assign tb_if.y_core_addr    = 32'(dut.u_ydtcm_arb.core_req_i[0].valid ?
                                    dut.u_ydtcm_arb.core_req_i[0].addr :
                                    dut.u_ydtcm_arb.core_req_i[1].addr);
  assign tb_if.y_core_gnt     = dut.u_ydtcm_arb.core_gnt_o;
  assign tb_if.y_slv_valid[0] = dut.u_ydtcm_arb.slv_req_i[0].valid;
  assign tb_if.y_slv_valid[1] = dut.u_ydtcm_arb.slv_req_i[1].valid;
  assign tb_if.y_slv_gnt      = dut.u_ydtcm_arb.slv_gnt_o;
  assign tb_if.y_busy         = dut.u_ydtcm_arb.bank_busy_i;
  assign tb_if.y_force        = dut.u_ydtcm_arb.force_o;

  // Interrupt probes (one file names the design instances they read)
`include "od_tb_irq_probe.svh"
  // Debug-control probes (od_tb_dbg_probe.svh)
`include "od_tb_dbg_probe.svh"
  // Instruction-cache probes (od_tb_ic_probe.svh)
`include "od_tb_ic_probe.svh"
  // Synchronizer skew hook (od_tb_skew.svh; armed only by +sync_skew=NAME)
`include "od_tb_skew.svh"

  // APB port from the APB agent (od_apb_if). The interrupt pins come from the interrupt agent.
  od_apb_pkg::apb_req_t       apb_req;
  od_apb_pkg::apb_rsp_t       apb_rsp;
  logic [Cfg.irq_sources-1:0] irq;

  assign apb_req.paddr   = apb_if.paddr;
  assign apb_req.pprot   = apb_if.pprot;
  assign apb_req.psel    = apb_if.psel;
  assign apb_req.penable = apb_if.penable;
  assign apb_req.pwrite  = apb_if.pwrite;
  assign apb_req.pwdata  = apb_if.pwdata;
  assign apb_req.pstrb   = apb_if.pstrb;
  assign apb_if.pready   = apb_rsp.pready;
  assign apb_if.prdata   = apb_rsp.prdata;
  assign apb_if.pslverr  = apb_rsp.pslverr;
  assign irq             = tb_if.irq[Cfg.irq_sources-1:0];

  od_dsp_top #(
    .Cfg(Cfg)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (tb_if.rst_n),
    .dbg_clk_i  (dbg_clk),
    .dbg_rst_ni (tb_if.dbg_rst_n),
    .test_mode_i(1'b0),
    .boot_addr_i(tb_if.boot_addr),
    .hart_id_i  (tb_if.hart_id),
    .ecc_init_i (tb_if.ecc_init),
    .axim_req_o (tb_if.axim_req),
    .axim_rsp_i (tb_if.axim_rsp),
    .axis_req_i (tb_if.axis_req),
    .axis_rsp_o (tb_if.axis_rsp),
    .apb_req_i  (apb_req),
    .apb_rsp_o  (apb_rsp),
    .irq_i      (irq),
    .sleep_o    (tb_if.sleep),
    .halted_o   (tb_if.halted),
    .bus_err_o  (tb_if.bus_err),
    .retire_o   (tb_if.retire),
    .trace_o    (tb_if.trace),
    .trace_ready_i(tb_if.trace_ready)
  );

  initial begin
    od_env_pkg::od_tb_cfg       cfg;
    od_test_pkg::od_test_base   test;
    od_tb_backdoor_pkg::od_tb_backdoor backdoor;
    // Power-up reset: the resets are low from time 0 (od_tb_if). Verilator detects no edge at
    // time 0, so a pulse within one time step (high, then low again one delta cycle later)
    // gives every asynchronously reset flop a falling edge before the first clock edge; the
    // deferred assertions of the design only see the end of the time step, with reset low.
    #1ps;
    tb_if.rst_n = 1'b1;
    tb_if.dbg_rst_n = 1'b1;
    #0;
    tb_if.rst_n = 1'b0;
    tb_if.dbg_rst_n = 1'b0;
    cfg = new(Cfg, od_tb_cfg_pkg::TB_CFG_NAME);
    cfg.parse_plusargs();
    tb_if.boot_addr = cfg.boot_addr;
    tb_if.hart_id = cfg.hart_id;
    backdoor = new(bd);
    od_env_pkg::od_env::apb_vif = apb_if;
    test = od_test_pkg::od_test_factory::create(cfg, tb_if, backdoor);
    test.run();
    if (!test.passed()) $fatal(1, "test %s failed", cfg.test_name);
    $finish;
  end

endmodule
