// od_test_ecc_boot (+test=ecc_boot): the initialization engines after reset (doc/tcm.rst, ECC,
// Initialization engine) with the boot input ecc_init_i = 1 (od_tb_if.ecc_init; also set by
// +ecc_init for any test). The debug port holds the core halted from reset
// (CTRL.HALT_ON_RESET, set while the core is in reset), so that the program can be loaded
// through the AXI slave after the initialization, as the page requires:
//   * a read of each TCM issued in the first cycles after the reset release gets its first R
//     beat no earlier than cycle W (words per bank: the TCM grants nothing before) and no later
//     than W + 40;
//   * every byte of the three TCMs then reads 0 through the slave with OKAY (the engine wrote
//     the word 0 with its check bits everywhere; the backdoor had loaded the program before);
//   * +ecc_boot_tcms=MASK (default 7): the TCMs that get that early read (bit t: TCM t), and
//     +ecc_boot_delay=N (default 1): the cycles after the release before they are issued, for
//     the diagnosis of a failure; +ecc_boot_dbg_touch: before the resume, the debug port
//     rewrites ITCM word 0 with its image value (a debug ITCM write invalidates the loop
//     buffer, doc/debug.rst), also for diagnosis;
//   * the program image is written through the slave, the core resumed; the program
//     (ecc_boot.S) checks ECCINIT (done for all three, none running), the counters, the record
//     and ECCSTAT, and runs against the reference model as every test does.
class od_test_ecc_boot extends od_test_axi_base;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  function void fail(string msg);
    env.st.fail("ecc_boot", msg);
  endfunction

  function int unsigned tcm_words(int t);
    // words (ITCM: lines) per bank
    if (t == 0) return cfg.dut_cfg.itcm_bytes / 16;
    if (t == 1) return cfg.dut_cfg.xdtcm_bytes / 8;
    return cfg.dut_cfg.ydtcm_bytes / 8;
  endfunction

  function bit [31:0] tcm_base(int t);
    if (t == 0) return cfg.dut_cfg.itcm_base;
    if (t == 1) return cfg.dut_cfg.xdtcm_base;
    return cfg.dut_cfg.ydtcm_base;
  endfunction

  function int unsigned tcm_bytes(int t);
    if (t == 0) return cfg.dut_cfg.itcm_bytes;
    if (t == 1) return cfg.dut_cfg.xdtcm_bytes;
    return cfg.dut_cfg.ydtcm_bytes;
  endfunction

  function bit [31:0] img_word(int t, int unsigned w);
    if (t == 0) return env.img.itcm[w];
    if (t == 1) return env.img.xdtcm[w];
    return env.img.ydtcm[w];
  endfunction

  // The image of TCM t through the slave: 16-beat INCR bursts of the non-zero 128-byte blocks
  task write_image(int t);
    int unsigned n;
    n = 0;
    for (int unsigned blk = 0; blk < tcm_bytes(t) / 128; blk++) begin
      bit nz;
      od_env_pkg::od_axi_txn x;
      nz = 1'b0;
      for (int unsigned i = 0; i < 32; i++) if (img_word(t, blk * 32 + i) != 0) nz = 1'b1;
      if (!nz) continue;
      x = mk(1'b1, tcm_base(t) + blk * 128, 15, 3, od_axi_pkg::BURST_INCR, "image");
      for (int unsigned b = 0; b < 16; b++) begin
        x.data[b] = {img_word(t, blk * 32 + 2 * b + 1), img_word(t, blk * 32 + 2 * b)};
        x.strb[b] = 8'hff;
      end
      env.axi_mst.do_txn(x);
      if (x.bresp != od_axi_pkg::RESP_OKAY) fail($sformatf("image write at %08h: B %0d",
                                                           x.addr, x.bresp));
      n++;
    end
    $display("[%0t] TCM %0d: %0d image bursts written through the slave", $time, t, n);
  endtask

  virtual task body_axi();
  endtask

  virtual task body();
    od_env_pkg::od_axi_txn first[3];
    longint unsigned       t0;
    bit                    ok;
    bit                    e;
    int unsigned           mask;
    int unsigned           delay;
    mask = 7;
    delay = 1;
    void'($value$plusargs("ecc_boot_tcms=%d", mask));
    void'($value$plusargs("ecc_boot_delay=%d", delay));
    env.hold_reset(4);
    env.load_memories();
    if (!env.check_memories()) return;
    env.start();
    vif.ecc_init = 1'b1;
    // the debug side out of reset first; halt on reset set while the core is in reset
    @(negedge vif.clk);
    vif.dbg_rst_n = 1'b1;
    repeat (20) @(posedge env.apb.vif.clk);
    env.dbg.set_ctrl(1'b1, 1'b0);
    if (env.dbg.last_err) fail("CTRL write (halt on reset) refused");
    repeat (4) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    t0 = env.axi_mst.cycle;
    // the design's memories are all zero after the engines: so is the shadow
    for (int t = 0; t < 3; t++) env.axi_mst.sb.zero_tcm(t);
    env.axi_mst.drv.b_ready_pct = 100;
    env.axi_mst.drv.r_ready_pct = 100;
    repeat (delay) @(negedge vif.clk);
    for (int t = 0; t < 3; t++) begin
      if (!mask[t]) continue;
      first[t] = mk(1'b0, tcm_base(t) + 32'h40 * (t + 1), 0, 3, od_axi_pkg::BURST_INCR,
                    "read during the initialization");
      env.axi_mst.issue(first[t]);
    end
    for (int t = 0; t < 3; t++) begin
      longint unsigned d;
      if (!mask[t]) continue;
      wait (first[t].done || env.st.done);
      if (env.st.done) return;
      d = first[t].t_first - t0;
      $display("[%0t] TCM %0d: first R beat %0d cycles after the reset release (W = %0d)", $time,
               t, d, tcm_words(t));
      if (d < longint'(tcm_words(t)) || d > longint'(tcm_words(t)) + 40) begin
        fail($sformatf({"TCM %0d: the read issued at the reset release got its R beat %0d ",
                        "cycles after it; the TCM grants from cycle %0d"}, t, d,
                       tcm_words(t)));
      end
    end
    // everything reads 0, OKAY (the scoreboard)
    for (int t = 0; t < 3; t++) read_back(tcm_base(t), tcm_base(t) + tcm_bytes(t) - 1);
    for (int t = 0; t < 3; t++) write_image(t);
    env.axi_mst.quiesce(QUIESCE_CYCLES, ok);
    if (!ok) fail("image bursts did not complete");
    env.dbg.wait_halted(2000, ok);
    if (!ok) fail("the core did not halt on reset");
    if ($test$plusargs("ecc_boot_dbg_touch")) begin
      env.dbg.mem_write(cfg.dut_cfg.itcm_base, 2, env.img.itcm[0], e);
      if (e) fail("debug write of ITCM word 0 refused");
    end
    env.dbg.cmd(od_env_pkg::od_dbg_api::CMD_CLR_RESET, e);
    env.dbg.cmd(od_env_pkg::od_dbg_api::CMD_RESUME, e);
    if (e) fail("RESUME refused");
    seq_done = 1'b1;
    env.wait_done();
    finish_axi();
  endtask

endclass
