// od_test_base: base class of the top-level tests. run() builds the environment, calls the
// test's body(), then the trace check (od_env::trace_finish, with +trc_* only), and prints the
// report; a test without a verdict fails.
virtual class od_test_base;

  od_env_pkg::od_tb_cfg     cfg;
  od_env_pkg::od_env        env;
  virtual od_tb_if          vif;
  od_env_pkg::od_backdoor bd;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    cfg = c;
    vif = v;
    bd = b;
  endfunction

  pure virtual task body();

  task run();
    env = new(cfg, vif, bd);
    $display("TEST %s %s: class %s, program %s", cfg.test_name, cfg.cfg_name, cfg.test_class,
             cfg.prog);
    if (env.build()) begin
      body();
      env.trace_finish();
    end
    env.report();
  endtask

  function bit passed();
    return env.st.passed && env.st.errors == 0;
  endfunction

  // Common start: clock the design in reset, load the program, check the backdoor, release reset
  task load_and_start();
    env.hold_reset(4);
    env.load_memories();
    if (!env.check_memories()) return;
    env.start();
    env.reset(10);
  endtask

endclass
