// od_ic_tb: unit testbench top of the instruction cache od_icache, in the configuration that
// od_ic_tb_types_pkg selects (npu-control, or sensor-hub with +define+OD_IC_SENSOR).
// +test=NAME runs one named seed of od_ic_cfg; +list prints the test names. Prints
// "RESULT: PASS name" or "RESULT: FAIL name". Clock period 10 time units; inputs change one unit
// after the rising edge, outputs are compared two units later. The design's assertions are on
// (--assert); the properties below restate port rules of doc/icache.rst (Interfaces).
module od_ic_tb;
  import od_ic_tb_types_pkg::*;
  import od_ic_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  od_ic_if u_if (.clk_i(clk));

  od_pkg::od_ic_req_t     req;
  od_pkg::od_ic_rsp_t     rsp;
  od_pkg::od_line_req_t   fill_req;
  od_pkg::od_line_rsp_t   fill_rsp;
  od_pkg::od_csr_rd_req_t csr_rd_req;
  od_pkg::od_csr_rd_rsp_t csr_rd_rsp;
  od_pkg::od_csr_wr_t     csr_wr;
  od_irq_pkg::od_reg_req_t reg_req;
  logic                    reg_mapped;
  logic [31:0]             reg_rdata;
  logic                    reg_rvalid_q;
  logic                    reg_err_q;
  logic [31:0]             reg_rdata_q;
  od_icache_pkg::od_ic_dbg_req_t dbg_req;
  od_icache_pkg::od_ic_dbg_rsp_t dbg_rsp;
  od_icache_pkg::od_ic_evt_t     evt;

  always_comb begin
    req.valid        = u_if.req_valid;
    req.addr         = u_if.req_addr;
    req.pair         = u_if.req_pair;
    fill_rsp.valid   = u_if.beat_valid;
    fill_rsp.data    = u_if.beat_data;
    fill_rsp.err     = u_if.beat_err;
    csr_rd_req.re    = u_if.csr_re;
    csr_rd_req.addr  = u_if.csr_raddr;
    csr_wr.we        = u_if.csr_we;
    csr_wr.addr      = u_if.csr_waddr;
    csr_wr.wdata     = u_if.csr_wdata;
    reg_req.valid    = u_if.reg_valid;
    reg_req.we       = u_if.reg_we;
    reg_req.addr     = u_if.reg_addr;
    reg_req.be       = u_if.reg_be;
    reg_req.wdata    = u_if.reg_wdata;
    dbg_req.valid    = u_if.dbg_valid;
    dbg_req.way      = u_if.dbg_way;
    dbg_req.set      = u_if.dbg_set;
    dbg_req.line     = u_if.dbg_line;
  end

  assign u_if.rsp_valid  = rsp.valid;
  assign u_if.rsp_data   = rsp.data;
  assign u_if.rsp_err    = rsp.err;
  assign u_if.rsp_data2  = rsp.data2;
  assign u_if.rsp_err2   = rsp.err2;
  assign u_if.fill_valid = fill_req.valid;
  assign u_if.fill_addr  = fill_req.addr;
  assign u_if.fill_burst = fill_req.burst;
  assign u_if.csr_hit    = csr_rd_rsp.hit;
  assign u_if.csr_rdata  = csr_rd_rsp.rdata;
  // The register port answers combinationally (reg_mapped_o, reg_rdata_o); the interrupt
  // controller's decode registers the answer: the bench does the same (valid, rdata, err = not
  // mapped, in the next cycle), as od_reg_rsp_t
  always_ff @(posedge clk or negedge u_if.rst_ni) begin
    if (!u_if.rst_ni) begin
      reg_rvalid_q <= 1'b0;
      reg_err_q    <= 1'b0;
      reg_rdata_q  <= '0;
    end else begin
      reg_rvalid_q <= reg_req.valid;
      reg_err_q    <= reg_req.valid && !reg_mapped;
      reg_rdata_q  <= (reg_req.valid && !reg_req.we && reg_mapped) ? reg_rdata : '0;
    end
  end
  assign u_if.reg_rvalid = reg_rvalid_q;
  assign u_if.reg_rdata  = reg_rdata_q;
  assign u_if.reg_err    = reg_err_q;
  // Inspection answer in the formats of IC_TAG, IC_DLO, IC_DHI, IC_DPAR (doc/icache.rst)
  assign u_if.dbg_rvalid = dbg_rsp.valid;
  assign u_if.dbg_tag    = {dbg_rsp.line, dbg_rsp.tag_par, dbg_rsp.tag_perr, dbg_rsp.locked,
                            dbg_rsp.lru, dbg_rsp.v};
  assign u_if.dbg_dlo    = dbg_rsp.data[31:0];
  assign u_if.dbg_dhi    = dbg_rsp.data[63:32];
  assign u_if.dbg_dpar   = {dbg_rsp.dperr, dbg_rsp.dpar};
  assign u_if.evt        = {evt.prefetch, evt.miss_cycle, evt.miss, evt.hit};

  od_icache #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (u_if.rst_ni),
    .req_i           (req),
    .req_ready_o     (u_if.req_ready),
    .kill_i          (u_if.kill),
    .rsp_o           (rsp),
    .fill_req_o      (fill_req),
    .fill_ready_i    (u_if.fill_ready),
    .fill_rsp_i      (fill_rsp),
    .fencei_i        (u_if.fencei),
    .csr_rd_i        (csr_rd_req),
    .csr_rd_o        (csr_rd_rsp),
    .csr_wr_i        (csr_wr),
    .reg_req_i       (reg_req),
    .reg_mapped_o    (reg_mapped),
    .reg_rdata_o     (reg_rdata),
    .dbg_rd_i        (dbg_req),
    .dbg_rd_o        (dbg_rsp),
    .dbg_wr_i        (u_if.dbg_wr),
    .dbg_wr_cl_i     (u_if.dbg_wr_addr[31:5]),
    .perr_o          (u_if.perr),
    .evt_o           (evt),
    // the class registers serve fetch at the top level; this bench sends every request
    .route_en_o      (),
    .route_nc_o      ()
  );

  initial begin
    string     name;
    string     names[$];
    od_ic_cfg  cfg;
    od_ic_test test;
    bit        ok;
    u_if.rst_ni = 1'b0;
    if ($test$plusargs("list")) begin
      od_ic_cfg::names(names);
      foreach (names[i]) $display("TEST %s", names[i]);
    end else begin
      if (!$value$plusargs("test=%s", name)) name = "";
      ok  = 1'b0;
      cfg = od_ic_cfg::by_name(name);
      if (cfg == null) begin
        $display("FAIL unknown test '%s'", name);
      end else begin
        $display("     configuration %s: %0d bytes, %0d sets, tag %0d bits, %0d reads in flight",
                 CfgName, Cfg.icache_bytes, Sets, TagW, Outst);
        test = new(u_if, cfg);
        test.run();
        ok = test.report();
      end
      $display("RESULT: %s %s/%s", ok ? "PASS" : "FAIL", CfgName, name);
    end
    $finish;
  end

  // Cycle watchdog: a seed still running after +ic_max_cycles (default 200,000; the longest seed
  // takes about 25,000) has hung: it fails
  initial begin
    int unsigned lim;
    int unsigned n;
    if (!$value$plusargs("ic_max_cycles=%d", lim)) lim = 200000;
    n = 0;
    if (!$test$plusargs("list")) begin
      forever begin
        @(posedge clk);
        n++;
        if (n > lim) begin
          $display("FAIL watchdog: still running after %0d cycles", lim);
          $display("RESULT: FAIL %s (watchdog)", CfgName);
          $finish;
        end
      end
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Port rules of doc/icache.rst (Interfaces)
  // -----------------------------------------------------------------------------------------------
  a_ready: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    u_if.req_ready
  ) else $error("req_ready_o is not 1");

  // a response is never in the cycle right after a kill for a request before the kill
  a_no_rsp_idle: assert property (
    @(posedge clk) disable iff (!u_if.rst_ni)
    (u_if.kill && !u_if.req_valid) |=> !u_if.rsp_valid
  ) else $error("a response in the cycle after a kill with no new request");

  // fill request held until taken (a single read: except in a kill cycle, where it may be
  // withdrawn): checked by od_ic_bus (an error, not a stop)
endmodule
