// od_pmp_tb: top of the PMP unit testbench (doc/pmp.rst, Verification). od_pmp in the
// npu-control configuration, or sensor-hub with +define+OD_CFG_SENSOR, connected to od_pmp_if;
// +list prints the test names, +test=<name> runs one, +seed=<name> names the stimulus seed.
module od_pmp_tb;
  import od_pkg::*;
  import od_pmp_tb_pkg::*;

`ifdef OD_CFG_SENSOR
  localparam od_cfg_t Cfg = OD_CFG_SENSOR_HUB;
  localparam string CfgName = "sensor";
`else
  localparam od_cfg_t Cfg = OD_CFG_NPU_CONTROL;
  localparam string CfgName = "npu";
`endif

  logic clk;

  od_pmp_if ifc (.clk(clk));

  od_pmp #(
      .Cfg    (Cfg),
      .NumData(2)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (ifc.rst_n),
      .csr_rd_req_i (ifc.csr_rd_req),
      .csr_rd_rsp_o (ifc.csr_rd_rsp),
      .csr_wr_i     (ifc.csr_wr),
      .priv_i       (ifc.priv),
      .fetch_priv_i (ifc.priv),
      .fetch_req_i  (ifc.fetch_req),
      .fetch_allow_o(ifc.fetch_allow),
      .data_req_i   (ifc.data_req),
      .data_allow_o (ifc.data_allow)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    od_pmp_cfg  prof;
    od_pmp_test test;
    string      name;
    string      seed;
    if ($test$plusargs("list")) begin
      for (int unsigned i = 0; od_pmp_cfg::list(i) != ""; i++) begin
        $display("TEST %s", od_pmp_cfg::list(i));
      end
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) name = "mixed";
    if (!$value$plusargs("seed=%s", seed)) seed = name;
    prof = new();
    if (!prof.set(name)) begin
      $display("FAIL unknown test %s", name);
      $finish;
    end
    test = new(ifc, prof, CfgName, Cfg.pmp_regions, seed);
    test.run();
    $finish;
  end
endmodule
