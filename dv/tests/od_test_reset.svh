// od_test_reset: reset under traffic. Runs the program for +reset_at cycles, asserts rst_ni
// in the middle of a cycle while instructions are in flight, reloads the memories, starts a
// new reference model and runs the program again from the boot address to its end. The test
// fails if the program ends before the reset point (the reset would not be under traffic).
class od_test_reset extends od_test_base;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  virtual task body();
    if (cfg.reset_at == 0) begin
      env.st.fail("test", "od_test_reset needs +reset_at=N");
      return;
    end
    load_and_start();
    while (!env.st.done && env.mon.cycle < cfg.reset_at) @(negedge vif.clk);
    if (env.st.done) begin
      if (env.st.passed) env.st.fail("test", "program ended before the reset point");
      return;
    end
    if (env.mon.retired == 0) begin
      env.st.fail("test", "no instruction retired before the reset point");
      return;
    end
    env.reset_and_restart(7);
    env.wait_done();
  endtask

endclass
