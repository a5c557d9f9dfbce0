// od_test_irq: the interrupt tests. Runs the program from reset to its tohost store like
// od_test_program, with the interrupt agent required (the test fails without the interrupt
// probes), an optional AXI error region on the master port, and the counts of interrupt events
// the test is written for:
//   +irq_axi_err=BASE:SIZE   bursts touching [BASE, BASE + SIZE) get SLVERR (hex)
//   +irq_min_entries=N  +irq_min_late=N  +irq_min_chain=N  +irq_min_ovf=N  +irq_min_unf=N
//   +irq_min_pop=N      (interrupt returns)
//   +irq_sweep=...      request-phase coverage of the sweep tests (od_irq_sweep)
//   +irq_keep_going     latencies above their bounds are printed and fail the test at its end
//                       (a sweep reports every violation), not at the first one
//   +irq_ret_unbounded=BASE:SIZE  interrupt returns into [BASE, BASE + SIZE) (hex) are measured
//                       and printed, not held to the return bound (uncached AXI-space code)
//   +irq_axi_rlat=MIN:MAX  the AXI slave agent's read latency range in cycles (default 1:8)
// Every latency the monitor measures is checked against the bounds of doc/trap.rst.
class od_test_irq extends od_test_base;

  function new(od_env_pkg::od_tb_cfg c, virtual od_tb_if v, od_env_pkg::od_backdoor b);
    super.new(c, v, b);
  endfunction

  local function void need(string what, string arg, int unsigned have);
    int unsigned n;
    if ($value$plusargs({arg, "=%d"}, n) && have < n) begin
      env.st.fail("test", $sformatf("%0d %s measured, the test needs at least %0d", have, what,
                                    n));
    end
  endfunction

  virtual task body();
    string s;
    bit [31:0] base;
    bit [31:0] size;
    env.irq.required = 1'b1;
    if ($value$plusargs("irq_axi_err=%s", s)) begin
      if ($sscanf(s, "%h:%h", base, size) == 2) begin
        env.axi_slv.mem.add_err_region(base, size, 2'b10);
      end else begin
        env.st.fail("test", {"bad +irq_axi_err=", s});
        return;
      end
    end
    if ($value$plusargs("irq_axi_rlat=%s", s)) begin
      int unsigned lo;
      int unsigned hi;
      if ($sscanf(s, "%d:%d", lo, hi) == 2 && lo <= hi) begin
        env.axi_slv.drv.r_lat_min = lo;
        env.axi_slv.drv.r_lat_max = hi;
      end else begin
        env.st.fail("test", {"bad +irq_axi_rlat=", s});
        return;
      end
    end
    if ($value$plusargs("irq_ret_unbounded=%s", s)) begin
      if ($sscanf(s, "%h:%h", base, size) == 2) begin
        env.irq.mon.ret_free_on = 1'b1;
        env.irq.mon.ret_free_base = base;
        env.irq.mon.ret_free_size = size;
      end else begin
        env.st.fail("test", {"bad +irq_ret_unbounded=", s});
        return;
      end
    end
    load_and_start();
    env.wait_done();
    need("interrupt entries", "irq_min_entries", env.irq.mon.n_entry);
    need("late arrivals", "irq_min_late", env.irq.mon.n_late);
    need("tail chains", "irq_min_chain", env.irq.mon.n_chain);
    need("overflow traps", "irq_min_ovf", env.irq.mon.n_ovf);
    need("underflows", "irq_min_unf", env.irq.mon.n_unf);
    need("interrupt returns", "irq_min_pop", env.irq.mon.n_pop);
    env.irq.mon.sweep.check(env.st, cfg.test_name);
    env.irq.mon.final_check();
  endtask

endclass
