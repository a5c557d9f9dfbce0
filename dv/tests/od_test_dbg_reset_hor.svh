// od_test_dbg_reset_hor (+dbg_seq=reset_hor, program dbg_reset_sweep): a debug reset alone
// (dbg_rst_ni) with CTRL.HALT_ON_RESET set (doc/debug.rst, Resets, "Debug reset, core running":
// the configuration returns to its reset values, no halt on reset, the halt request drops, a
// halted core resumes at its debug PC and runs on; Run control, Halt on reset). Every debug
// reset asserts away from the core clock edges (0.3 + 0.55 k ns after a rising edge, k = 0 .. 3)
// and lasts three debug cycles; od_dbg_rdc_checker (every test) fails when the halt request or
// EBREAK_HALT as the core takes them changes between two core clock edges.
//   * running: HALT_ON_RESET set while the program runs, a debug reset at 16 points of the
//     program's loop: the core runs on (it retires instructions after the reset, STATUS shows
//     neither HALTED nor HALT_REQ), CTRL and CAUSE read 0. Then a core reset alone: the core must
//     not halt on it (the debug reset cleared HALT_ON_RESET): it reaches SYNC 1, not halted.
//   * halted on reset: HALT_ON_RESET set, a core reset: the core halts before its first
//     instruction (CAUSE RESET, DPC the boot address); then a debug reset (eight times, at the
//     four points of the core cycle): the core resumes at the boot address (the first retired
//     instruction) and runs on, CTRL and CAUSE read 0
//   * the debug reset swept over the halt-on-reset window: HALT_ON_RESET set, a core reset of
//     ten cycles, the debug reset 0 .. 15 core cycles after the release of rst_ni: whether or not
//     the core had halted, it runs from the boot address (reaches SYNC 1) and is not halted
// The program ends normally afterwards.
class od_test_dbg_reset_hor extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned RunLimit = 4000;   // core cycles for the core to reach SYNC 1

  function new();
    super.new("reset_hor");
  endfunction

  task expect_reg(input bit [15:0] addr, input bit [31:0] value, input string what);
    bit [31:0] v;
    bit e;
    dbg.rd(addr, v, e);
    check(!e && v == value, $sformatf("%s: %04h reads %08h (PSLVERR %0b), expected %08h", what,
                                      addr, v, e, value));
  endtask

  function int unsigned offset_ps(int unsigned k);
    return 300 + 550 * (k % 4);
  endfunction

  // dbg_rst_ni low `delay` core cycles after the call plus offset after that rising edge, for
  // three debug cycles; released between debug clock edges
  task debug_reset_at(input int unsigned delay, input int unsigned offset);
    @(posedge vif.clk);
    repeat (delay) @(posedge vif.clk);
    #(real'(offset) * 1ps);
    vif.dbg_rst_n = 1'b0;
    repeat (3) @(negedge vif.dbg_clk);
    #(1.3ns);
    vif.dbg_rst_n = 1'b1;
  endtask

  task expect_running(input string what);
    bit [31:0] s;
    bit e;
    dbg.read_status(s, e);
    check(!e && !s[api::ST_HALTED] && !s[api::ST_HALT_REQ],
          $sformatf("%s: STATUS %08h (PSLVERR %0b); the core must run", what, s, e));
  endtask

  task expect_config_reset(input string what);
    expect_reg(api::CTRL, 32'h0, what);
    expect_reg(api::CAUSE, 32'h0, what);
  endtask

  // Waits for SYNC 1 of the run after a core reset, at most RunLimit core cycles
  task wait_sync1(input string what);
    int unsigned n;
    n = 0;
    while (mb.cmds.size() == 0 && n < RunLimit) begin
      @(posedge vif.clk);
      n++;
    end
    check(mb.cmds.size() != 0, $sformatf("%s: the program did not reach SYNC 1 within %0d %s",
                                         what, RunLimit, "core cycles"));
    if (mb.cmds.size() != 0) wait_at(1);
  endtask

  task set_hor(input string what);
    dbg.set_ctrl(1'b1, 1'b0);
    expect_ok(dbg.last_err, {what, ": CTRL write (HALT_ON_RESET)"});
  endtask

  task running();
    longint unsigned r0;
    for (int unsigned k = 0; k < 16; k++) begin
      string what;
      what = $sformatf("debug reset of a running core with HALT_ON_RESET, point %0d", k);
      set_hor(what);
      debug_reset_at(3 * k + 1, offset_ps(k));
      r0 = mb.retired;
      wait_dbg_cycles(12);
      expect_running(what);
      expect_config_reset(what);
      check(mb.retired > r0, {what, ": no instruction retired after the reset"});
      if (env.st.done) return;
    end
    // HALT_ON_RESET was cleared by the last debug reset: a core reset does not halt the core
    env.reset_and_restart(10, 1'b1);
    wait_sync1("core reset after the debug reset cleared HALT_ON_RESET");
    expect_running("core reset after the debug reset cleared HALT_ON_RESET");
  endtask

  task halted_on_reset();
    bit [31:0] dpc;
    for (int unsigned k = 0; k < 8; k++) begin
      string what;
      what = $sformatf("debug reset of a core halted on reset, point %0d", k);
      set_hor(what);
      env.reset_and_restart(10, 1'b1);
      wait_halt_checked(api::CAUSE_RESET, dpc);
      check(dpc == cfg.boot_addr, $sformatf("%s: DPC %08h, the boot address is %08h", what, dpc,
                                            cfg.boot_addr));
      mb.arm_next();
      debug_reset_at(k, offset_ps(k));
      wait_sync1(what);
      check(mb.got_next && mb.next_pc == cfg.boot_addr,
            $sformatf("%s: first instruction after the reset at %08h, the boot address is %08h",
                      what, mb.next_pc, cfg.boot_addr));
      expect_running(what);
      expect_config_reset(what);
      if (env.st.done) return;
    end
  endtask

  task window_sweep();
    for (int unsigned d = 0; d < 16; d++) begin
      string what;
      what = $sformatf("debug reset %0d core cycles after a core reset release, HALT_ON_RESET",
                       d);
      set_hor(what);
      env.reset_assert(1'b1);
      repeat (10) @(posedge vif.clk);
      env.reset_release();
      debug_reset_at(d, offset_ps(d));
      wait_sync1(what);
      wait_dbg_cycles(4);
      expect_running(what);
      expect_config_reset(what);
      if (env.st.done) return;
    end
  endtask

  task end_program();
    // an output of the call that this test does not need
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    halt_and_wait(dpc);
    release_wait();
    resume_checked();
  endtask

  virtual task body();
    wait_at(1);
    running();
    if (env.st.done) return;
    halted_on_reset();
    if (env.st.done) return;
    window_sweep();
    if (env.st.done) return;
    end_program();
  endtask

endclass
