// od_biu_tb: unit testbench top of the bus interface unit: od_biu in the configuration of
// od_biu_tb_types_pkg with its ports on od_biu_if, driven and checked by the classes of
// od_biu_tb_pkg (AXI slave memory model, fetch requester, load-store side, error model, debug
// requester).
// +test=NAME selects a test of od_biu_cfg (+list prints them). Prints "RESULT: PASS" or
// "RESULT: FAIL".
module od_biu_tb;
  import od_biu_tb_types_pkg::*;
  import od_biu_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  od_biu_if u_if (.clk_i(clk));

  od_biu #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (u_if.rst_ni),
    .line_req_i      (u_if.line_req),
    .line_req_ready_o(u_if.line_req_ready),
    .line_rsp_o      (u_if.line_rsp),
    .ld_req_i        (u_if.ld_req),
    .ld_gnt_o        (u_if.ld_gnt),
    .ld_rsp_o        (u_if.ld_rsp),
    .ld_overlap_o    (u_if.ld_overlap),
    .st_req_i        (u_if.st_req),
    .st_gnt_o        (u_if.st_gnt),
    .wr_idle_o       (u_if.wr_idle),
    .wr_err_o        (u_if.wr_err),
    .wr_err_addr_o   (u_if.wr_err_addr),
    .dbg_req_i       (u_if.dbg_req),
    .dbg_gnt_o       (u_if.dbg_gnt),
    .dbg_rsp_o       (u_if.dbg_rsp),
    .axi_req_o       (u_if.axi_req),
    .axi_rsp_i       (u_if.axi_rsp)
  );

  initial begin
    string       name;
    string       names[$];
    od_biu_cfg   cfg;
    od_biu_test  test;
    bit          ok;
    ok = 1'b0;
    if ($test$plusargs("list")) begin
      od_biu_cfg::names(names);
      foreach (names[i]) $display("TEST %s", names[i]);
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) name = "";
    cfg = od_biu_cfg::by_name(name);
    if (cfg == null) begin
      $display("FAIL unknown test '%s'", name);
    end else begin
      u_if.rst_ni = 1'b0;
      test = new(u_if, cfg);
      test.run();
      ok = test.report();
    end
    $display("RESULT: %s %s/%s", ok ? "PASS" : "FAIL", Variant, name);
    $finish;
  end
endmodule
