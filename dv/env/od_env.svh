// od_env: builds and connects the environment of one top-level test: program image, reference
// model, retire monitor with its listeners (scoreboard, coverage, end of test, commit log) and
// watchdog. Loads the program into the design memories through the backdoor interface and into
// the model, drives the resets, and runs until the test has a verdict. The AXI master agent
// (with its scoreboard, a retire listener for the program's stores) and the AXI slave agent
// run in every test; the mailbox listener carries the program's commands to the AXI tests. The
// interrupt agent (pins, command channel, controller checker, latency monitor) runs in every
// test. The APB agent (apb) on the debug port, the debugger's register API on it (dbg), the
// program-to-debugger mailbox (dbg_mbox, a retire listener) and the debug-port coverage
// (dbg_cov, an APB listener) are built in every test; without a debug sequence the port stays
// idle. tb_top sets apb_vif (the APB interface) before the test is created. The trace checker
// (trc: trace port agent, decoder, comparison with the retire stream) runs with +trc_en or
// +trc_sw; trace_finish() takes and checks the trace at the end of the test. The reset-crossing
// checker of the debug controls (rdc) and the instruction cache's coverage (ic_cov, from the
// cache probes of od_tb_if) run in every test.
class od_env;

  static virtual od_apb_if apb_vif;

  od_tb_cfg                   cfg;
  virtual od_tb_if            vif;
  od_backdoor                 bd;
  od_test_status              st;
  od_mem_image                img;
  od_ref_adapter              ref_m;
  od_retire_monitor           mon;
  od_scoreboard               sb;
  od_coverage                 cov;
  od_eot                      eot;
  od_commit_log               clog;
  od_watchdog                 wd;
  od_axi_mst_agent            axi_mst;      // AXI master agent on the slave port
  od_axi_slv_agent            axi_slv;      // AXI slave agent on the master port
  od_axi_mbox                 axi_mbox;     // program commands to the AXI tests
  od_axi_bank_probe           axi_probe;    // Y DTCM arbiter observation
  od_irq_agent                irq;          // interrupt pins, checker and latency monitor
  od_apb_agent                apb;          // APB agent on the debug port
  od_dbg_api                  dbg;          // debug registers and run control over apb
  od_dbg_mbox                 dbg_mbox;     // program commands to the debugger
  od_dbg_coverage             dbg_cov;      // debug-port covergroups
  od_dbg_predictor            dbg_pred;     // debug reads and writes against the model
  od_trace_checker            trc;          // instruction trace: port agent, decoder, check
  od_dbg_rdc_checker          rdc;          // debug controls change only at core clock edges
  od_ic_coverage              ic_cov;       // instruction-cache covergroups
  longint unsigned            run_cycles;   // cycles of earlier runs (before a reset)
  longint unsigned            run_retired;

  function new(od_tb_cfg c, virtual od_tb_if v, od_backdoor b);
    cfg = c;
    vif = v;
    bd = b;
    st = new();
    img = new(c.dut_cfg);
    run_cycles = 0;
    run_retired = 0;
  endfunction

  // Returns 0 (and fails the test) when the image cannot be read
  function bit build();
    string why;
    if (!cfg.valid(why)) begin
      st.fail("env", why);
      return 1'b0;
    end
    if (!img.load(cfg.prog, why)) begin
      st.fail("env", why);
      return 1'b0;
    end
    ref_m = new(cfg.dut_cfg, cfg.boot_addr, cfg.hart_id);
    mon = new(vif, cfg, st);
    sb = new(cfg, st, ref_m);
    cov = new(ref_m);
    eot = new(cfg, st);
    wd = new(vif, cfg, st, mon);
    mon.add(sb);
    mon.add(cov);
    mon.add(eot);
    if (cfg.commit_log != "") begin
      clog = new(cfg.commit_log);
      mon.add(clog);
    end
    axi_mst = new(vif, cfg, st);
    axi_mst.sb.load(img);
    axi_slv = new(vif, cfg, st);
    axi_mbox = new(cfg, st, eot, axi_mst);
    axi_probe = new(vif, cfg);
    mon.add(axi_mst.sb);
    mon.add(axi_mbox);
    irq = new(vif, cfg, st);
    mon.add(irq.mbox);
    if (apb_vif == null) begin
      st.fail("env", "no APB interface (tb_top sets od_env::apb_vif)");
      return 1'b0;
    end
    apb = new(apb_vif, cfg, st, mon);
    dbg = new(apb);
    dbg_mbox = new(vif, st);
    mon.add(dbg_mbox);
    dbg_cov = new(vif);
    apb.mon.add_listener(dbg_cov);
    dbg_pred = new(cfg, st, vif, sb, axi_mbox, apb.mon);
    mon.add(dbg_pred);
    apb.mon.add_listener(dbg_pred.apb_side);
    trc = new(cfg, st, vif, apb, dbg, sb, img, mon);
    mon.add(trc);
    rdc = new(vif, st);
    ic_cov = new(vif);
    return 1'b1;
  endfunction

  // Program image into every design TCM (whole regions) and into the model
  function void load_memories();
    od_pkg::od_cfg_t c;
    c = cfg.dut_cfg;
    for (int unsigned l = 0; l < c.itcm_bytes / 8; l++) begin
      bd.itcm_write_line(l, {img.itcm[2 * l + 1], img.itcm[2 * l]});
    end
    for (int unsigned w = 0; w < c.xdtcm_bytes / 4; w++) bd.xdtcm_write_word(w, img.xdtcm[w]);
    for (int unsigned w = 0; w < c.ydtcm_bytes / 4; w++) bd.ydtcm_write_word(w, img.ydtcm[w]);
    ref_m.load(img);
  endfunction

  // Checks that the backdoor reaches the design memories: reads back every loaded word
  function bit check_memories();
    od_pkg::od_cfg_t c;
    c = cfg.dut_cfg;
    for (int unsigned l = 0; l < c.itcm_bytes / 8; l++) begin
      if (bd.itcm_read_line(l) != {img.itcm[2 * l + 1], img.itcm[2 * l]}) begin
        st.fail("env", $sformatf("ITCM backdoor read-back differs at line %0d", l));
        return 1'b0;
      end
    end
    for (int unsigned w = 0; w < c.xdtcm_bytes / 4; w++) begin
      if (bd.xdtcm_read_word(w) != img.xdtcm[w]) begin
        st.fail("env", $sformatf("X DTCM backdoor read-back differs at word %0d", w));
        return 1'b0;
      end
    end
    for (int unsigned w = 0; w < c.ydtcm_bytes / 4; w++) begin
      if (bd.ydtcm_read_word(w) != img.ydtcm[w]) begin
        st.fail("env", $sformatf("Y DTCM backdoor read-back differs at word %0d", w));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Both resets asserted for `cycles` core cycles; released on a falling edge (the design
  // synchronizes the release)
  // Holds both resets low for the given number of core clock edges. The simulator starts every
  // flop at a random value and applies an asynchronous reset only on a falling edge; a reset that
  // powers up low has none, so the first clock edges of reset must pass before the memories are
  // loaded, or a RAM request built from power-up state could overwrite the image.
  task hold_reset(int cycles);
    vif.rst_n = 1'b0;
    vif.dbg_rst_n = 1'b0;
    repeat (cycles) @(posedge vif.clk);
  endtask

  task reset(int cycles);
    vif.rst_n = 1'b0;
    vif.dbg_rst_n = 1'b0;
    vif.ecc_init = cfg.ecc_init;
    repeat (cycles) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    vif.dbg_rst_n = 1'b1;
    boot_pins_after_release();
  endtask

  // With +boot_pins_flip the boot straps change two clock edges after a reset release (the
  // core reset's synchronizer is still releasing) and keep the inverted values: the design must
  // run with the values it sampled in reset (doc/integration.rst, boot straps). The pins return to
  // the configured values when reset is asserted again.
  task boot_pins_after_release();
    if (!cfg.boot_pins_flip) return;
    fork
      begin
        repeat (2) @(posedge vif.clk);
        @(negedge vif.clk);
        vif.boot_addr = ~cfg.boot_addr;
        vif.hart_id = ~cfg.hart_id;
      end
    join_none
  endtask

  // Reset under traffic: assert rst_ni between clock edges, reload memories, start a new model
  // and rerun the program from the boot address. With core_only the debug reset stays released
  // (a core reset alone: the debug configuration survives it, doc/debug.rst, Resets).
  task reset_and_restart(int cycles, bit core_only = 1'b0);
    reset_assert(core_only);
    repeat (cycles) @(posedge vif.clk);
    reset_release();
  endtask

  // The first half of reset_and_restart: rst_ni (and dbg_rst_ni unless core_only) asserted
  // delay_ps after the call (0.7 ns unless given), the memories reloaded and the model restarted;
  // the reset stays asserted until reset_release()
  task reset_assert(bit core_only = 1'b0, int unsigned delay_ps = 700);
    mon.enabled = 1'b0;
    #(real'(delay_ps) * 1ps);
    vif.rst_n = 1'b0;
    if (!core_only) vif.dbg_rst_n = 1'b0;
    vif.boot_addr = cfg.boot_addr;
    vif.hart_id = cfg.hart_id;
    run_cycles += mon.cycle;
    run_retired += mon.retired;
    $display("[%0t] reset asserted after %0d cycles, %0d instructions retired", $time,
             mon.cycle, mon.retired);
    ref_m.free();
    ref_m = new(cfg.dut_cfg, cfg.boot_addr, cfg.hart_id);
    sb.set_model(ref_m);
    cov.set_model(ref_m);
    eot.clear();
    load_memories();
    axi_mst.sb.load(img);
    axi_mbox.clear();
    irq.clear();
    dbg_mbox.clear();
    mon.clear();
  endtask

  // The second half: both resets released on a falling clock edge (the design synchronizes the
  // release)
  task reset_release();
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    vif.dbg_rst_n = 1'b1;
    mon.enabled = 1'b1;
    boot_pins_after_release();
  endtask

  // The debug reset alone (dbg_rst_ni) for dbg_cycles debug clock cycles, asserted and released
  // at offset_ps after a falling debug clock edge; the core runs on
  task dbg_reset(int dbg_cycles, int unsigned offset_ps);
    @(negedge vif.dbg_clk);
    #(real'(offset_ps) * 1ps);
    vif.dbg_rst_n = 1'b0;
    repeat (dbg_cycles) @(negedge vif.dbg_clk);
    #(real'(offset_ps) * 1ps);
    vif.dbg_rst_n = 1'b1;
  endtask

  task start();
    fork
      mon.run();
      wd.run();
      axi_mst.run();
      axi_slv.run();
      axi_probe.run();
      irq.run();
      apb.run();
      dbg_mbox.run();
      dbg_pred.run();
      trc.run();
      rdc.run();
      ic_cov.run();
    join_none
  endtask

  // The trace check at the end of the test (od_trace_checker; nothing without +trc_*)
  task trace_finish();
    if (trc != null) trc.finish();
  endtask

  task wait_done();
    wait (st.done);
    // let the younger record of the final group reach the listeners
    @(posedge vif.clk);
  endtask

  function void report();
    longint unsigned cyc;
    longint unsigned ret;
    // a test whose environment could not be built has no monitor: it only prints its verdict
    if (mon != null) begin
      cyc = run_cycles + mon.cycle;
      ret = run_retired + mon.retired;
      cov.report();
      if (clog != null) clog.close();
      $display("%s", axi_mst.summary());
      $display("%s", axi_slv.summary());
      $display("%s", axi_probe.summary());
      irq.final_check();
      irq.report();
      $display("%s", apb.summary());
      dbg_cov.report();
      if (trc != null) trc.report();
      ic_cov.report();
      dbg_pred.final_check();
      $display("%s", dbg_pred.summary());
      $display("%s", rdc.summary());
      $display("%s", $sformatf({"SUMMARY %s %s: %0d instructions in %0d cycles (IPC %0.3f), ",
                                "%0d dual-issue groups, %0d checked, %0d mismatches"},
                               cfg.test_name, cfg.cfg_name, ret, cyc,
                               (cyc == 0) ? 0.0 : real'(ret) / real'(cyc), mon.pairs,
                               sb.checked, sb.mismatches));
    end
    if (st.passed && st.errors == 0) begin
      $display("TEST %s %s PASSED (%s)", cfg.test_name, cfg.cfg_name, st.reason);
    end else begin
      $display("TEST %s %s FAILED (%s)", cfg.test_name, cfg.cfg_name, st.reason);
    end
  endfunction

endclass
