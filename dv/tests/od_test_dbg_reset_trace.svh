// od_test_dbg_reset_trace (+dbg_seq=reset_trace, program dbg_reset_sweep): trace-register
// accesses through the debug APB window (doc/trace.rst, Registers: debug APB offset 0x3800 + x;
// doc/debug.rst, Register map: the trace window is part of the debug APB map) while the core is
// reset alone (doc/debug.rst, Resets: a request made while the core is in reset is answered; APB
// has no time-out). Every transfer must complete, with PSLVERR or with the register's value, and
// the window must work after the release. TRRAMSZ (x = 0x24) reads Cfg.trace_ram_bytes (8192 in
// npu-control, 1024 in sensor-hub):
//   * TRRAMSZ read while the core runs: its value
//   * the core held in reset (rst_ni low, dbg_rst_ni high); 40 core cycles later a STATUS read
//     (IN_RESET and CORE_RESET set), then a TRRAMSZ read; the reset held 400 more core cycles and
//     released; the read must have completed by 2000 core cycles after the release. Then
//     TRRAMSZ reads its value, a TRSYNC (x = 0x0C) write of 0x40 reads back 0x40 (its reset value
//     0x100 written back), STATUS and CTRL of the debug unit answer
//   * a sweep: a TRRAMSZ read with a core reset (six core cycles, asserted 0.7 or 1.9 ns after a
//     rising core clock edge) 0 .. 47 core cycles after the read is queued; each read must
//     complete within 2000 core cycles of the release, with PSLVERR or the value, and a TRRAMSZ
//     read after it gives the value. At least one reset must fall inside a transfer.
// A transfer that never completes fails the test here (and would stop the APB checker's hang
// bound and the cycle watchdog). The program ends normally after the sweep.
class od_test_dbg_reset_trace extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam bit [15:0] TrBase = 16'h3800;
  localparam bit [15:0] TrSync = TrBase + 16'h0C;
  localparam bit [15:0] TrRamSz = TrBase + 16'h24;
  localparam bit [31:0] TrSyncReset = 32'h0000_0100;
  localparam int unsigned AnswerLimit = 2000;    // core cycles after the release

  int unsigned n_inside;
  int unsigned n_err;
  int unsigned n_value;

  function new();
    super.new("reset_trace");
    n_inside = 0;
    n_err = 0;
    n_value = 0;
  endfunction

  function bit [31:0] ram_bytes();
    return cfg.dut_cfg.trace_ram_bytes;
  endfunction

  // Waits until the transfer completed; fails when it has not within AnswerLimit core cycles
  task wait_answer(input od_env_pkg::od_apb_txn t, input string what, output bit ok);
    int unsigned n;
    n = 0;
    while (!t.done && n < AnswerLimit) begin
      @(posedge vif.clk);
      n++;
    end
    ok = t.done;
    check(ok, $sformatf("%s: no answer (PREADY) %0d core cycles after the core reset release",
                        what, AnswerLimit));
  endtask

  function void check_ramsz_answer(od_env_pkg::od_apb_txn t, string what);
    if (t.slverr) begin
      n_err++;
    end else begin
      check(t.rdata == ram_bytes(), $sformatf("%s: TRRAMSZ reads %0d, Cfg.trace_ram_bytes is %0d",
                                              what, t.rdata, ram_bytes()));
      n_value++;
    end
  endfunction

  task expect_ramsz(input string what);
    bit [31:0] v;
    bit e;
    dbg.rd(TrRamSz, v, e);
    check(!e && v == ram_bytes(), $sformatf("%s: TRRAMSZ reads %0d (PSLVERR %0b), expected %0d",
                                            what, v, e, ram_bytes()));
  endtask

  task window_works(input string what);
    bit [31:0] v;
    bit e;
    expect_ramsz(what);
    dbg.wr(TrSync, 32'h40, e);
    expect_ok(e, {what, ": TRSYNC write"});
    dbg.rd(TrSync, v, e);
    check(!e && v == 32'h40, $sformatf("%s: TRSYNC reads %08h (PSLVERR %0b) after writing 0x40",
                                       what, v, e));
    dbg.wr(TrSync, TrSyncReset, e);
    expect_ok(e, {what, ": TRSYNC write of its reset value"});
    dbg.read_status(v, e);
    expect_ok(e, {what, ": STATUS read"});
    dbg.rd(api::CTRL, v, e);
    expect_ok(e, {what, ": CTRL read"});
  endtask

  // The reported case: a TRRAMSZ read issued while the core is held in reset
  task read_in_reset();
    od_env_pkg::od_apb_txn t;
    bit [31:0] s;
    bit e;
    bit ok;
    env.reset_assert(1'b1);
    repeat (40) @(posedge vif.clk);
    dbg.read_status(s, e);
    check(!e && s[api::ST_IN_RESET] && s[api::ST_CORE_RESET],
          $sformatf("STATUS %08h (PSLVERR %0b) during a core reset (IN_RESET, CORE_RESET)", s, e));
    t = new();
    t.addr = TrRamSz;
    t.write = 1'b0;
    fork
      env.apb.xfer(t);
    join_none
    repeat (400) @(posedge vif.clk);
    check(vif.rst_n === 1'b0, "the core reset ended early");
    env.reset_release();
    wait_answer(t, "TRRAMSZ read issued during a core reset", ok);
    if (!ok) return;
    check_ramsz_answer(t, "TRRAMSZ read issued during a core reset");
    window_works("after the core reset");
  endtask

  task sweep();
    for (int unsigned d = 0; d < 48; d++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        od_env_pkg::od_apb_txn t;
        string what;
        bit ok;
        what = $sformatf("TRRAMSZ read, core reset %0d core cycles after its queueing + %0d ps",
                         d, (p != 0) ? 1900 : 700);
        t = new();
        t.addr = TrRamSz;
        t.write = 1'b0;
        fork
          env.apb.xfer(t);
        join_none
        @(posedge vif.clk);
        repeat (d) @(posedge vif.clk);
        if (!t.done && env.apb.vif.psel) n_inside++;
        env.reset_assert(1'b1, (p != 0) ? 1900 : 700);
        repeat (6) @(posedge vif.clk);
        env.reset_release();
        wait_answer(t, what, ok);
        if (!ok || env.st.done) return;
        check_ramsz_answer(t, what);
        expect_ramsz({what, ", the read after it"});
      end
    end
    check(n_inside != 0, "no reset of the sweep asserted while a trace transfer was in progress");
  endtask

  task end_program();
    // an output of the call that this test does not need
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    wait_at(1);
    halt_and_wait(dpc);
    release_wait();
    resume_checked();
  endtask

  virtual task body();
    wait_at(1);
    expect_ramsz("core running");
    read_in_reset();
    if (env.st.done) return;
    sweep();
    if (env.st.done) return;
    $display("[%0t] reset_trace: trace reads across a core reset: %0d PSLVERR, %0d values, %0d %s",
             $time, n_err, n_value, n_inside, "resets inside a transfer");
    end_program();
  endtask

endclass
