// tb_ref_only: runs a program on the reference model alone, without the design: steps the
// model until the program's tohost store (or +max_cycles instructions) and writes the same
// commit log as the full test bench (+commit_log=FILE). Used to compare the model with QEMU
// and to check that a program terminates before the design exists. Counter reads get 0.
module tb_ref_only;
  timeunit 1ns;
  timeprecision 1ps;

  initial begin
    od_env_pkg::od_tb_cfg      cfg;
    od_env_pkg::od_test_status st;
    od_env_pkg::od_mem_image   img;
    od_env_pkg::od_ref_adapter ref_m;
    od_env_pkg::od_eot         eot;
    od_env_pkg::od_commit_log  clog;
    string                     why;
    longint unsigned           n;
    cfg = new(od_tb_cfg_pkg::TB_CFG, od_tb_cfg_pkg::TB_CFG_NAME);
    cfg.parse_plusargs();
    st = new();
    img = new(cfg.dut_cfg);
    if (!cfg.valid(why)) st.fail("ref_only", why);
    else if (!img.load(cfg.prog, why)) st.fail("ref_only", why);
    if (!st.done) begin
      ref_m = new(cfg.dut_cfg, cfg.boot_addr, cfg.hart_id);
      ref_m.load(img);
      eot = new(cfg, st);
      if (cfg.commit_log != "") clog = new(cfg.commit_log);
      n = 0;
      while (!st.done) begin
        od_env_pkg::od_retire_txn t;
        t = new(ref_m.step(32'd0), n, n, n, 0, 1);
        if (cfg.trace) $display("#%0d %s", n, od_env_pkg::od_retire_fmt::line(t.rec));
        if (clog != null) clog.write(t);
        eot.write(t);
        n++;
        if (!st.done && n >= cfg.max_cycles) begin
          st.fail("ref_only", $sformatf("no tohost store within %0d instructions", n));
        end
      end
      if (clog != null) clog.close();
      $display("SUMMARY %s %s: %0d instructions on the reference model", cfg.test_name,
               cfg.cfg_name, n);
    end
    if (st.passed) begin
      $display("TEST %s %s PASSED (%s)", cfg.test_name, cfg.cfg_name, st.reason);
      $finish;
    end else begin
      $display("TEST %s %s FAILED (%s)", cfg.test_name, cfg.cfg_name, st.reason);
      $fatal(1, "test %s failed", cfg.test_name);
    end
  end

endmodule
