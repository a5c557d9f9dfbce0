// od_test_dbg_halt (+dbg_seq=halt, program dbg_halt): run control of doc/debug.rst.
//   * halt on reset: CTRL.HALT_ON_RESET, then a core reset alone: the core halts before its
//     first instruction (cause RESET, DPC the boot address, nothing retired), STATUS.CORE_RESET
//     set; the setting cleared, CLR_RESET, resume: the program starts
//   * point 1: 10 halts at random delays in the work loop: cause HALT, STATUS HALTED and
//     HALT_REQ, DPC the next PC of the last retired instruction, nothing retires while halted
//     (mailbox check) during a random hold, RESUME: STATUS clear at once, the first instruction
//     to retire is the one at DPC
//   * point 2: races: HALT and RESUME back to back (no halt remains requested and the core runs
//     on), RESUME of a running core, HALT of a halted core (still halted), RESUME then HALT at
//     once (halted again)
//   * point 3: the core sleeps in a WFI with interrupts off; HALT wakes it: the WFI retires and
//     DPC is the instruction after it
//   * WAIT 4: the last halt; the program ends
class od_test_dbg_halt extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  function new();
    super.new("halt");
  endfunction

  task expect_status(input bit [31:0] mask, input bit [31:0] value, input string what);
    bit [31:0] s;
    bit e;
    dbg.read_status(s, e);
    check(!e && (s & mask) == value, $sformatf("%s: STATUS %08h, expected %08h under mask %08h",
                                              what, s, value, mask));
  endtask

  task halt_on_reset();
    bit [31:0] dpc;
    bit [31:0] v;
    bit e;
    wait_dbg_cycles(8);
    dbg.set_ctrl(1'b1, 1'b0);
    expect_ok(dbg.last_err, "CTRL write");
    env.reset_and_restart(20, 1'b1);
    wait_halt_checked(api::CAUSE_RESET, dpc);
    check(dpc == cfg.boot_addr, $sformatf("DPC %08h after a halt on reset, boot address %08h",
                                          dpc, cfg.boot_addr));
    check(mb.retired == 0, $sformatf("%0d instructions retired before the halt on reset",
                                     mb.retired));
    expect_status(32'hF, 32'h7, "halted on reset");
    dbg.rd(api::CTRL, v, e);
    check(!e && v == 32'h1, $sformatf("CTRL %08h after the core reset (kept)", v));
    dbg.set_ctrl(1'b0, 1'b0);
    dbg.clr_reset();
    expect_status(32'hF, 32'h3, "after CLR_RESET");
    resume_checked();
  endtask

  task random_halts();
    wait_at(1);
    for (int i = 0; i < 10; i++) begin
      // an output of the call that this test does not need (or read for the predictor)
      /* verilator lint_off UNUSEDSIGNAL */
      bit [31:0] dpc;
      bit [31:0] v;
      /* verilator lint_on UNUSEDSIGNAL */
      bit e;
      longint unsigned n0;
      mb.wait_core_cycles($urandom_range(400, 10));
      halt_and_wait(dpc);
      expect_status(32'h3, 32'h3, "halted");
      n0 = mb.retired;
      dbg.read_gpr(10, v, e);
      expect_ok(e, "a0 read");
      wait_dbg_cycles($urandom_range(30, 0));
      check(mb.retired == n0, "instructions retired while halted");
      resume_checked();
    end
  endtask

  task races();
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e;
    longint unsigned n0;
    wait_at(2);
    // HALT and RESUME back to back: RESUME withdraws the request or resumes the halted core
    env.apb.idle_cycles = 0;
    env.apb.idle_rand = 0;
    for (int i = 0; i < 4; i++) begin
      // the second transfer's setup phase follows the first one's completion directly
      dbg.halt();
      dbg.resume();
      expect_status(32'h3, 32'h0, "after HALT and RESUME back to back");
      n0 = mb.retired;
      mb.wait_core_cycles(50);
      check(mb.retired > n0, "the core does not run after HALT and RESUME");
      mb.wait_core_cycles($urandom_range(40, 0));
    end
    env.apb.idle_rand = 3;
    // RESUME of a running core: accepted, nothing changes
    dbg.cmd(api::CMD_RESUME, e);
    expect_ok(e, "RESUME of a running core");
    expect_status(32'h3, 32'h0, "after RESUME of a running core");
    // HALT of a halted core
    halt_and_wait(dpc);
    dbg.cmd(api::CMD_HALT, e);
    expect_ok(e, "HALT of a halted core");
    expect_status(32'h3, 32'h3, "after HALT of a halted core");
    n0 = mb.retired;
    wait_dbg_cycles(10);
    check(mb.retired == n0, "instructions retired while halted");
    // RESUME then HALT at once
    resume_checked();
    dbg.cmd(api::CMD_HALT, e);
    expect_ok(e, "HALT right after RESUME");
    wait_halt_checked(api::CAUSE_HALT, dpc);
    resume_checked();
  endtask

  task wfi_wake();
    bit [31:0] dpc;
    bit slept;
    wait_at(3);
    slept = 1'b0;
    for (int i = 0; i < 600 && !slept; i++) begin
      @(negedge vif.clk);
      slept = (vif.sleep === 1'b1);
    end
    check(slept, "the core did not report sleeping in the WFI");
    mb.wait_core_cycles(20);
    halt_and_wait(dpc);
    check(mb.last_raw == 32'h1050_0073, $sformatf({"last retired instruction %08h at %08h ",
                                                   "before the halt, expected the WFI"},
                                                  mb.last_raw, mb.last_pc));
    check(dpc == mb.last_pc + 4, $sformatf("DPC %08h after the WFI at %08h", dpc, mb.last_pc));
    resume_checked();
  endtask

  virtual task body();
    halt_on_reset();
    random_halts();
    races();
    wfi_wake();
    halt_at(4);
    resume_checked();
  endtask

endclass
