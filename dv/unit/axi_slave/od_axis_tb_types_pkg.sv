// od_axis_tb_types_pkg: configuration under test of the AXI-slave testbench, chosen at build
// time: OD_TB_SENSOR selects sensor-hub, OD_TB_SMALL a legal non-shipped configuration with TCMs
// smaller than a 4 KB page and three outstanding bursts (bursts that leave a TCM, a B buffer
// whose size is not a power of two), else npu-control. Geometry follows doc/tcm.rst.
package od_axis_tb_types_pkg;
`ifdef OD_TB_SENSOR
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_SENSOR_HUB;
  localparam string Variant = "sensor";
`elsif OD_TB_SMALL
  localparam od_pkg::od_cfg_t Cfg = '{
      itcm_bytes: 32'd2048,
      xdtcm_bytes: 32'd1024,
      ydtcm_bytes: 32'd2048,
      itcm_base: 32'h0000_0000,
      xdtcm_base: 32'h0002_0000,
      ydtcm_base: 32'h0003_0000,
      periph_base: 32'h0004_0000,
      periph_bytes: 32'd65536,
      lb_lines: 32'd8,
      lb_ways: 32'd2,
      btb_entries: 32'd8,
      bht_entries: 32'd64,
      ras_entries: 32'd2,
      irq_sources: 32'd16,
      shadow_depth: 32'd2,
      pmp_regions: 32'd4,
      num_breakpoints: 32'd2,
      num_watchpoints: 32'd1,
      axim_rd_outstanding: 32'd2,
      axim_wr_outstanding: 32'd2,
      axis_outstanding: 32'd3,
      fq_lines: 32'd4,
      sb_entries: 32'd4,
      ecc_en: 1'b1,
      icache_bytes: 32'd4096,
      icache_ways: 32'd2,
      trace_ram_bytes: 32'd1024,
      cmac_en: 1'b1,
      bf16_en: 1'b1
  };
  localparam string Variant = "small";
`else
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL;
  localparam string Variant = "npu";
`endif

  localparam int unsigned NB = od_tcm_pkg::TCM_NUM_BANKS;
  localparam int unsigned NumTcm = 3;  // 0 ITCM, 1 X DTCM, 2 Y DTCM (od_tcm_pkg::od_tcm_e)
  localparam int unsigned NOut = Cfg.axis_outstanding;

  typedef od_axi_pkg::slv_req_t axi_req_t;
  typedef od_axi_pkg::slv_rsp_t axi_rsp_t;
  typedef od_tcm_pkg::od_itcm_req_t itcm_req_t;
  typedef od_tcm_pkg::od_itcm_rsp_t itcm_rsp_t;
  typedef od_tcm_pkg::od_dtcm_req_t dtcm_req_t;
  typedef od_tcm_pkg::od_dtcm_rsp_t dtcm_rsp_t;

  function automatic int unsigned tcm_size(int unsigned t);
    return (t == 0) ? Cfg.itcm_bytes : (t == 1) ? Cfg.xdtcm_bytes : Cfg.ydtcm_bytes;
  endfunction

  function automatic bit [31:0] tcm_base(int unsigned t);
    return (t == 0) ? Cfg.itcm_base : (t == 1) ? Cfg.xdtcm_base : Cfg.ydtcm_base;
  endfunction

  // Bank word bytes (ITCM 8, DTCM 4); bank = offset bit log2(word bytes)
  function automatic int unsigned word_bytes(int unsigned t);
    return (t == 0) ? 8 : 4;
  endfunction

  // Words per bank
  function automatic int unsigned bank_words(int unsigned t);
    return tcm_size(t) / (NB * word_bytes(t));
  endfunction
endpackage
