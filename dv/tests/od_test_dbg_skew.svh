// od_test_dbg_skew (+dbg_seq=skew, program dbg_reset_sweep, with +sync_skew=op_tag or op_start):
// the first debug operation after each reset while one bit of the operation synchronizer
// u_dbg.u_core.u_op_hs.u_sync_req reaches od_dbg_access one core cycle after the other
// (od_tb_skew.svh; doc/common.rst, od_sync: the bits are synchronized independently;
// doc/debug.rst, Resets: the
// access port never takes an operation half presented, and an operation is never performed
// again). Each operation must be performed exactly once and give its own answer:
//   * power-on: a MEM_DATA word write into X DTCM: no PSLVERR, exactly one debug write granted
//     by the X DTCM arbiter, the word reads back;
//   * a core reset alone with CTRL.HALT_ON_RESET: the core halts before its first instruction;
//     CMD STEP: no PSLVERR, exactly one step command at od_dbg_run, exactly one instruction
//     retired, the core halts again with CAUSE STEP and DPC the next PC of that instruction;
//   * a core reset alone without halt on reset, a debug reset alone (the core running) and both
//     resets together: the MEM_DATA word write as at power-on.
// The hook must be armed and must have taken effect during every case (tb_if.skew_cycles), or
// the case fails. The program ends normally afterwards.
class od_test_dbg_skew extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned DtcmValid = $bits(od_tcm_pkg::od_dtcm_req_t) - 1;
  localparam int unsigned DtcmWe = $bits(od_tcm_pkg::od_dtcm_req_t) - 2;
  localparam int unsigned RunLimit = 4000;   // core cycles for the core to reach SYNC 1
  localparam int unsigned StepBit = 0;       // tb_if.dbg_run_cmd = {halt, resume, step}

  int unsigned n_wr;      // debug writes granted by the X DTCM arbiter
  int unsigned n_step;    // cycles of the step command at od_dbg_run
  bit [31:0]   scratch;   // X DTCM word that the program does not use

  function new();
    super.new("skew");
    n_wr = 0;
    n_step = 0;
  endfunction

  task count();
    forever begin
      @(posedge vif.clk);
      #1ps;
      if (vif.dbg_xdtcm_gnt && vif.dbg_xdtcm_req[DtcmValid] && vif.dbg_xdtcm_req[DtcmWe]) n_wr++;
      if (vif.dbg_run_cmd[StepBit]) n_step++;
    end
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

  function void check_skew(int unsigned c0, string what);
    check(vif.skew_armed === 1'b1, {what, ": no synchronizer skew hook armed (+sync_skew)"});
    check(vif.skew_cycles != c0, {what, ": the skew hook never took effect"});
  endfunction

  // The first operation: a MEM_DATA word write (MEM_ADDR and MEM_CTRL are debug-side registers)
  task first_write(input bit [31:0] value, input string what);
    int unsigned w0;
    int unsigned c0;
    bit [31:0] v;
    bit e;
    w0 = n_wr;
    c0 = vif.skew_cycles;
    dbg.mem_write(scratch, 2, value, e);
    expect_ok(e, {what, ": MEM_DATA write"});
    repeat (20) @(posedge vif.clk);
    check(n_wr - w0 == 1, $sformatf("%s: %0d debug writes granted for one MEM_DATA write", what,
                                    n_wr - w0));
    check_skew(c0, what);
    dbg.mem_read(scratch, 2, v, e);
    check(!e && v == value, $sformatf("%s: the word reads %08h (PSLVERR %0b), written %08h", what,
                                      v, e, value));
  endtask

  task step_after_core_reset();
    string what;
    int unsigned s0;
    int unsigned c0;
    // an output of the call that this test does not need (checked there)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit ok;
    bit e;
    what = "CMD STEP, the first operation after a core reset with HALT_ON_RESET";
    dbg.set_ctrl(1'b1, 1'b0);
    expect_ok(dbg.last_err, {what, ": CTRL write (HALT_ON_RESET)"});
    env.reset_and_restart(10, 1'b1);
    dbg.wait_halted(halt_limit, ok);
    check(ok, {what, ": the core did not halt on reset"});
    if (!ok) return;
    halt_count++;
    s0 = n_step;
    c0 = vif.skew_cycles;
    mb.arm_next();
    dbg.cmd(api::CMD_STEP, e);
    expect_ok(e, {what, ": CMD STEP"});
    dbg.wait_halted(halt_limit, ok);
    check(ok, {what, ": no halt after the step"});
    if (!ok) return;
    repeat (20) @(posedge vif.clk);
    check(n_step - s0 == 1, $sformatf("%s: %0d step command cycles at od_dbg_run", what,
                                      n_step - s0));
    check(mb.retired == 1, $sformatf("%s: %0d instructions retired, one expected", what,
                                     mb.retired));
    check(mb.got_next && mb.next_pc == cfg.boot_addr,
          $sformatf("%s: the stepped instruction is at %08h, the boot address is %08h", what,
                    mb.next_pc, cfg.boot_addr));
    check_skew(c0, what);
    wait_halt_checked(api::CAUSE_STEP, dpc);
    dbg.set_ctrl(1'b0, 1'b0);
    expect_ok(dbg.last_err, {what, ": CTRL write"});
    resume_checked();
    wait_sync1(what);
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
    scratch = cfg.dut_cfg.xdtcm_base + cfg.dut_cfg.xdtcm_bytes - 32'h400;
    fork
      count();
    join_none
    wait_at(1);
    first_write(32'h5EED_0001, "MEM_DATA write, the first operation after power-on");
    if (env.st.done) return;
    step_after_core_reset();
    if (env.st.done) return;
    env.reset_and_restart(10, 1'b1);
    wait_sync1("core reset");
    first_write(32'h5EED_0002, "MEM_DATA write, the first operation after a core reset");
    if (env.st.done) return;
    env.dbg_reset(3, 1300);
    first_write(32'h5EED_0003, "MEM_DATA write, the first operation after a debug reset");
    if (env.st.done) return;
    env.reset_and_restart(10, 1'b0);
    wait_sync1("both resets");
    first_write(32'h5EED_0004, "MEM_DATA write, the first operation after both resets");
    if (env.st.done) return;
    end_program();
  endtask

endclass
