// od_test_dbg_seq: base class of the debug sequences that od_test_dbg runs (+dbg_seq=NAME).
// A sequence drives the debug port through the environment's od_dbg_api (env.dbg), follows the
// program through the debug mailbox (env.dbg_mbox: SYNC and WAIT points, retired PCs, the next
// PC of the last retired instruction) and checks what doc/debug.rst specifies. Register and
// memory values that depend on the program are checked by the debug predictor against the
// reference model; a sequence checks what the page fixes (field values, error codes, DPC,
// causes, latencies). Helpers:
//   check(cond, msg)            fails the test with the sequence's name
//   expect_ok / expect_err      the last transfer ended without / with PSLVERR, and for an
//                               error, the ERR code that the page gives (ERR cleared after)
//   halt_and_wait(cause)        HALT, wait for HALTED, check CAUSE and that DPC is the next PC
//                               of the last retired instruction
//   resume_checked()            RESUME; STATUS no longer HALTED after it; the first retired
//                               instruction is the one at DPC
//   release_wait()              a7 = 1 (the program's WAIT spin ends on resume)
// The sequence sets `finished` when its body returns; the test fails when the program ends
// first, or when the program expected more halts (EXPECT) than halt_count.
virtual class od_test_dbg_seq;

  string                     name;
  od_env_pkg::od_env         env;
  od_env_pkg::od_dbg_api     dbg;
  od_env_pkg::od_dbg_mbox    mb;
  od_env_pkg::od_tb_cfg      cfg;
  virtual od_tb_if           vif;
  bit                        finished;
  int unsigned               halt_count;
  int unsigned               n_checks;
  int unsigned               halt_limit;    // debug cycles a halt may take to be reported

  function new(string n);
    name = n;
    finished = 1'b0;
    halt_count = 0;
    n_checks = 0;
    halt_limit = 400;
  endfunction

  function void bind_env(od_env_pkg::od_env e, virtual od_tb_if v);
    env = e;
    dbg = e.dbg;
    mb = e.dbg_mbox;
    cfg = e.cfg;
    vif = v;
  endfunction

  // Before the program is loaded and reset released (agent settings, error regions)
  virtual function void configure();
  endfunction

  pure virtual task body();

  task run();
    body();
    finished = 1'b1;
    $display("[%0t] debug sequence %s finished: %0d checks, %0d halts", $time, name, n_checks,
             halt_count);
  endtask

  function void check(bit cond, string msg);
    n_checks++;
    if (!cond) env.st.fail({"debug ", name}, msg);
  endfunction

  task wait_dbg_cycles(input int unsigned n);
    repeat (n) @(posedge env.apb.vif.clk);
  endtask

  // configuration figures of the page (ID register)
  function int unsigned num_bp();
    return cfg.dut_cfg.num_breakpoints;
  endfunction

  function int unsigned num_wp();
    return cfg.dut_cfg.num_watchpoints;
  endfunction

  // The ERR code after a refused access: code expected, then ERR cleared
  task expect_err_code(input bit [2:0] code, input string what);
    bit [2:0] c;
    dbg.read_err(c);
    check(c == code, $sformatf("%s: ERR = %0d (%s), the page gives %0d (%s)", what, c,
                               od_env_pkg::od_dbg_api::err_name(c), code,
                               od_env_pkg::od_dbg_api::err_name(code)));
    dbg.clear_err();
  endtask

  task expect_err(input bit err, input bit [2:0] code, input string what);
    check(err, {what, ": no PSLVERR"});
    expect_err_code(code, what);
  endtask

  function void expect_ok(bit err, string what);
    check(!err, {what, ": PSLVERR"});
  endfunction

  // Expected DPC: the next PC of the last instruction that left W, the boot address if none
  function bit [31:0] expected_dpc();
    return mb.any_retired ? mb.last_next_pc : cfg.boot_addr;
  endfunction

  // Waits for HALTED; checks CAUSE and DPC; returns DPC
  task wait_halt_checked(input bit [2:0] cause, output bit [31:0] dpc);
    bit ok;
    bit e;
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] c;
    /* verilator lint_on UNUSEDSIGNAL */
    dbg.wait_halted(halt_limit, ok);
    check(ok, $sformatf("no halt within %0d debug cycles (cause %s expected)", halt_limit,
                        od_env_pkg::od_dbg_api::cause_name(cause)));
    if (!ok) return;
    halt_count++;
    dbg.read_cause(c, e);
    expect_ok(e, "CAUSE read");
    check(c[2:0] == cause, $sformatf("CAUSE = %s, expected %s",
                                     od_env_pkg::od_dbg_api::cause_name(c[2:0]),
                                     od_env_pkg::od_dbg_api::cause_name(cause)));
    dbg.read_dpc(dpc, e);
    expect_ok(e, "DPC read");
    check(dpc == expected_dpc(), $sformatf({"DPC = %08h, the next PC of the last retired ",
                                            "instruction is %08h"}, dpc, expected_dpc()));
  endtask

  task halt_and_wait(output bit [31:0] dpc);
    bit e;
    dbg.cmd(od_env_pkg::od_dbg_api::CMD_HALT, e);
    expect_ok(e, "CMD HALT");
    wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_HALT, dpc);
  endtask

  // RESUME: the core has left the halted state when the transfer completes (halted_o fell), a
  // STATUS read after it shows no halt unless the core halted again since (halted_o rose
  // again, a new halt: a breakpoint right after the resume); the first instruction to retire is
  // the one at the debug PC
  task resume_checked();
    bit e;
    bit [31:0] s;
    bit [31:0] dpc;
    longint unsigned l0;
    longint unsigned h0;
    dbg.read_dpc(dpc, e);
    expect_ok(e, "DPC read before resume");
    mb.arm_next();
    l0 = mb.n_leave;
    h0 = mb.n_enter;
    dbg.cmd(od_env_pkg::od_dbg_api::CMD_RESUME, e);
    expect_ok(e, "CMD RESUME");
    check(mb.n_leave != l0, "RESUME completed before the core left the halted state");
    dbg.read_status(s, e);
    if (mb.n_enter == h0) begin
      check(!e && !s[od_env_pkg::od_dbg_api::ST_HALTED] &&
            !s[od_env_pkg::od_dbg_api::ST_HALT_REQ],
            $sformatf("STATUS %08h after RESUME completed (HALTED or HALT_REQ still set)", s));
    end
    fork
      begin
        mb.wait_next();
        check(mb.next_pc == dpc, $sformatf("first instruction after resume at %08h, DPC was %08h",
                                           mb.next_pc, dpc));
      end
    join_none
  endtask

  task release_wait();
    bit e;
    dbg.write_gpr(17, 32'd1, e);
    expect_ok(e, "a7 write (release of the program's WAIT)");
  endtask

  // Waits for the SYNC or WAIT command of a point (strict: an earlier other point fails)
  task wait_at(input int unsigned point);
    bit [7:0] code;
    mb.wait_point(point, 1'b1, code);
    check(code == od_env_pkg::od_dbg_mbox::CMD_SYNC || code == od_env_pkg::od_dbg_mbox::CMD_WAIT,
          $sformatf("point %0d reached with command %02h", point, code));
  endtask

  // halt_at_point without the DPC (checked halfword aligned)
  task halt_at(input int unsigned point);
    bit [31:0] dpc;
    halt_at_point(point, dpc);
    check(dpc[0] == 1'b0, $sformatf("odd DPC %08h", dpc));
  endtask

  // Wait for a WAIT point, halt, release it (a7 = 1), run `work` in the caller, then resume:
  // the caller does halt_at_point(), its work, then resume_checked().
  task halt_at_point(input int unsigned point, output bit [31:0] dpc);
    bit [7:0] code;
    mb.wait_point(point, 1'b1, code);
    halt_and_wait(dpc);
    if (code == od_env_pkg::od_dbg_mbox::CMD_WAIT) release_wait();
  endtask

endclass
