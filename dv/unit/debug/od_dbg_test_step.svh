// od_dbg_test_step: single step (doc/debug.rst, Run control). Each STEP commits exactly one
// instruction (or takes one trap) and halts with cause STEP; DPC is the PC after it. A step
// across the loop end takes the back edge and decrements the count once, and the last
// iteration steps out of the loop; a step of a jump lands on its target; a step of a trapping
// instruction lands on the handler; a step of an instruction with a breakpoint executes it;
// the younger instruction of a pair never issues during a step.
class od_dbg_test_step extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  // One step from the current DPC; checks one instruction left W at exp_pc and DPC = exp_next
  task automatic step_check(logic [31:0] exp_pc, logic [31:0] exp_next, bit exp_trap, string what);
    int unsigned n0;
    n0 = env.commits();
    env.step(what);
    od_dbg_log::check_eq($sformatf("%s: instructions leaving W", what), env.commits() - n0, 1);
    od_dbg_log::check_eq($sformatf("%s: the stepped instruction", what), env.cif.log_pc[n0%65536],
                         exp_pc);
    od_dbg_log::check(env.cif.log_trap[n0%65536] == exp_trap, $sformatf("%s: trap flag", what));
    env.expect_cause(od_dbg_pkg::CAUSE_STEP, 0, $sformatf("%s: cause", what));
    env.expect_dpc(exp_next, $sformatf("%s: DPC", what));
  endtask

  task automatic run();
    logic        [31:0] lp_s;
    logic        [31:0] lp_e;
    logic        [31:0] pc;
    int unsigned        it;
    // Program: straight code, a 3-iteration loop lp_s..lp_e, a jump, a trap
    lp_s = PROG_BASE + 32'h40;
    lp_e = PROG_BASE + 32'h4C;
    env.prog_clear();
    env.prog_set(PROG_BASE + 32'h20, K_ALU, 2);  // two 16-bit instructions
    env.prog_set(PROG_BASE + 32'h22, K_ALU, 2);
    env.prog_loop(lp_s, lp_e, 3);
    env.prog_set(PROG_BASE + 32'h60, K_JUMP, 4, PROG_BASE + 32'h80);
    env.prog_set(PROG_BASE + 32'h84, K_TRAP, 4, PROG_BASE + 32'h200);
    env.prog_set(PROG_BASE + 32'h208, K_JUMP, 4, PROG_BASE + 32'h300);
    env.cif.p_pair = 100;
    // Halt on reset, then step through everything
    env.wr(od_dbg_pkg::REG_CTRL, 32'h1, "CTRL.HALT_ON_RESET");
    env.reset_core(10);
    env.wait_halted("reset halt");
    env.wr(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL off");
    env.expect_dpc(BOOT_PC, "DPC at boot");
    pc = BOOT_PC;
    it = 0;
    for (int i = 0; i < 40; i++) begin
      logic [31:0] nxt;
      int          k;
      bit          trap;
      k    = int'(env.cif.prog[int'((pc-PROG_BASE)>>1)].kind);
      nxt  = pc + 32'(env.cif.prog[int'((pc-PROG_BASE)>>1)].len);
      trap = 1'b0;
      if (k == K_JUMP) nxt = env.cif.prog[int'((pc-PROG_BASE)>>1)].target;
      if (k == K_TRAP) begin
        nxt  = env.cif.prog[int'((pc-PROG_BASE)>>1)].target;
        trap = 1'b1;
      end
      if (k == K_LOOPEND) begin
        it++;
        od_dbg_log::check_eq("loop count before the step across the loop end", env.cif.lp_count,
                             4 - it);
        if (it < 3) nxt = lp_s;
      end
      env.cif.p_hold = $urandom_range(2) * 30;
      step_check(pc, nxt, trap, $sformatf("step %0d at %08h", i, pc));
      if (k == K_LOOPEND) begin
        od_dbg_log::check_eq("loop count decremented once", env.cif.lp_count, 3 - it);
      end
      pc = nxt;
    end
    od_dbg_log::check_eq("three passes over the loop end", it, 3);
    // A step executes an instruction that has a breakpoint; a resume executes the instruction
    // at DPC even with a breakpoint, and stops at the next one
    env.wr(od_dbg_pkg::WIN_BP, pc | 32'h1, "BP0 at the DPC");
    step_check(pc, pc + 4, 1'b0, "step over a breakpoint");
    env.wr(od_dbg_pkg::WIN_BP, (pc + 4) | 32'h1, "BP0 at the new DPC");
    if (NUM_BP > 1) env.wr(od_dbg_pkg::WIN_BP + 16'h4, (pc + 12) | 32'h1, "BP1 ahead");
    else env.wr(od_dbg_pkg::WIN_BP, (pc + 12) | 32'h1, "BP0 ahead");
    // the core reaches the breakpoint ahead within a few cycles: no running check
    env.cmd(od_dbg_pkg::CMD_RESUME, "resume from a breakpoint PC");
    env.wait_halted("breakpoint ahead");
    env.expect_cause(od_dbg_pkg::CAUSE_BP, (NUM_BP > 1) ? 1 : 0, "breakpoint cause");
    env.expect_dpc(pc + 12, "DPC at the breakpoint ahead");
    od_dbg_log::check_eq("pc+4 and pc+8 executed", env.last_commit_pc(), pc + 8);
    env.wr(od_dbg_pkg::WIN_BP, 32'h0, "BP0 off");
    if (NUM_BP > 1) env.wr(od_dbg_pkg::WIN_BP + 16'h4, 32'h0, "BP1 off");
    env.resume();
  endtask
endclass
