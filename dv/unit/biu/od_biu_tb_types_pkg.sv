// od_biu_tb_types_pkg: configuration under test of the BIU testbench, chosen at build time:
// OD_TB_SENSOR selects sensor-hub (two reads and two writes outstanding), OD_TB_MIN a legal
// configuration with one of each, OD_TB_ODD one with three reads and three writes (table pointers
// that wrap before a power of two), else npu-control (four and four). Types of the ports.
package od_biu_tb_types_pkg;
`ifdef OD_TB_SENSOR
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_SENSOR_HUB;
  localparam string Variant = "sensor";
`elsif OD_TB_MIN
  localparam od_pkg::od_cfg_t Cfg = '{
      itcm_bytes: 32'd8192,
      xdtcm_bytes: 32'd4096,
      ydtcm_bytes: 32'd4096,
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
      axim_rd_outstanding: 32'd1,
      axim_wr_outstanding: 32'd1,
      axis_outstanding: 32'd2,
      fq_lines: 32'd4,
      sb_entries: 32'd4,
      ecc_en: 1'b1,
      icache_bytes: 32'd4096,
      icache_ways: 32'd2,
      trace_ram_bytes: 32'd1024,
      cmac_en: 1'b1,
      bf16_en: 1'b1
  };
  localparam string Variant = "min";
`elsif OD_TB_ODD
  localparam od_pkg::od_cfg_t Cfg = '{
      itcm_bytes: 32'd8192,
      xdtcm_bytes: 32'd4096,
      ydtcm_bytes: 32'd4096,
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
      axim_rd_outstanding: 32'd3,
      axim_wr_outstanding: 32'd3,
      axis_outstanding: 32'd2,
      fq_lines: 32'd4,
      sb_entries: 32'd4,
      ecc_en: 1'b1,
      icache_bytes: 32'd4096,
      icache_ways: 32'd2,
      trace_ram_bytes: 32'd1024,
      cmac_en: 1'b1,
      bf16_en: 1'b1
  };
  localparam string Variant = "odd";
`else
  localparam od_pkg::od_cfg_t Cfg = od_pkg::OD_CFG_NPU_CONTROL;
  localparam string Variant = "npu";
`endif

  localparam int unsigned RdMax = Cfg.axim_rd_outstanding;
  localparam int unsigned WrMax = Cfg.axim_wr_outstanding;
  localparam int unsigned SbN = Cfg.sb_entries;

  // AXI IDs and attributes of the specification (doc/biu.rst), restated for the checks
  localparam int unsigned IdFetch = 0;
  localparam int unsigned IdLoad = 1;
  localparam int unsigned IdStore = 2;
  localparam int unsigned IdDebug = 3;

  // Address map of the testbench's AXI slave: instruction lines, data, two error windows
  localparam bit [31:0] InstrBase = 32'h8000_0000;
  localparam int unsigned InstrBytes = 65536;
  localparam bit [31:0] DataBase = 32'h9000_0000;
  localparam int unsigned DataBytes = 4096;
  localparam bit [31:0] SlvErrBase = 32'hE000_0000;  // SLVERR, nothing is written
  localparam bit [31:0] DecErrBase = 32'hF000_0000;  // DECERR, nothing is written
  localparam int unsigned ErrBytes = 256;
  // written only by the debug requester (debug accesses are not ordered with the core's)
  localparam bit [31:0] DbgBase = 32'hA000_0000;
  localparam int unsigned DbgBytes = 256;

  typedef od_axi_pkg::mst_req_t axi_req_t;
  typedef od_axi_pkg::mst_rsp_t axi_rsp_t;
  typedef od_pkg::od_line_req_t line_req_t;
  typedef od_pkg::od_line_rsp_t line_rsp_t;
  typedef od_biu_pkg::od_biu_ld_req_t ld_req_t;
  typedef od_biu_pkg::od_biu_ld_rsp_t ld_rsp_t;
  typedef od_biu_pkg::od_biu_st_req_t st_req_t;
  typedef od_dbg_pkg::od_dbg_biu_req_t dbg_req_t;
  typedef od_dbg_pkg::od_dbg_biu_rsp_t dbg_rsp_t;

  // Response the slave gives an address: 0 OKAY, 2 SLVERR, 3 DECERR
  function automatic bit [1:0] window_resp(bit [31:0] a);
    if ((a & ~32'(ErrBytes - 1)) == SlvErrBase) return 2'b10;
    if ((a & ~32'(ErrBytes - 1)) == DecErrBase) return 2'b11;
    return 2'b00;
  endfunction

  // Initial content of every byte of the slave memory (a hash of the address)
  function automatic bit [7:0] init_byte(bit [31:0] a);
    bit [31:0] h;
    h = a * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    return h[31:24] ^ h[7:0];
  endfunction
endpackage
