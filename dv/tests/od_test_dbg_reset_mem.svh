// od_test_dbg_reset_mem: base of the debug-reset sweeps over debug memory accesses
// (od_test_dbg_reset_tcm_wr, od_test_dbg_reset_axi_rd; program dbg_reset_access). What
// doc/debug.rst gives for a debug reset alone (dbg_rst_ni) while the core runs (Resets, "Debug
// reset, core running"): the APB slave, the crossings, od_dbg_exec and od_dbg_access are reset,
// an operation in progress is abandoned, a debug write in its write cycle may or may not take
// place, and an APB transfer whose access phase continues across the reset is handled as a new
// access after the reset, when MEM_ADDR and MEM_CTRL hold their reset values (Register map:
// MEM_ADDR 0, MEM_CTRL SIZE 2). A MEM_DATA transfer that has not completed (PREADY) when the
// reset asserts is therefore performed again after it as a word access at address 0, the boot
// address of the ITCM; one that had completed is not repeated. The sequences check that outcome
// for every phase, that the core runs on (the scoreboard compares every retired instruction with
// the reference model, and the program ends normally), that nothing hangs (every transfer
// completes within AnswerLimit core cycles of the reset release) and that every debug output
// into the core changes only at core clock edges (od_dbg_rdc_checker, every test).
// Helpers:
//   setup()                 halts at SYNC 1, reads the block addresses (a4, a5, a6), resumes,
//                           reads the word at address 0 (checked by the debug predictor)
//   start_xfer(t)           queues one transfer; returns at the next rising core clock edge
//   reset_now(t, off, ...)  dbg_rst_ni low off_ps from now (0: at once) for three debug cycles,
//                           released between debug clock edges; records whether t had
//                           completed
//   wait_answer(t, ...)     t completes within AnswerLimit core cycles, else the test fails
//   outcome(good, msg)      counts a wrong outcome and prints it (WRONG lines of the log); the
//                           sequence checks the count after its last phase, so one run shows
//                           every failing phase
//   check_word0(t, ...)     the word at address 0 after a phase (restored when changed)
virtual class od_test_dbg_reset_mem extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned AnswerLimit = 2000;    // core cycles after the release
  localparam int unsigned ResetDbgCycles = 3;

  bit [31:0]   blk[3];          // ITCM, X DTCM and Y DTCM block of the program
  bit [31:0]   word0;           // the word at address 0 before the sweeps
  realtime     t_smp;           // last sampling strobe of the APB agent
  int unsigned n_phases;
  int unsigned n_redone;        // transfers not complete at the reset (performed again)
  int unsigned n_bad;
  string       first_bad;

  function new(string n);
    super.new(n);
    n_phases = 0;
    n_redone = 0;
    n_bad = 0;
    first_bad = "";
    t_smp = 0;
  endfunction

  task setup();
    // an output of the call that this test does not need
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e;
    fork
      forever begin
        @(posedge env.apb.vif.smp);
        t_smp = $realtime;
      end
    join_none
    wait_at(1);
    halt_and_wait(dpc);
    for (int unsigned i = 0; i < 3; i++) begin
      dbg.read_gpr(14 + i, blk[i], e);
      expect_ok(e, $sformatf("a%0d read (block address)", 4 + i));
    end
    resume_checked();
    dbg.mem_read(32'h0, 2, word0, e);
    expect_ok(e, "read of the word at address 0");
  endtask

  task start_xfer(input od_env_pkg::od_apb_txn t);
    fork
      env.apb.xfer(t);
    join_none
    @(posedge vif.clk);
  endtask

  // dbg_rst_ni low off_ps from now, for three debug cycles, released 1.3 ns after a falling
  // debug clock edge. done_before: t had completed when the reset asserted; unsure: the reset
  // asserted at the APB agent's sampling strobe (either outcome is then right).
  task reset_now(input od_env_pkg::od_apb_txn t, input int unsigned off_ps, output bit done_before,
                 output bit unsure);
    if (off_ps != 0) #(real'(off_ps) * 1ps);
    done_before = t.done;
    unsure = t_smp == $realtime;
    vif.dbg_rst_n = 1'b0;
    repeat (ResetDbgCycles) @(negedge vif.dbg_clk);
    #(1.3ns);
    vif.dbg_rst_n = 1'b1;
    n_phases++;
    if (!done_before) n_redone++;
  endtask

  task wait_answer(input od_env_pkg::od_apb_txn t, input string what, output bit ok);
    int unsigned n;
    n = 0;
    while (!t.done && n < AnswerLimit) begin
      @(posedge vif.clk);
      n++;
    end
    ok = t.done;
    check(ok, $sformatf("%s: no answer (PREADY) %0d core cycles after the reset release", what,
                        AnswerLimit));
    if (ok) outcome(!t.slverr, {what, ": PSLVERR; the access (or its repetition at MEM_ADDR 0 ",
                                "after the reset) must succeed"});
  endtask

  function void outcome(bit good, string msg);
    n_checks++;
    if (!good) begin
      if (n_bad == 0) first_bad = msg;
      n_bad++;
      $display("[%0t] %s: WRONG %s", $time, name, msg);
    end
  endfunction

  // The word at address 0 after a phase: the transfer's word when it was performed again after
  // the reset, else unchanged. Restored when changed, so that the next phase starts from it.
  task check_word0(input od_env_pkg::od_apb_txn t, input bit done_before, input bit unsure,
                   input string what);
    bit [31:0] v;
    bit [31:0] want;
    bit e;
    want = (done_before || !t.write) ? word0 : t.wdata;
    dbg.mem_read(32'h0, 2, v, e);
    outcome(!e && (v == want || (unsure && (v == word0 || v == t.wdata))),
            $sformatf("%s: the word at address 0 reads %08h (PSLVERR %0b), expected %08h (%s)",
                      what, v, e, want, done_before ? "the transfer had completed" :
                      "the transfer was performed again at MEM_ADDR 0"));
    if (v != word0) begin
      dbg.mem_write(32'h0, 2, word0, e);
      expect_ok(e, {what, ": restore of the word at address 0"});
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

endclass
