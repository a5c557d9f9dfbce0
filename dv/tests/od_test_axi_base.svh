// od_test_axi_base: common part of the tests of the AXI4 slave port. The program announces the
// regions it reserves for the AXI master agent (od_axi_mbox REGION/SIZE commands); the test
// registers them with the agent's scoreboard, runs its own sequence (body_axi) alongside the
// program, and at the end of the program stops the agent, waits for every burst in flight and
// compares every TCM byte the program never stored to with the scoreboard's shadow through the
// backdoor. Helpers issue single bursts and read back the bytes of a burst through the slave.
virtual class od_test_axi_base extends od_test_base;

  localparam int unsigned QUIESCE_CYCLES = 20000;

  bit [31:0] reg_base[$];     // regions the program reserved for the agent
  bit [31:0] reg_size[$];
  bit        seq_done;       // the test's sequence has finished

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
    seq_done = 1'b0;
  endfunction

  // The test's sequence, run while the program runs (after its regions are announced)
  pure virtual task body_axi();

  // Reads n_regions REGION/SIZE pairs from the program and registers them
  task get_regions(int n_regions, output bit ok);
    od_env_pkg::od_axi_cmd c;
    ok = 1'b1;
    for (int i = 0; i < n_regions && ok; i++) begin
      bit [31:0] base;
      bit [31:0] size;
      env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_REGION, c, ok);
      if (!ok) return;
      base = {c.arg, 8'h00};
      env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_SIZE, c, ok);
      if (!ok) return;
      size = {c.arg, 8'h00};
      if (od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, base) < 0 || size == 0 ||
          od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, base + size - 1) !=
          od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, base)) begin
        env.st.fail("test", $sformatf("announced region %08h + %0d is not inside one TCM", base,
                                      size));
        ok = 1'b0;
        return;
      end
      reg_base.push_back(base);
      reg_size.push_back(size);
      env.axi_mst.sb.add_region(base, size);
      $display("[%0t] AXI region %0d: %08h, %0d bytes", $time, i, base, size);
    end
  endtask

  // Whole TCMs (for reads anywhere)
  function void add_tcm_reads(od_env_pkg::od_axi_traffic p);
    p.add_rd(cfg.dut_cfg.itcm_base, cfg.dut_cfg.itcm_bytes);
    p.add_rd(cfg.dut_cfg.xdtcm_base, cfg.dut_cfg.xdtcm_bytes);
    p.add_rd(cfg.dut_cfg.ydtcm_base, cfg.dut_cfg.ydtcm_bytes);
  endfunction

  // A burst with default timing (no idle cycles, W after AW) and the given write data
  function od_env_pkg::od_axi_txn mk(bit wr, bit [31:0] addr, int len, int size, bit [1:0] burst,
                                     string tag);
    od_env_pkg::od_axi_txn t;
    t = new();
    t.write = wr;
    t.addr = addr;
    t.len = 8'(len);
    t.size = 3'(size);
    t.burst = burst;
    t.id = 8'($urandom_range(15));
    t.tag = tag;
    for (int unsigned n = 0; n < t.beats(); n++) begin
      t.data.push_back({$urandom(), $urandom()});
      t.strb.push_back(8'hff);
      t.w_delay.push_back(0);
    end
    return t;
  endfunction

  // Reads back, with legal 8-byte INCR bursts, every TCM byte in [lo_b, hi_b]: the scoreboard
  // compares them with the shadow
  task read_back(bit [31:0] lo_b, bit [31:0] hi_b);
    bit [31:0] a;
    a = (lo_b / 8) * 8;
    while (a <= hi_b && !env.st.done) begin
      if (od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, a) >= 0) begin
        od_env_pkg::od_axi_txn t;
        int unsigned           n;
        // up to 16 beats, inside the 4 KB page and the TCM
        n = 1;
        while (n < 16 && a + 8 * n <= hi_b &&
               (a + 8 * n) % od_env_pkg::od_axi_txn::PAGE_BYTES != 0 &&
               od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, a + 8 * n) ==
               od_env_pkg::od_axi_txn::tcm_of(cfg.dut_cfg, a)) begin
          n++;
        end
        t = mk(1'b0, a, n - 1, 3, od_axi_pkg::BURST_INCR, "read-back");
        env.axi_mst.do_txn(t);
        a += 8 * n;
      end else begin
        a += 8;
      end
      if (a < lo_b) break;    // wrapped around the address space
    end
  endtask

  virtual task body();
    load_and_start();
    if (env.st.done) return;
    fork
      begin
        body_axi();
        seq_done = 1'b1;
      end
    join_none
    env.wait_done();
    finish_axi();
  endtask

  // After the program's end: stop the agent, drain, compare the memories
  task finish_axi();
    bit              ok;
    longint unsigned n;
    if (!seq_done && env.st.passed) begin
      env.st.fail("test", "the program ended before the test's AXI sequence completed");
    end
    env.axi_mst.stop();
    env.axi_mst.quiesce(QUIESCE_CYCLES, ok);
    if (!ok) begin
      env.st.fail("test", $sformatf("AXI bursts still in flight %0d cycles after the end",
                                    QUIESCE_CYCLES));
      return;
    end
    n = env.axi_mst.sb.final_check(bd);
    $display("AXI final memory check: %0d bytes compared with the shadow", n);
  endtask

endclass
