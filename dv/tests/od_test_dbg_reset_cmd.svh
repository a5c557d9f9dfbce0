// od_test_dbg_reset_cmd (+dbg_seq=reset_cmd, program dbg_reset_cmd): CMD writes while the core
// is held in reset (doc/debug.rst, Resets, Commands while the core is held in reset). While
// the core alone is held in reset for 3000 core cycles (STATUS shows IN_RESET and CORE_RESET),
// each write is preceded by a STATUS read (so the coverage sees the in-reset state) and
// checked:
//   HALT, RESUME, STEP alone, RESUME + CLR_RESET, STEP + CLR_RESET    PSLVERR, ERR_RESET
//   CLR_RESET alone                                                  PSLVERR, ERR_RESET
//   two run commands (HALT + RESUME, RESUME + STEP, HALT + STEP,
//   all three with CLR_RESET)                                        PSLVERR, ERR_ILLEGAL
//   CMD = 0                                                          no error
// Every answer comes within the bound of a core-side debug register (doc/debug.rst, Accesses
// and latency; 9 debug cycles at 10 ns, 7 + ceil(8 * Tc / Td) in general, as in od_test_dbg_cdc),
// and after each refused write STATUS still reads IN_RESET and CORE_RESET without HALT_REQ
// (nothing changed). Then CTRL.HALT_ON_RESET is set during the reset and one more RESUME is
// refused: after the release the core halts on reset (cause RESET, DPC the boot address), so
// the refused RESUME cancelled nothing; CLR_RESET then clears CORE_RESET, and the second run is
// resumed and halted at WAIT 2.
class od_test_dbg_reset_cmd extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned TcorePs = 2500;
  localparam int unsigned ResetCycles = 3000;

  longint unsigned dbg_period_ps;
  int unsigned     bound;
  int unsigned     worst;

  function new();
    super.new("reset_cmd");
    worst = 0;
  endfunction

  virtual function void configure();
    dbg_period_ps = 10000;
    void'($value$plusargs("dbg_period_ps=%d", dbg_period_ps));
    bound = 7 + int'((longint'(8) * longint'(TcorePs) + dbg_period_ps - 1) / dbg_period_ps);
  endfunction

  task expect_status(input bit [31:0] value, input string what);
    bit [31:0] s;
    bit e;
    dbg.read_status(s, e);
    check(!e && s == value, $sformatf("%s: STATUS %08h (err %0b), expected %08h", what, s, e,
                                      value));
  endtask

  // One CMD write while the core is in reset, with its answer and latency
  task cmd_in_reset(input bit [31:0] bits, input bit [2:0] code, input string what);
    bit e;
    int unsigned l;
    expect_status(32'hC, {"before ", what});
    dbg.cmd(bits, e);
    l = int'(env.apb.last.latency());
    if (l > worst) worst = l;
    check(vif.rst_n === 1'b0, {what, ": the core reset ended before the command"});
    check(l <= bound, $sformatf("%s in reset: %0d debug cycles, bound %0d", what, l, bound));
    if (code == api::ERR_NONE) begin
      expect_ok(e, {what, " in reset"});
    end else begin
      expect_err(e, code, {what, " in reset"});
    end
    expect_status(32'hC, {"after ", what});
  endtask

  virtual task body();
    bit [31:0] dpc;
    bit [31:0] s;
    bit e;
    bit rst_done;
    wait_dbg_cycles(8);
    dbg.clr_reset();
    expect_status(32'h0, "STATUS after CLR_RESET");
    wait_at(1);
    mb.wait_core_cycles($urandom_range(200, 20));
    rst_done = 1'b0;
    fork
      begin
        env.reset_and_restart(ResetCycles, 1'b1);
        rst_done = 1'b1;
      end
    join_none
    wait_dbg_cycles(20);
    check(vif.rst_n === 1'b0, "the core reset ended before the checks");
    cmd_in_reset(api::CMD_HALT, api::ERR_RESET, "HALT");
    cmd_in_reset(api::CMD_RESUME, api::ERR_RESET, "RESUME");
    cmd_in_reset(api::CMD_STEP, api::ERR_RESET, "STEP");
    cmd_in_reset(api::CMD_CLR_RESET, api::ERR_RESET, "CLR_RESET");
    cmd_in_reset(api::CMD_RESUME | api::CMD_CLR_RESET, api::ERR_RESET, "RESUME + CLR_RESET");
    cmd_in_reset(api::CMD_STEP | api::CMD_CLR_RESET, api::ERR_RESET, "STEP + CLR_RESET");
    cmd_in_reset(api::CMD_HALT | api::CMD_RESUME, api::ERR_ILLEGAL, "HALT + RESUME");
    cmd_in_reset(api::CMD_RESUME | api::CMD_STEP, api::ERR_ILLEGAL, "RESUME + STEP");
    cmd_in_reset(api::CMD_HALT | api::CMD_STEP, api::ERR_ILLEGAL, "HALT + STEP");
    cmd_in_reset(32'hF, api::ERR_ILLEGAL, "HALT + RESUME + STEP + CLR_RESET");
    cmd_in_reset(32'h0, api::ERR_NONE, "CMD 0");
    // halt on reset, set during the reset; a refused RESUME does not cancel it
    dbg.set_ctrl(1'b1, 1'b0);
    check(!dbg.last_err, "CTRL write during a core reset");
    cmd_in_reset(api::CMD_RESUME, api::ERR_RESET, "RESUME with HALT_ON_RESET");
    check(vif.rst_n === 1'b0, "the core reset ended before the last check of the reset phase");
    while (!rst_done) wait_dbg_cycles(1);
    wait_halt_checked(api::CAUSE_RESET, dpc);
    check(dpc == cfg.boot_addr, $sformatf("DPC %08h after a halt on reset, boot address %08h",
                                          dpc, cfg.boot_addr));
    dbg.read_status(s, e);
    check(!e && s[api::ST_HALTED] && s[api::ST_CORE_RESET] && !s[api::ST_IN_RESET],
          $sformatf("STATUS %08h after the release (HALTED and CORE_RESET expected)", s));
    dbg.clr_reset();
    check(!dbg.last_err, "CLR_RESET after the release");
    dbg.read_status(s, e);
    check(!e && s[api::ST_HALTED] && !s[api::ST_CORE_RESET],
          $sformatf("STATUS %08h after CLR_RESET (CORE_RESET cleared)", s));
    dbg.set_ctrl(1'b0, 1'b0);
    resume_checked();
    // the second run
    wait_at(1);
    halt_at(2);
    resume_checked();
    $display("[%0t] reset_cmd: worst in-reset CMD answer %0d debug cycles (bound %0d)", $time,
             worst, bound);
  endtask

endclass
