// od_test_ind_axi_slave: top-level test of the AXI4 slave port (doc/axi_slave.rst) written from
// the specification, with the background program ind_axi_bg.S (three regions reserved for the
// agent: X DTCM, Y DTCM ending at a 4 KB boundary, ITCM from a 4 KB boundary; dual loads and
// stores keep the banks busy meanwhile). Expected responses and data come from the AXI
// scoreboard (od_axi_txn::expect_error, byte shadow of the TCMs); this test adds:
//   1. every burst type and size in every region: INCR of 1, 2, 3, 8 and 16 beats (aligned
//      and unaligned starts), WRAP of 2, 4, 8 and 16 beats started in the middle of the wrap
//      block, FIXED of 1, 4 and 16 beats (aligned and unaligned), sizes 1 to 8 bytes, each
//      written with random data (a third with random strobes, also outside the lanes) and read
//      back with the same burst;
//   2. narrow INCR writes of sizes 1, 2 and 4 bytes with every single-byte strobe and random
//      strobes, read back with 8-byte beats;
//   3. bursts in flight: with R (B) ready held low, reads (writes) of four different IDs (two
//      in sensor-hub) and two more: exactly Cfg.axis_outstanding address handshakes must be
//      taken; after ready returns, R (B) must come in AR (AW) order across IDs;
//   4. SLVERR on every beat, with nothing written (read back through the slave and compared
//      with the shadow): out of range (the hole after the ITCM, the core-local region, AXI
//      space, the top of the address space, the end of the X DTCM), WRAP of every length from
//      1 to 16 beats that is not 2, 4, 8 or 16 and legal WRAP lengths with an unaligned start,
//      INCR across a 4 KB boundary at the end of the Y and ITCM regions, sizes 4 to 7 with INCR,
//      WRAP and FIXED, FIXED of 17 beats, burst type 3;
//   5. exclusive reads and writes of every size: normal accesses answered OKAY;
//   6. random traffic with random valid delays on AW, W and AR (W also ahead of AW), random
//      ready on B and R, random IDs, exclusives and 10 % illegal bursts; then two IDs with full
//      ready.
// With +reset_at=N the test instead resets the design under random traffic at cycle N (at
// least two bursts in flight), checks that the agent sees no response of a dropped burst, and
// after the program's rerun reads every reserved byte back and runs random traffic again.
// The sequence must end before the program's STOP.
class od_test_ind_axi_slave extends od_test_axi_base;

  bit [31:0] rb[3];
  bit [31:0] rs[3];

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  // A write of random data (random strobes when rnd_strb) followed by a read of the same burst
  task wr_rd(bit [31:0] addr, int len, int size, bit [1:0] burst, bit rnd_strb, string tag);
    od_env_pkg::od_axi_txn w;
    od_env_pkg::od_axi_txn r;
    w = mk(1'b1, addr, len, size, burst, tag);
    if (rnd_strb) foreach (w.strb[i]) w.strb[i] = 8'($urandom());
    env.axi_mst.do_txn(w);
    r = mk(1'b0, addr, len, size, burst, tag);
    env.axi_mst.do_txn(r);
  endtask

  // One illegal burst as a write and as a read; the write's bytes are read back
  task illegal(bit [31:0] addr, int len, int size, bit [1:0] burst, string tag);
    od_env_pkg::od_axi_txn t;
    bit [31:0]             lo_b;
    bit [31:0]             hi_b;
    t = mk(1'b1, addr, len, size, burst, tag);
    if (!t.is_error(cfg.dut_cfg)) begin
      env.st.fail("test", $sformatf("%s is legal by the specification", t.sprint()));
      return;
    end
    env.axi_mst.do_txn(t);
    t.span(lo_b, hi_b);
    if (hi_b - lo_b > 4095) hi_b = lo_b + 4095;
    read_back(lo_b, hi_b);
    t = mk(1'b0, addr, len, size, burst, tag);
    env.axi_mst.do_txn(t);
  endtask

  // 1 and 2: every type and size, narrow strobes
  task types_sizes();
    int unsigned k;
    int          lens[5];
    int          flens[3];
    lens = '{0, 1, 2, 7, 15};
    flens = '{0, 3, 15};
    k = 0;
    for (int r = 0; r < 3; r++) begin
      int unsigned slots;
      slots = rs[r] / 256;
      for (int sz = 0; sz < 4; sz++) begin
        int unsigned nb;
        nb = 1 << sz;
        for (int li = 0; li < 5; li++) begin
          bit [31:0] a;
          a = rb[r] + (k++ % slots) * 256;
          wr_rd(a, lens[li], sz, od_axi_pkg::BURST_INCR, (k % 3) == 0, "INCR aligned");
          a = rb[r] + (k++ % slots) * 256 + 8 + (nb > 1 ? 1 : 0) + (sz == 3 ? 4 : 0);
          wr_rd(a, lens[li], sz, od_axi_pkg::BURST_INCR, (k % 3) == 0, "INCR unaligned");
        end
        for (int wl = 1; wl <= 4; wl++) begin
          int unsigned beats;
          int unsigned blk;
          bit [31:0]   a;
          beats = 1 << wl;
          blk = beats * nb;
          // a start in the middle of the wrap block (aligned to the size)
          a = rb[r] + (k++ % slots) * 256 + (beats / 2 + 1) % beats * nb;
          wr_rd(a, beats - 1, sz, od_axi_pkg::BURST_WRAP, (k % 3) == 0, "WRAP");
          if (blk >= 4) begin
            a = rb[r] + (k++ % slots) * 256 + blk - nb;
            wr_rd(a, beats - 1, sz, od_axi_pkg::BURST_WRAP, (k % 3) == 0, "WRAP from the end");
          end
        end
        for (int fi = 0; fi < 3; fi++) begin
          bit [31:0] a;
          a = rb[r] + (k++ % slots) * 256 + 16;
          wr_rd(a, flens[fi], sz, od_axi_pkg::BURST_FIXED, (k % 3) == 0, "FIXED aligned");
          a = rb[r] + (k++ % slots) * 256 + 32 + (nb > 1 ? nb - 1 : 0);
          wr_rd(a, flens[fi], sz, od_axi_pkg::BURST_FIXED, (k % 3) == 0, "FIXED unaligned");
        end
      end
      // narrow writes: every single-byte strobe of a beat and random strobes, 8-byte read-back
      for (int sz = 0; sz < 3; sz++) begin
        for (int l = 0; l < 8; l++) begin
          od_env_pkg::od_axi_txn w;
          bit [31:0]             a;
          a = rb[r] + 128 + 8 * l;
          w = mk(1'b1, a, 7, sz, od_axi_pkg::BURST_INCR, "narrow strobes");
          foreach (w.strb[i]) w.strb[i] = (l < 4) ? 8'(1 << ((i + l) % 8)) : 8'($urandom());
          env.axi_mst.do_txn(w);
          read_back(a, a + 8 * 8 - 1);
        end
      end
    end
  endtask

  // 3: bursts in flight with R or B held, and the response order across IDs
  task outstanding(bit wr);
    od_env_pkg::od_axi_txn q[$];
    int unsigned           n_acc;
    int unsigned           lim;
    lim = cfg.dut_cfg.axis_outstanding;
    if (wr) env.axi_mst.drv.b_ready_pct = 0;
    else env.axi_mst.drv.r_ready_pct = 0;
    for (int i = 0; i < int'(lim) + 2; i++) begin
      od_env_pkg::od_axi_txn t;
      t = mk(wr, rb[1] + 64 * i, 1 + i % 3, 3, od_axi_pkg::BURST_INCR, "in flight");
      t.id = 8'((i * 5) % 16);    // a different ID for every burst
      q.push_back(t);
      env.axi_mst.issue(t);
    end
    repeat (300) @(negedge vif.clk);
    n_acc = 0;
    foreach (q[i]) if (q[i].a_done) n_acc++;
    $display("[%0t] %s: %0d of %0d bursts taken with %s held low (Cfg.axis_outstanding %0d)",
             $time, wr ? "writes" : "reads", n_acc, q.size(), wr ? "b_ready" : "r_ready", lim);
    if (n_acc != lim) begin
      env.st.fail("test", $sformatf("%s in flight: %0d address handshakes with %s low, not %0d",
                                    wr ? "writes" : "reads", n_acc, wr ? "B" : "R", lim));
    end
    foreach (q[i]) if (q[i].done) env.st.fail("test", "a response went out with ready low");
    env.axi_mst.drv.b_ready_pct = 100;
    env.axi_mst.drv.r_ready_pct = 100;
    foreach (q[i]) wait (q[i].done);
    for (int i = 1; i < q.size(); i++) begin
      if (q[i].t_done <= q[i - 1].t_done) begin
        env.st.fail("test", $sformatf("%s answered out of request order: %s before %s",
                                      wr ? "B" : "R", q[i].sprint(), q[i - 1].sprint()));
      end
    end
  endtask

  // 4: every illegal kind
  task errors();
    od_pkg::od_cfg_t d;
    bit [31:0]       ye;
    bit [31:0]       ie;
    d = cfg.dut_cfg;
    ye = rb[1] + rs[1];
    ie = rb[2] + rs[2];
    illegal(d.itcm_base + d.itcm_bytes, 1, 3, od_axi_pkg::BURST_INCR, "hole after the ITCM");
    illegal(d.periph_base, 0, 2, od_axi_pkg::BURST_INCR, "core-local region");
    illegal(32'h8000_0000, 3, 3, od_axi_pkg::BURST_INCR, "AXI space");
    illegal(32'hffff_fff0, 1, 3, od_axi_pkg::BURST_INCR, "top of the address space");
    illegal(d.xdtcm_base + d.xdtcm_bytes - 8, 1, 3, od_axi_pkg::BURST_INCR, "X DTCM end");
    for (int l = 0; l < 16; l++) begin
      if (l inside {1, 3, 7, 15}) continue;
      illegal(rb[1] + 256, l, 3, od_axi_pkg::BURST_WRAP, $sformatf("WRAP of %0d beats", l + 1));
      illegal(rb[2] + 512, l, 2, od_axi_pkg::BURST_WRAP, $sformatf("WRAP of %0d words", l + 1));
    end
    illegal(rb[0] + 130, 3, 2, od_axi_pkg::BURST_WRAP, "WRAP of 4 words, unaligned start");
    illegal(rb[1] + 1, 1, 1, od_axi_pkg::BURST_WRAP, "WRAP of 2 halfwords, unaligned start");
    illegal(rb[2] + 36, 15, 3, od_axi_pkg::BURST_WRAP, "WRAP of 16 beats, unaligned start");
    illegal(ye - 8, 1, 3, od_axi_pkg::BURST_INCR, "INCR across 4 KB (Y)");
    illegal(ye - 1, 1, 0, od_axi_pkg::BURST_INCR, "byte INCR across 4 KB (Y)");
    illegal(ie - 4, 1, 2, od_axi_pkg::BURST_INCR, "word INCR across 4 KB (ITCM)");
    for (int sz = 4; sz < 8; sz++) begin
      illegal(rb[1] + 512, 0, sz, od_axi_pkg::BURST_INCR, $sformatf("INCR size %0d", sz));
      illegal(rb[2] + 512, 3, sz, od_axi_pkg::BURST_INCR, $sformatf("INCR size %0d", sz));
    end
    illegal(rb[0] + 256, 3, 4, od_axi_pkg::BURST_WRAP, "WRAP size 4");
    illegal(rb[1] + 256, 1, 5, od_axi_pkg::BURST_FIXED, "FIXED size 5");
    illegal(rb[1] + 256, 16, 2, od_axi_pkg::BURST_FIXED, "FIXED of 17 beats");
    illegal(rb[0] + 64, 1, 3, 2'd3, "burst type 3");
  endtask

  // 5: exclusives of every size
  task exclusives();
    for (int sz = 0; sz < 4; sz++) begin
      od_env_pkg::od_axi_txn t;
      t = mk(1'b0, rb[sz % 3] + 192, 1, sz, od_axi_pkg::BURST_INCR, "exclusive read");
      t.lock = 1'b1;
      env.axi_mst.do_txn(t);
      t = mk(1'b1, rb[sz % 3] + 192, 1, sz, od_axi_pkg::BURST_INCR, "exclusive write");
      t.lock = 1'b1;
      env.axi_mst.do_txn(t);
      t = mk(1'b0, rb[sz % 3] + 192, 1, sz, od_axi_pkg::BURST_INCR, "read after exclusive");
      env.axi_mst.do_txn(t);
    end
  endtask

  function od_env_pkg::od_axi_traffic random_profile(string name, int unsigned count);
    od_env_pkg::od_axi_traffic p;
    p = new(cfg.dut_cfg, name);
    for (int r = 0; r < 3; r++) begin
      p.add_wr(rb[r], rs[r]);
      p.add_rd(rb[r], rs[r]);
    end
    add_tcm_reads(p);
    p.cross_pts.push_back(rb[1] + rs[1]);
    p.cross_pts.push_back(rb[2] + rs[2]);
    p.holes.push_back(cfg.dut_cfg.itcm_base + cfg.dut_cfg.itcm_bytes);
    p.holes.push_back(32'h8000_0000);
    p.count = longint'(count);
    return p;
  endfunction

  task run_profile(od_env_pkg::od_axi_traffic p);
    bit ok;
    env.axi_mst.start(p);
    while (env.axi_mst.traffic_on && !env.st.done) @(negedge vif.clk);
    env.axi_mst.quiesce(QUIESCE_CYCLES, ok);
    if (!ok) env.st.fail("test", {"traffic '", p.name, "' did not complete"});
  endtask

  // 6: random back-pressure on all five channels, then two IDs at full rate
  task random_traffic();
    od_env_pkg::od_axi_traffic p;
    p = random_profile("random back-pressure", 500);
    p.a_delay_max = 4;
    p.w_delay_max = 3;
    p.pct_w_early = 30;
    p.b_ready_pct = 40;
    p.r_ready_pct = 40;
    p.pct_lock = 10;
    p.pct_illegal = 10;
    p.id_mode = 0;
    run_profile(p);
    p = random_profile("two IDs, full rate", 300);
    p.a_delay_max = 0;
    p.w_delay_max = 0;
    p.pct_w_early = 0;
    p.b_ready_pct = 100;
    p.r_ready_pct = 100;
    p.id_mode = 2;
    run_profile(p);
  endtask

  task regions(output bit ok);
    od_env_pkg::od_axi_cmd c;
    reg_base.delete();
    reg_size.delete();
    get_regions(3, ok);
    if (!ok) return;
    for (int r = 0; r < 3; r++) begin
      rb[r] = reg_base[r];
      rs[r] = reg_size[r];
    end
    if ((rb[1] + rs[1]) % 4096 != 0 || (rb[2] + rs[2]) % 4096 != 0 || rs[0] < 512 ||
        rs[1] < 2048 || rs[2] < 4096) begin
      env.st.fail("test", "the Y and ITCM regions must end at 4 KB, X >= 512, Y >= 2 KB, I 4 KB");
      ok = 1'b0;
      return;
    end
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_START, c, ok);
  endtask

  task expect_stop();
    bit                    ok;
    od_env_pkg::od_axi_cmd c;
    if (env.axi_mbox.next_cmd != env.axi_mbox.cmds.size()) begin
      env.st.fail("test", "the program stopped before the AXI sequence completed");
      return;
    end
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_STOP, c, ok);
    // a wrong command has failed the test in the mailbox already
    if (ok) $display("[%0t] AXI sequence stopped by the program", $time);
  endtask

  virtual task body_axi();
    bit ok;
    regions(ok);
    if (!ok) return;
    env.axi_mst.drv.b_ready_pct = 100;
    env.axi_mst.drv.r_ready_pct = 100;
    types_sizes();
    $display("[%0t] types and sizes done", $time);
    outstanding(1'b0);
    outstanding(1'b1);
    errors();
    $display("[%0t] error cases done: %0d expected error bursts", $time,
             env.axi_mst.sb.n_err_exp);
    exclusives();
    random_traffic();
    $display("[%0t] random traffic done", $time);
    expect_stop();
  endtask

  // Reset under traffic
  task reset_body();
    bit                        ok;
    od_env_pkg::od_axi_traffic p;
    load_and_start();
    if (env.st.done) return;
    regions(ok);
    if (!ok) return;
    p = random_profile("before the reset", 0);
    p.b_ready_pct = 60;
    p.r_ready_pct = 60;
    env.axi_mst.start(p);
    while (!env.st.done && (env.mon.cycle < cfg.reset_at || env.axi_mst.inflight.size() < 2)) begin
      @(negedge vif.clk);
    end
    if (env.st.done) begin
      env.st.fail("test", "the program ended before the reset point");
      return;
    end
    $display("[%0t] reset with %0d AXI bursts in flight", $time, env.axi_mst.inflight.size());
    env.axi_mst.stop();
    env.reset_and_restart(7);
    regions(ok);
    if (!ok) return;
    for (int r = 0; r < 3; r++) read_back(rb[r], rb[r] + rs[r] - 1);
    p = random_profile("after the reset", 300);
    run_profile(p);
    expect_stop();
    seq_done = 1'b1;
    env.wait_done();
    finish_axi();
  endtask

  virtual task body();
    if (cfg.reset_at != 0) reset_body();
    else super.body();
  endtask

endclass
