// od_test_dbg_mem_starve (+dbg_seq=mem_starve, program dbg_mem_starve): debug memory reads of Y
// DTCM bank 0 while the core reads that bank in every cycle and the AXI master agent streams
// 64-bit bursts (reads and writes, full strobes) into the reserved region of the same DTCM.
// Bound (the specification's figures, not a measurement): doc/tcm.rst gives debug, like the
// slave, a wait counter and the forced slot; with the slave also waiting at the bank, a debug
// request is granted within L + 1 core cycles (L = 10 at reset: 11). doc/debug.rst gives the
// round trip of a memory read granted at once: 6 debug cycles on the APB side plus one for its
// synchronizer, and at most 20 core cycles (its 12-cycle bound at 10 ns). So every MEM_DATA read
// must complete within 7 + ceil((20 + (L + 1)) * Tc / Td) debug cycles: 15 at 10 ns. Each read
// returns the program's value (the sequence computes the same congruential sequence). The
// hammer must still run after the last read (else the test is void and fails), and the core
// must have requested bank 0 in at least 75 % of the cycles of the measurement (a check of the
// test itself: the forced slots take one cycle in eleven).
class od_test_dbg_mem_starve extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned TcorePs = 2500;
  localparam int unsigned Limit = 10;
  localparam int unsigned NumReads = 64;
  localparam int unsigned NY = 256;

  longint unsigned dbg_period_ps;
  int unsigned     bound;
  bit [31:0]       yham_val[NY];
  longint unsigned n_core_cyc;
  longint unsigned n_core_bank0;
  bit              sampling;

  function new();
    super.new("mem_starve");
    sampling = 1'b0;
  endfunction

  virtual function void configure();
    bit [31:0] x;
    int unsigned core_cyc;
    dbg_period_ps = 10000;
    void'($value$plusargs("dbg_period_ps=%d", dbg_period_ps));
    core_cyc = 20 + (Limit + 1);
    bound = 7 + int'((longint'(core_cyc) * longint'(TcorePs) + dbg_period_ps - 1) /
                     dbg_period_ps);
    x = 32'h0bad_cafe;
    for (int i = 0; i < NY; i++) begin
      x = x * 32'd1103515245 + 32'd12345;
      yham_val[i] = x;
    end
    $display("mem_starve: debug period %0d ps, bound %0d debug cycles", dbg_period_ps, bound);
  endfunction

  task sample_bank();
    while (sampling) begin
      @(posedge vif.smp);
      n_core_cyc++;
      if (vif.y_core_valid && !vif.y_core_addr[2]) n_core_bank0++;
    end
  endtask

  virtual task body();
    od_env_pkg::od_axi_cmd c;
    od_env_pkg::od_axi_traffic p;
    bit [31:0] base;
    bit [31:0] size;
    bit [31:0] yham;
    bit [31:0] v;
    bit ok;
    bit e;
    int unsigned worst;
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_REGION, c, ok);
    check(ok, "no REGION command for yham");
    yham = {c.arg, 8'h00};
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_SIZE, c, ok);
    check(ok, "no SIZE command for yham");
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_REGION, c, ok);
    check(ok, "no REGION command");
    base = {c.arg, 8'h00};
    env.axi_mbox.expect_cmd(od_env_pkg::od_axi_mbox::CMD_SIZE, c, ok);
    check(ok, "no SIZE command");
    size = {c.arg, 8'h00};
    env.axi_mst.sb.add_region(base, size);
    wait_at(1);
    p = new(cfg.dut_cfg, "dbg_starve");
    p.set_stream(1'b1, 1'b1);
    p.add_wr(base, size);
    p.add_rd(base, size);
    env.axi_mst.start(p);
    mb.wait_core_cycles(200);
    dbg.mem_setup(yham, 2, 1'b0, e);
    n_core_cyc = 0;
    n_core_bank0 = 0;
    sampling = 1'b1;
    fork
      sample_bank();
    join_none
    worst = 0;
    for (int unsigned i = 0; i < NumReads; i++) begin
      int unsigned w;
      int unsigned l;
      w = 2 * $urandom_range(NY / 2 - 1);
      dbg.wr(api::MEM_ADDR, yham + 32'(4 * w), e);
      dbg.rd(api::MEM_DATA, v, e);
      l = int'(env.apb.last.latency());
      if (l > worst) worst = l;
      check(!e && v == yham_val[w],
            $sformatf("yham[%0d] at %08h read %08h (err %0b), expected %08h",
                                              w, yham + 32'(4 * w), v, e, yham_val[w]));
      check(l <= bound, $sformatf("MEM_DATA read of bank 0 took %0d debug cycles, bound %0d", l,
                                  bound));
    end
    sampling = 1'b0;
    check(mb.cmds.size() == 0, "the program left its hammer before the last debug read");
    check(n_core_bank0 * 4 >= n_core_cyc * 3,
          $sformatf("the core requested bank 0 in %0d of %0d cycles", n_core_bank0, n_core_cyc));
    $display({"MEMSTARVE %s %s period %0d ps: worst %0d debug cycles of %0d reads (bound %0d); ",
              "core on bank 0 in %0d of %0d cycles"},
             cfg.test_name, cfg.cfg_name, dbg_period_ps, worst, NumReads, bound, n_core_bank0,
             n_core_cyc);
    env.axi_mst.stop();
    env.axi_mst.quiesce(20000, ok);
    check(ok, "AXI bursts still in flight 20000 cycles after the stop");
    halt_at(2);
    resume_checked();
  endtask

endclass
