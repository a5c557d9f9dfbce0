// od_test_axi_errors: error responses of the AXI4 slave port (doc/axi_slave.rst) while the
// program (axi_slave_errors.S) keeps the TCM banks busy. Directed, each as a write and as a
// read: out-of-range addresses (the hole after the ITCM, AXI space), the core-local region,
// WRAP of 1, 3 and 6 beats and with an unaligned start, INCR crossing a 4 KB boundary (at the
// end of each reserved region), FIXED of 17 and 256 beats, sizes 4 and 7, burst type 3, a burst
// from the end of the X DTCM into the Y DTCM address; legal neighbours of each (INCR ending at
// a 4 KB boundary, 256-beat INCR, 16-beat WRAP and FIXED, exclusive, no strobes). Every illegal
// burst must get SLVERR on every beat (scoreboard) with all its W beats taken; after every
// illegal write the bytes it names inside the TCMs are read back through the slave and must be
// unchanged. Then random traffic with 30 % illegal bursts, random back-pressure and valid
// delays. Program regions: region 0 in Y DTCM, region 1 in ITCM (.idata), both 4 KB aligned
// at their end. The sequence must finish before the program's STOP.
class od_test_axi_errors extends od_test_axi_base;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  // One directed burst; an illegal write is followed by the read-back of its bytes
  task run_one(od_env_pkg::od_axi_txn t);
    string     why;
    bit        e;
    bit [31:0] lo_b;
    bit [31:0] hi_b;
    e = t.expect_error(cfg.dut_cfg, why);
    env.axi_mst.do_txn(t);
    $display("[%0t] %s: %s, answered %s", $time, t.sprint(),
             e ? {"expected SLVERR (", why, ")"} : "expected OKAY",
             t.write ? $sformatf("B %0d", t.bresp) : $sformatf("R %p", t.rresp));
    if (t.write && e) begin
      t.span(lo_b, hi_b);
      if (hi_b - lo_b > 4095) hi_b = lo_b + 4095;
      read_back(lo_b, hi_b);
    end
  endtask

  // The same burst as a write and as a read
  task both(bit [31:0] addr, int len, int size, bit [1:0] burst, string tag);
    run_one(mk(1'b1, addr, len, size, burst, tag));
    run_one(mk(1'b0, addr, len, size, burst, tag));
  endtask

  virtual task body_axi();
    bit                                 ok;
    od_env_pkg::od_axi_cmd              c;
    od_env_pkg::od_axi_traffic          p;
    od_env_pkg::od_axi_txn              t;
    bit [31:0]                          yb;
    bit [31:0]                          ye;
    bit [31:0]                          ib;
    bit [31:0]                          ie;
    od_pkg::od_cfg_t                    d;
    d = cfg.dut_cfg;
    get_regions(2, ok);
    if (!ok) return;
    yb = reg_base[0];
    ye = reg_base[0] + reg_size[0];
    ib = reg_base[1];
    ie = reg_base[1] + reg_size[1];
    if (ye % 4096 != 0 || ie % 4096 != 0 || reg_size[0] < 2048 || reg_size[1] < 2048) begin
      env.st.fail("test", "the reserved regions must be at least 2 KB and end at a 4 KB boundary");
      return;
    end
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_START, c, ok);
    if (!ok) return;
    env.axi_mst.drv.b_ready_pct = 100;
    env.axi_mst.drv.r_ready_pct = 100;
    // out of range and the core-local region
    both(d.itcm_base + d.itcm_bytes, 3, 3, od_axi_pkg::BURST_INCR, "hole after the ITCM");
    both(32'h8000_0000, 0, 3, od_axi_pkg::BURST_INCR, "AXI space");
    both(32'hffff_fff8, 0, 3, od_axi_pkg::BURST_INCR, "top of the address space");
    both(d.periph_base + 32'h100, 1, 3, od_axi_pkg::BURST_INCR, "core-local region");
    both(d.periph_base, 3, 2, od_axi_pkg::BURST_FIXED, "core-local region, FIXED");
    both(d.ydtcm_base - 8, 1, 3, od_axi_pkg::BURST_INCR, "X DTCM end into Y DTCM base");
    // illegal WRAP
    both(yb + 64, 0, 3, od_axi_pkg::BURST_WRAP, "WRAP of 1 beat");
    both(yb + 64, 2, 3, od_axi_pkg::BURST_WRAP, "WRAP of 3 beats");
    both(yb + 64, 5, 2, od_axi_pkg::BURST_WRAP, "WRAP of 6 beats");
    both(yb + 66, 3, 2, od_axi_pkg::BURST_WRAP, "WRAP unaligned");
    both(ib + 129, 7, 1, od_axi_pkg::BURST_WRAP, "WRAP unaligned (ITCM)");
    // 4 KB crossing
    both(ye - 16, 3, 3, od_axi_pkg::BURST_INCR, "INCR across 4 KB (Y region end)");
    both(ye - 3, 1, 2, od_axi_pkg::BURST_INCR, "unaligned INCR across 4 KB");
    both(ie - 8, 1, 3, od_axi_pkg::BURST_INCR, "INCR across 4 KB (ITCM region end)");
    both(ye - 4, 1, 2, od_axi_pkg::BURST_INCR, "narrow INCR across 4 KB");
    // FIXED too long, size, burst type
    both(yb + 256, 16, 3, od_axi_pkg::BURST_FIXED, "FIXED of 17 beats");
    both(yb + 256, 255, 3, od_axi_pkg::BURST_FIXED, "FIXED of 256 beats");
    both(yb + 512, 1, 4, od_axi_pkg::BURST_INCR, "size 4");
    both(yb + 512, 0, 7, od_axi_pkg::BURST_INCR, "size 7");
    both(yb + 512, 2, 3, 2'd3, "burst type 3");
    // legal neighbours
    both(ye - 128, 15, 3, od_axi_pkg::BURST_INCR, "INCR ending at 4 KB");
    both(ye - 2048, 255, 3, od_axi_pkg::BURST_INCR, "INCR of 256 beats");
    both(yb + 128, 15, 3, od_axi_pkg::BURST_WRAP, "WRAP of 16 beats");
    both(yb + 1024 + 3, 15, 0, od_axi_pkg::BURST_FIXED, "FIXED of 16 beats");
    both(ie - 4096 + 8, 15, 2, od_axi_pkg::BURST_WRAP, "WRAP of 16 words (ITCM)");
    t = mk(1'b1, yb + 768, 3, 3, od_axi_pkg::BURST_INCR, "exclusive write");
    t.lock = 1'b1;
    run_one(t);
    t = mk(1'b0, yb + 768, 3, 3, od_axi_pkg::BURST_INCR, "exclusive read");
    t.lock = 1'b1;
    run_one(t);
    t = mk(1'b1, yb + 800, 3, 3, od_axi_pkg::BURST_INCR, "no strobes");
    foreach (t.strb[i]) t.strb[i] = 8'h00;
    run_one(t);
    read_back(yb + 800, yb + 831);
    // random traffic: 30 % illegal, random timing, reads anywhere in the TCMs
    p = new(d, "random");
    p.add_wr(yb, reg_size[0]);
    p.add_wr(ib, reg_size[1]);
    p.add_rd(yb, reg_size[0]);
    p.add_rd(ib, reg_size[1]);
    add_tcm_reads(p);
    p.cross_pts.push_back(ye);
    p.cross_pts.push_back(ie);
    p.holes.push_back(d.itcm_base + d.itcm_bytes);
    p.holes.push_back(32'h8000_0000);
    p.pct_illegal = 30;
    p.count = 400;
    p.len_max_incr = 31;
    env.axi_mst.start(p);
    while (env.axi_mst.traffic_on && !env.st.done) @(negedge vif.clk);
    env.axi_mst.quiesce(QUIESCE_CYCLES, ok);
    if (!ok) env.st.fail("test", "random error traffic did not complete");
    $display("[%0t] AXI error sequence complete: %0d expected error bursts", $time,
             env.axi_mst.sb.n_err_exp);
    // the program's STOP must come after the sequence
    if (env.axi_mbox.next_cmd != env.axi_mbox.cmds.size()) begin
      env.st.fail("test", "the program stopped before the AXI sequence completed");
      return;
    end
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_STOP, c, ok);
  endtask

endclass
