// od_test_dbg_reset_ebreak (+dbg_seq=reset_ebreak, program dbg_reset_ebreak): a debug reset
// alone (dbg_rst_ni) that meets an EBREAK under CTRL.EBREAK_HALT while the core runs
// (doc/debug.rst, Resets, "Debug reset, core running": the configuration returns to its reset
// values, the halt request drops, a halted core resumes at its debug PC and runs on; Run
// control, EBREAK). Each pass: the sequence sets EBREAK_HALT while the core is halted at WAIT 1,
// resumes, and asserts dbg_rst_ni d core cycles after the program's SYNC 2 retires (the sequence
// waits for it before it comes, the program's delay loop after WAIT 1; d = 0 .. 24, each
// at two points of the core cycle: 0.3 + 0.55 k ns after a rising core clock edge, k = 0 .. 3,
// never at an edge), held for three debug cycles. What the page requires, whichever side of
// the EBREAK's arrival in W the reset falls on:
//   * the core runs on: it reaches the next WAIT 1, STATUS shows neither HALTED nor HALT_REQ
//     after the reset, CTRL and CAUSE read their reset value 0
//   * the EBREAK takes the breakpoint exception exactly once (with EBREAK_HALT cleared, also
//     after a halt that the reset released at DPC = the EBREAK): the program checks the trap
//     count, mcause 3 and mepc after every pass, the scoreboard every retired instruction
//   * the debug controls as the core takes them (EBREAK_HALT, the halt request) change only at
//     core clock edges: od_dbg_rdc_checker (every test) fails at a change between two edges
// The sweep must straddle the EBREAK's arrival: at least one pass in which the core halted on
// the EBREAK before the reset (halted_o rose) and one in which it did not.
class od_test_dbg_reset_ebreak extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned MaxDelay = 24;

  int unsigned n_halted_first;
  int unsigned n_running;

  function new();
    super.new("reset_ebreak");
    n_halted_first = 0;
    n_running = 0;
  endfunction

  task expect_reg(input bit [15:0] addr, input bit [31:0] value, input string what);
    bit [31:0] v;
    bit e;
    dbg.rd(addr, v, e);
    check(!e && v == value, $sformatf("%s: %04h reads %08h (PSLVERR %0b), expected %08h", what,
                                      addr, v, e, value));
  endtask

  // dbg_rst_ni low `delay` core cycles after the call plus offset_ps after that rising edge,
  // for three debug cycles; released between debug clock edges
  task debug_reset_at(input int unsigned delay, input int unsigned offset_ps);
    @(posedge vif.clk);
    repeat (delay) @(posedge vif.clk);
    #(real'(offset_ps) * 1ps);
    vif.dbg_rst_n = 1'b0;
    repeat (3) @(negedge vif.dbg_clk);
    #(1.3ns);
    vif.dbg_rst_n = 1'b1;
  endtask

  task one_pass(input int unsigned delay, input int unsigned offset_ps, input bit last);
    // an output of the call that this test does not need
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] s;
    bit e;
    longint unsigned h0;
    string what;
    what = $sformatf("debug reset %0d core cycles after SYNC 2 + %0d ps", delay, offset_ps);
    halt_at_point(1, dpc);
    if (last) begin
      dbg.write_gpr(17, 32'd2, e);
      expect_ok(e, "a7 = 2 (end of the passes)");
      resume_checked();
      return;
    end
    dbg.set_ctrl(1'b0, 1'b1);
    expect_ok(dbg.last_err, "CTRL write (EBREAK_HALT)");
    resume_checked();
    // the sweep's reference is SYNC 2 as it retires: the sequence must wait for it before it
    // comes (the program's delay loop), so the delays count from the same event in every pass
    check(mb.cmds.size() == 0, {what, ": SYNC 2 came before the sequence waited for it"});
    wait_at(2);
    h0 = mb.n_enter;
    debug_reset_at(delay, offset_ps);
    if (mb.n_enter != h0) n_halted_first++;
    else n_running++;
    // the debug side out of reset (two debug cycles of its synchronizer), then the checks
    wait_dbg_cycles(12);
    dbg.read_status(s, e);
    check(!e && !s[api::ST_HALTED] && !s[api::ST_HALT_REQ],
          $sformatf("%s: STATUS %08h (PSLVERR %0b); the core must run on", what, s, e));
    expect_reg(api::CTRL, 32'h0, what);
    expect_reg(api::CAUSE, 32'h0, what);
  endtask

  virtual task body();
    int unsigned k;
    k = 0;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned d = 0; d <= MaxDelay; d++) begin
        one_pass(d, 300 + 550 * ((d + 2 * pass) % 4), 1'b0);
        if (env.st.done) return;
        k++;
      end
    end
    check(n_halted_first != 0, "no pass in which the EBREAK halted the core before the reset");
    check(n_running != 0, "no pass in which the reset came before the EBREAK halted the core");
    $display("[%0t] reset_ebreak: %0d passes, %0d halted on the EBREAK before the reset, %0d not",
             $time, k, n_halted_first, n_running);
    one_pass(0, 0, 1'b1);
  endtask

endclass
