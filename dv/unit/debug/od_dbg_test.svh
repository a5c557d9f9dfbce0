// od_dbg_test: base class of the debug-unit tests. A test gets the environment, runs, and
// leaves the verdict to the counters of od_dbg_log and the models' error counts.
class od_dbg_test;
  od_dbg_env env;

  function new(od_dbg_env env);
    this.env = env;
  endfunction

  virtual task run();
  endtask

  // The value every ID register read must return, from the configuration
  function automatic logic [31:0] exp_id();
    return {
      od_dbg_pkg::ID_MAGIC,
      od_dbg_pkg::ID_VERSION,
      4'($clog2(LB_WAYS)),
      8'(LB_LINES),
      4'(NUM_WP),
      4'(NUM_BP)
    };
  endfunction
endclass
