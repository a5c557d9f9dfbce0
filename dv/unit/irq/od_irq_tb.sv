// od_irq_tb: top of the interrupt-controller unit testbench (doc/irq.rst, Unit testbench).
// od_irq_ctrl in the npu-control configuration, or sensor-hub with +define+OD_CFG_SENSOR,
// connected to od_irq_if; +list prints the test names, +test=<name> runs one.
module od_irq_tb;
  import od_pkg::*;
  import od_irq_pkg::*;
  import od_irq_tb_pkg::*;

`ifdef OD_CFG_SENSOR
  localparam od_cfg_t Cfg = OD_CFG_SENSOR_HUB;
  localparam string CfgName = "sensor";
`else
  localparam od_cfg_t Cfg = OD_CFG_NPU_CONTROL;
  localparam string CfgName = "npu";
`endif

  logic clk;

  od_irq_if ifc (.clk(clk));

  od_irq_ctrl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (ifc.rst_n),
      .irq_i         (ifc.irq[Cfg.irq_sources-1:0]),
      .bus_err_i     (ifc.bus_err),
      .bus_err_addr_i(ifc.bus_err_addr),
      .bus_err_o     (ifc.bus_err_o),
      .reg_req_i     (ifc.reg_req),
      .reg_rsp_o     (ifc.reg_rsp),
      .level_i       (ifc.level),
      .thresh_i      (ifc.thresh),
      .msie_i        (ifc.msie),
      .mtie_i        (ifc.mtie),
      .meie_i        (ifc.meie),
      .cand_valid_o  (ifc.cand_valid),
      .cand_id_o     (ifc.cand_id),
      .cand_prio_o   (ifc.cand_prio),
      .irq_req_o     (ifc.irq_req),
      .claim_i       (ifc.claim),
      .claim_id_i    (ifc.claim_id),
      .complete_i    (ifc.complete),
      .complete_id_i (ifc.complete_id),
      .msip_o        (ifc.msip),
      .mtip_o        (ifc.mtip),
      .meip_o        (ifc.meip),
      .tcm_limit_wr_o(ifc.limit_wr),
      .tcm_limit_i   (ifc.limit),
      // ECC registers and status (od_tcm_ecc) are not part of this bench: read data 0, no error
      .ecc_rdata_i   ('0),
      .ecc_ce_i      (1'b0),
      .ecc_ue_i      (1'b0),
      // Instruction cache registers (od_icache) are not part of this bench: no offset mapped
      .ic_mapped_i   (1'b0),
      .ic_rdata_i    ('0),
      // Trace registers (od_trace) are not part of this bench: read data 0, no RAM data
      .trc_rdata_i   ('0),
      .trc_late_i    (1'b0),
      .trc_late_rdata_i('0)
  );

  // Stand-in for the ITCM arbiter's limit register (doc/tcm.rst: reset 10, loaded by the write)
  always_ff @(posedge clk or negedge ifc.rst_n) begin
    if (!ifc.rst_n) begin
      ifc.limit <= od_tcm_pkg::STARVE_LIMIT_RST;
    end else if (ifc.limit_wr.we) begin
      ifc.limit <= ifc.limit_wr.limit;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    od_irq_cfg  cfg;
    od_irq_test test;
    string      name;
    if ($test$plusargs("list")) begin
      for (int unsigned i = 0; od_irq_cfg::list(i) != ""; i++) begin
        $display("TEST %s", od_irq_cfg::list(i));
      end
      $finish;
    end
    if (!$value$plusargs("test=%s", name)) name = "mixed";
    cfg = new();
    if (!cfg.set(name)) begin
      $display("TEST FAILED: unknown test %s", name);
      $finish;
    end
    test = new(ifc, cfg, CfgName, Cfg.irq_sources, Cfg.shadow_depth, Cfg.periph_base,
               Cfg.periph_bytes);
    test.model.trc_ram_bytes = Cfg.trace_ram_bytes;
    test.run();
    $finish;
  end
endmodule
