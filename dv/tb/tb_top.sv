// tb_top: top level of the Omaha-DSP core-complex test bench.
// Core clock 400 MHz and debug clock 100 MHz, asynchronous to each other (the debug period is
// 10.002 ns and starts with an offset, so the phase drifts). The AXI and APB ports and the
// interrupt inputs are held idle. The test named by +test= (dv/tests) drives the resets and
// runs the program; the simulation exits non-zero when the test fails.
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

  initial begin
    dbg_clk = 1'b0;
    #0.37ns;
    forever #5.001ns dbg_clk = ~dbg_clk;
  end

  od_tb_if          tb_if (
    .clk    (clk),
    .dbg_clk(dbg_clk)
  );
  od_tb_backdoor_if bd ();

  // Idle bus ports: no master response, no slave request, no APB access, no interrupt
  od_axi_pkg::mst_req_t       axim_req;
  od_axi_pkg::mst_rsp_t       axim_rsp;
  od_axi_pkg::slv_req_t       axis_req;
  od_axi_pkg::slv_rsp_t       axis_rsp;
  od_apb_pkg::apb_req_t       apb_req;
  od_apb_pkg::apb_rsp_t       apb_rsp;
  logic [Cfg.irq_sources-1:0] irq;

  assign axim_rsp = '0;
  assign axis_req = '0;
  assign apb_req  = '0;
  assign irq      = '0;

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
    .axim_req_o (axim_req),
    .axim_rsp_i (axim_rsp),
    .axis_req_i (axis_req),
    .axis_rsp_o (axis_rsp),
    .apb_req_i  (apb_req),
    .apb_rsp_o  (apb_rsp),
    .irq_i      (irq),
    .sleep_o    (tb_if.sleep),
    .halted_o   (tb_if.halted),
    .bus_err_o  (tb_if.bus_err),
    .retire_o   (tb_if.retire)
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
    test = od_test_pkg::od_test_factory::create(cfg, tb_if, backdoor);
    test.run();
    if (!test.passed()) $fatal(1, "test %s failed", cfg.test_name);
    $finish;
  end

endmodule
