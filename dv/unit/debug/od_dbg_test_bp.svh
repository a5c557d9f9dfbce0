// od_dbg_test_bp: instruction breakpoints (doc/debug.rst, Breakpoints). A breakpoint halts the
// core before the instruction executes (it has not committed; DPC is its PC) with cause BP and
// its index; every breakpoint index works; a disabled one does not fire; the younger position
// of a bundle is stopped too; a breakpoint on a 16-bit instruction at an odd halfword works;
// a breakpoint on the wrong path of a mispredicted branch never fires; after RESUME the
// instruction executes once and the breakpoint fires again on its next pass.
class od_dbg_test_bp extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  // Run until the breakpoint at pc (index n) halts the core, and check the halt
  task automatic expect_bp(logic [31:0] pc, int unsigned n, string what);
    env.wait_halted(what);
    env.expect_cause(od_dbg_pkg::CAUSE_BP, n, $sformatf("%s: cause", what));
    env.expect_dpc(pc, $sformatf("%s: DPC", what));
    od_dbg_log::check(env.last_commit_pc() != pc, $sformatf(
                      "%s: the instruction at the breakpoint has not executed", what));
  endtask

  task automatic run();
    logic        [31:0] pc;
    int unsigned        n0;
    int unsigned        hits;
    env.cmd(od_dbg_pkg::CMD_CLR_RESET, "clear the reset flag");
    env.prog_spin();
    env.prog_set(PROG_BASE + 32'h30, K_ALU, 2);  // 16-bit instructions at 0x30 and 0x32
    env.prog_set(PROG_BASE + 32'h32, K_ALU, 2);
    env.cif.p_pair = 70;
    env.cif.p_hold = 20;
    // Every breakpoint index, at several PCs including an odd halfword
    for (int n = 0; n < NUM_BP; n++) begin
      for (int j = 0; j < 4; j++) begin
        pc = (j == 3) ? PROG_BASE + 32'h32 : PROG_BASE + 32'h40 + 32'(16 * n + 4 * j);
        env.wr(od_dbg_pkg::WIN_BP + 16'(4 * n), pc | 32'h1, $sformatf("BP%0d", n));
        expect_bp(pc, n, $sformatf("BP%0d at %08h", n, pc));
        n0 = env.commits();
        env.resume($sformatf("resume from BP%0d", n));
        env.core_cycles(30);
        od_dbg_log::check_eq("the breakpoint instruction executes after the resume",
                             env.cif.log_pc[n0%65536], pc);
        expect_bp(pc, n, $sformatf("BP%0d on the next pass", n));
        env.wr(od_dbg_pkg::WIN_BP + 16'(4 * n), pc, $sformatf("BP%0d disabled", n));
        env.resume();
        n0 = env.commits();
        env.core_cycles(400);
        env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h0, "a disabled breakpoint does not halt");
        od_dbg_log::check(env.commits() > n0 + 100, "the core runs past a disabled breakpoint");
      end
      env.wr(od_dbg_pkg::WIN_BP + 16'(4 * n), 32'h0, $sformatf("BP%0d off", n));
    end
    // Several breakpoints: the lowest-numbered match reports, the first one reached halts
    if (NUM_BP > 1) begin
      env.halt("halt to set two breakpoints");
      env.wr(od_dbg_pkg::WIN_BP + 16'h4, (PROG_BASE + 32'h80) | 32'h1, "BP1");
      env.wr(od_dbg_pkg::WIN_BP, (PROG_BASE + 32'h80) | 32'h1, "BP0 same PC");
      env.cmd(od_dbg_pkg::CMD_RESUME, "resume to the two breakpoints");
      expect_bp(PROG_BASE + 32'h80, 0, "two breakpoints on one PC");
      env.wr(od_dbg_pkg::WIN_BP, 32'h0, "BP0 off");
      env.wr(od_dbg_pkg::WIN_BP + 16'h4, 32'h0, "BP1 off");
      env.resume();
    end
    // The younger position of a pair: the older executes, the younger waits
    env.cif.p_pair = 100;
    env.cif.p_hold = 0;
    for (int i = 0; i < 6; i++) begin
      pc = PROG_BASE + 32'h90 + 32'(8 * i + 4);
      env.wr(od_dbg_pkg::WIN_BP, pc | 32'h1, "BP0 on a younger position");
      expect_bp(pc, 0, "breakpoint on the younger of a pair");
      od_dbg_log::check_eq("the older of the pair executed", env.last_commit_pc(), pc - 4);
      env.wr(od_dbg_pkg::WIN_BP, 32'h0, "BP0 off");
      env.resume();
    end
    // Wrong path: a mispredicted branch at 0xC0 jumps to 0xE0; 0xC4..0xDC are fetched, never
    // executed; a breakpoint there must not fire
    env.prog_set(PROG_BASE + 32'hC0, K_BRMISS, 4, PROG_BASE + 32'hE0);
    env.wr(od_dbg_pkg::WIN_BP, (PROG_BASE + 32'hC4) | 32'h1, "BP0 on the wrong path");
    if (NUM_BP > 1) env.wr(od_dbg_pkg::WIN_BP + 16'h4, (PROG_BASE + 32'hE4) | 32'h1, "BP1 after");
    hits = 0;
    n0   = env.commits();
    env.core_cycles(600);
    for (int i = n0; i < env.commits(); i++) begin
      if (env.cif.log_pc[i%65536] == PROG_BASE + 32'hC0) hits++;
    end
    if (NUM_BP > 1) begin
      expect_bp(PROG_BASE + 32'hE4, 1, "breakpoint after the mispredicted branch");
    end else begin
      env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h0, "no halt on the wrong path");
      od_dbg_log::check(hits > 0, "the mispredicted branch executed");
    end
    env.wr(od_dbg_pkg::WIN_BP, 32'h0, "BP0 off");
    if (NUM_BP > 1) env.wr(od_dbg_pkg::WIN_BP + 16'h4, 32'h0, "BP1 off");
    env.rd_exp(od_dbg_pkg::REG_ERR, 32'h0, "no error");
    env.resume();
  endtask
endclass
