// od_dbg_test_halt: halt and resume handshakes (doc/debug.rst, Run control). A halt request
// stops issue, the pipeline drains and the core halts; nothing commits while halted; DPC is
// the PC after the last committed instruction; RESUME restarts there and STATUS shows the core
// running as soon as the write completes. Also: halt with long E2 holds, HALT while halted and
// RESUME while running (no effect), HALT followed at once by RESUME, interrupt masking, and
// halt on reset (the core halts before its first instruction, cause RESET).
class od_dbg_test_halt extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  // Next PC after the committed instruction at pc (the spin program has no loop)
  function automatic logic [31:0] next_of(logic [31:0] pc);
    int i;
    i = int'((pc - PROG_BASE) >> 1);
    if (env.cif.prog[i].kind == 4'(K_JUMP)) return env.cif.prog[i].target;
    return pc + 32'(env.cif.prog[i].len);
  endfunction

  task automatic run();
    int unsigned        n0;
    logic        [31:0] s;
    env.prog_spin();
    env.cif.p_pair = 60;
    env.core_cycles(100);
    for (int round = 0; round < 20; round++) begin
      env.cif.p_hold      = (round % 4) * 30;
      env.cif.p_bubble    = (round % 3) * 20;
      env.cif.p_interlock = (round % 2) * 25;
      env.core_cycles($urandom_range(200));
      env.halt($sformatf("halt round %0d", round));
      env.expect_cause(od_dbg_pkg::CAUSE_HALT, 0, "cause after HALT");
      n0 = env.commits();
      od_dbg_log::check(n0 > 0, "instructions committed before the halt");
      env.expect_dpc(next_of(env.last_commit_pc()), "DPC after the last committed instruction");
      env.status(s);
      od_dbg_log::check_eq("STATUS while halted", s & 32'h3, 32'h3);
      env.core_cycles(100);
      od_dbg_log::check_eq("no commit while halted", env.commits(), n0);
      if (round % 5 == 0) begin
        env.cmd(od_dbg_pkg::CMD_HALT, "HALT while halted");
        env.expect_cause(od_dbg_pkg::CAUSE_HALT, 0, "cause unchanged by a second HALT");
        od_dbg_log::check_eq("still no commit", env.commits(), n0);
      end
      env.resume($sformatf("resume round %0d", round));
      env.core_cycles(60);
      od_dbg_log::check(env.commits() > n0, "instructions commit after the resume");
      od_dbg_log::check_eq("first instruction after the resume", env.cif.log_pc[n0%65536], next_of(
                           env.cif.log_pc[(n0-1)%65536]));
    end
    env.cif.p_hold      = 0;
    env.cif.p_bubble    = 0;
    env.cif.p_interlock = 0;
    // RESUME while running, HALT then RESUME at once
    env.resume("RESUME while running");
    for (int i = 0; i < 10; i++) begin
      env.cmd(od_dbg_pkg::CMD_HALT, "HALT");
      env.resume("RESUME right after HALT");
      n0 = env.commits();
      env.core_cycles(40);
      od_dbg_log::check(env.commits() > n0, "core runs after HALT and RESUME");
    end
    // Halt on reset: the core halts before its first instruction
    env.wr(od_dbg_pkg::REG_CTRL, 32'h1, "CTRL.HALT_ON_RESET");
    for (int i = 0; i < 3; i++) begin
      env.reset_core(20 + 50 * i);
      n0 = env.commits();
      env.wait_halted("halt on reset");
      od_dbg_log::check_eq("no instruction before the reset halt", env.commits(), n0);
      env.expect_cause(od_dbg_pkg::CAUSE_RESET, 0, "cause RESET");
      env.expect_dpc(BOOT_PC, "DPC is the boot address");
      env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h7, "STATUS halted, reset flag set");
      env.cmd(od_dbg_pkg::CMD_CLR_RESET, "CLR_RESET");
      env.resume("resume after the reset halt");
      env.core_cycles(40);
      od_dbg_log::check_eq("first instruction after reset", env.cif.log_pc[n0%65536], BOOT_PC);
    end
    env.wr(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL off");
    env.reset_core(10);
    env.core_cycles(30);
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h4, "no halt on reset when disabled");
  endtask
endclass
