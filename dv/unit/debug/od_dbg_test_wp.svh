// od_dbg_test_wp: data watchpoints (doc/debug.rst, Watchpoints). A load or store whose address
// matches an enabled watchpoint of its kind commits, then the core halts with cause WP and the
// watchpoint index; DPC is the PC after it and no younger instruction has committed. Checked:
// every watchpoint index, load-only and store-only watchpoints, masks, a watched byte inside a
// word or halfword access, the Y address of a dual load, and a disabled watchpoint.
class od_dbg_test_wp extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  localparam logic [31:0] LdPc = PROG_BASE + 32'h20;  // load of ld_addr
  localparam logic [31:0] StPc = PROG_BASE + 32'h40;  // store to st_addr
  localparam logic [31:0] DlPc = PROG_BASE + 32'h60;  // dual load of dl_x, dl_y

  // A resume after which the core may halt again within a few cycles: no running check
  task automatic go(string what);
    env.cmd(od_dbg_pkg::CMD_RESUME, what);
  endtask

  task automatic set_wp(int unsigned n, logic [31:0] a, logic [31:0] m, logic [1:0] c);
    env.wr(od_dbg_pkg::WIN_WP + 16'(16 * n), a, "WP ADDR");
    env.wr(od_dbg_pkg::WIN_WP + 16'(16 * n + 4), m, "WP MASK");
    env.wr(od_dbg_pkg::WIN_WP + 16'(16 * n + 8), 32'(c), "WP CTRL");
  endtask

  task automatic expect_wp(logic [31:0] pc, int unsigned n, string what);
    env.wait_halted(what);
    env.expect_cause(od_dbg_pkg::CAUSE_WP, n, $sformatf("%s: cause", what));
    od_dbg_log::check_eq($sformatf("%s: last instruction is the access", what),
                         env.last_commit_pc(), pc);
    env.expect_dpc(pc + 4, $sformatf("%s: DPC after the access", what));
  endtask

  // The core runs for a while without a watchpoint halt
  task automatic expect_none(string what);
    int unsigned n0;
    n0 = env.commits();
    env.core_cycles(500);
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h0, what);
    od_dbg_log::check(env.commits() > n0 + 100, $sformatf("%s: the core runs", what));
  endtask

  task automatic run();
    logic [31:0] ld_addr;
    logic [31:0] st_addr;
    logic [31:0] dl_x;
    logic [31:0] dl_y;
    env.cmd(od_dbg_pkg::CMD_CLR_RESET, "clear the reset flag");
    ld_addr = CFG.xdtcm_base + 32'h124;
    st_addr = CFG.ydtcm_base + 32'h42;
    dl_x    = CFG.xdtcm_base + 32'h300;
    dl_y    = CFG.ydtcm_base + 32'h208;
    env.prog_spin();
    env.prog_set(LdPc, K_LOAD, 4, '0, ld_addr, 2);
    env.prog_set(StPc, K_STORE, 4, '0, st_addr, 1);
    env.prog_set(DlPc, K_DUAL, 4, '0, dl_x, 2, dl_y);
    env.cif.p_pair = 70;
    env.cif.p_hold = 25;
    for (int n = 0; n < NUM_WP; n++) begin
      // Load watchpoint on the exact word
      set_wp(n, ld_addr, 32'h0, 2'b01);
      expect_wp(LdPc, n, $sformatf("WP%0d load", n));
      go("resume");
      expect_wp(LdPc, n, $sformatf("WP%0d load on the next pass", n));
      // A store does not match a load watchpoint
      set_wp(n, st_addr, 32'h0, 2'b01);
      go("resume");
      expect_none($sformatf("WP%0d load-only ignores the store", n));
      // Store watchpoint on the byte st_addr+1 inside the halfword store
      set_wp(n, st_addr + 1, 32'h0, 2'b10);
      expect_wp(StPc, n, $sformatf("WP%0d store byte inside the halfword", n));
      // A byte outside the access does not match
      set_wp(n, st_addr + 2, 32'h0, 2'b10);
      go("resume");
      expect_none($sformatf("WP%0d byte outside the store", n));
      // Mask: a 256-byte range holding the load address
      set_wp(n, ld_addr & ~32'hFF, 32'hFF, 2'b11);
      expect_wp(LdPc, n, $sformatf("WP%0d masked range", n));
      // The Y address of the dual load
      set_wp(n, dl_y, 32'h0, 2'b01);
      go("resume");
      expect_wp(DlPc, n, $sformatf("WP%0d dual load Y", n));
      // Disabled
      set_wp(n, dl_y, 32'h0, 2'b00);
      go("resume");
      expect_none($sformatf("WP%0d disabled", n));
    end
    if (NUM_WP > 1) begin
      // Both match the same access: the lower index reports
      set_wp(0, ld_addr, 32'h0, 2'b01);
      set_wp(1, ld_addr, 32'h3, 2'b01);
      expect_wp(LdPc, 0, "two watchpoints on one access");
      set_wp(0, '0, '0, 2'b00);
      set_wp(1, '0, '0, 2'b00);
      go("resume");
    end
    od_dbg_log::check(env.cif.wp_commits > 0, "watchpoint hits committed");
  endtask
endclass
