// od_test_dbg_reset_mem: base of the debug-reset sweeps over debug memory accesses
// (od_test_dbg_reset_tcm_wr, od_test_dbg_reset_axi_rd; program dbg_reset_access). What
// doc/debug.rst gives for a debug reset alone (dbg_rst_ni) while the core runs (Resets, "Debug
// reset, core running"): the APB slave, the crossings and od_dbg_exec are reset, and the
// operation in progress is abandoned by the debug side; an operation that od_dbg_access accepted
// before the synchronized debug reset runs to its end on the core's ports and its result is
// dropped; one that od_dbg_exec started in the last two or three core cycles before the reset
// may or may not be accepted, so one started earlier has been accepted. An APB transfer whose
// access phase continues across the reset is handled as a new access after the reset, when
// MEM_ADDR and MEM_CTRL hold their reset values (they live in the debug domain; Register map:
// MEM_ADDR 0, MEM_CTRL SIZE 2, AUTOINC 0). A MEM_DATA transfer that has not completed (PREADY)
// when the reset asserts is therefore performed again after it as a word access at address 0,
// the boot address of the ITCM; one that had completed is not repeated. The sequences check that
// outcome for every phase, that MEM_ADDR and MEM_CTRL read their reset values after it, that the
// core runs on (the scoreboard compares every retired instruction with the reference model, and
// the program ends normally), that nothing hangs (every transfer completes within AnswerLimit
// core cycles of the reset release) and that every debug output into the core changes only at
// core clock edges (od_dbg_rdc_checker, every test).
// Helpers:
//   setup()                 halts at SYNC 1, reads the block addresses (a4, a5, a6), resumes,
//                           reads the word at address 0 (checked by the debug predictor);
//                           starts the edge counter and the watcher of the operation start
//   start_xfer(t)           queues one transfer; returns at the next rising core clock edge
//   wait_start(t, seen)     until the operation start of od_dbg_exec shows (t_start: the rising
//                           core clock edge after which it shows)
//   wait_shown(t, what, seen) until a debug request shows (t_shown: its edge); what selects it
//   at_delay(t_ref, d, off) until d core cycles after the edge t_ref, plus off_ps
//   reset_now(t, off, ...)  dbg_rst_ni low off_ps from now (0: at once) for three debug cycles,
//                           released between debug clock edges; records whether t had
//                           completed and whether the operation had started three or more
//                           core cycles before (started_early: accepted, by the page)
//   wait_answer(t, ...)     t completes within AnswerLimit core cycles, else the test fails
//   check_mem_regs(what)    MEM_ADDR and MEM_CTRL read their reset values
//   outcome(good, msg)      counts a wrong outcome and prints it (WRONG lines of the log); the
//                           sequence checks the count after its last phase, so one run shows
//                           every failing phase
//   check_word0(t, ...)     the word at address 0 after a phase (restored when changed)
virtual class od_test_dbg_reset_mem extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned AnswerLimit = 2000;    // core cycles after the release
  localparam int unsigned ResetDbgCycles = 3;
  // an operation that od_dbg_exec started in the last AcceptWindow core cycles before the reset
  // may or may not be accepted (doc/debug.rst, Resets); the reset never falls on an edge, so
  // AcceptWindow edges after the start mean more than AcceptWindow cycles
  localparam int unsigned AcceptWindow = 3;
  localparam realtime SettlePs = 20ps;          // sampling point after a rising core clock edge

  typedef enum int unsigned {
    SHOW_ITCM,
    SHOW_XDTCM,
    SHOW_YDTCM,
    SHOW_BIU
  } show_e;
  localparam int unsigned ItcmValid = $bits(od_tcm_pkg::od_itcm_req_t) - 1;
  localparam int unsigned DtcmValid = $bits(od_tcm_pkg::od_dtcm_req_t) - 1;
  localparam int unsigned BiuValid = $bits(od_dbg_pkg::od_dbg_biu_req_t) - 1;

  bit [31:0]   blk[3];          // ITCM, X DTCM and Y DTCM block of the program
  bit [31:0]   word0;           // the word at address 0 before the sweeps
  realtime     t_smp;           // last sampling strobe of the APB agent
  realtime     t_edge;          // last rising core clock edge
  longint unsigned n_edge;      // rising core clock edges so far
  bit          start_seen;      // the operation start showed since start_xfer
  longint unsigned start_edge;  // n_edge of the edge after which it showed
  realtime     t_start;         // that edge
  realtime     t_shown;         // edge after which the request of wait_shown showed
  bit          started_early;   // at reset_now: started more than AcceptWindow cycles before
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
    t_edge = 0;
    n_edge = 0;
    start_seen = 1'b0;
    start_edge = 0;
    t_start = 0;
    t_shown = 0;
    started_early = 1'b0;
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
      forever begin
        @(posedge vif.clk);
        t_edge = $realtime;
        n_edge++;
      end
      // the operation start, sampled after each edge has settled
      forever begin
        @(posedge vif.clk);
        #(SettlePs / 2);
        if (vif.dbg_exec_op_start && !start_seen) begin
          start_seen = 1'b1;
          start_edge = n_edge;
          t_start = t_edge;
        end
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
    start_seen = 1'b0;
    fork
      env.apb.xfer(t);
    join_none
    @(posedge vif.clk);
  endtask

  function bit shown(show_e w);
    case (w)
      SHOW_ITCM: return vif.dbg_itcm_req[ItcmValid];
      SHOW_XDTCM: return vif.dbg_xdtcm_req[DtcmValid];
      SHOW_YDTCM: return vif.dbg_ydtcm_req[DtcmValid];
      default: return vif.dbg_biu_req[BiuValid];
    endcase
  endfunction

  task wait_start(input od_env_pkg::od_apb_txn t, output bit seen);
    int unsigned n;
    n = 0;
    while (!start_seen && !t.done && n < AnswerLimit) begin
      @(posedge vif.clk);
      #(SettlePs);
      n++;
    end
    seen = start_seen;
  endtask

  task wait_shown(input od_env_pkg::od_apb_txn t, input show_e w, output bit seen);
    int unsigned n;
    n = 0;
    seen = shown(w);
    while (!seen && !t.done && n < AnswerLimit) begin
      @(posedge vif.clk);
      #(SettlePs);
      seen = shown(w);
      n++;
    end
    t_shown = t_edge;
  endtask

  // d core cycles after the rising edge t_ref, plus off_ps; called SettlePs after that edge
  task at_delay(input realtime t_ref, input int unsigned d, input int unsigned off_ps);
    if (d == 0) begin
      if (t_ref + real'(off_ps) * 1ps > $realtime) #(t_ref + real'(off_ps) * 1ps - $realtime);
    end else begin
      repeat (d) @(posedge vif.clk);
      #(real'(off_ps) * 1ps);
    end
  endtask

  // dbg_rst_ni low off_ps from now, for three debug cycles, released 1.3 ns after a falling
  // debug clock edge. done_before: t had completed when the reset asserted; unsure: the reset
  // asserted at the APB agent's sampling strobe (either outcome is then right).
  task reset_now(input od_env_pkg::od_apb_txn t, input int unsigned off_ps, output bit done_before,
                 output bit unsure);
    if (off_ps != 0) #(real'(off_ps) * 1ps);
    done_before = t.done;
    unsure = t_smp == $realtime;
    started_early = start_seen && (n_edge - start_edge >= longint'(AcceptWindow));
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

  // MEM_ADDR and MEM_CTRL after a debug reset: their reset values (the transfer repeated after
  // the reset is a word access at MEM_ADDR 0 without AUTOINC, so it leaves them)
  task check_mem_regs(input string what);
    bit [31:0] a;
    bit [31:0] c;
    bit ea;
    bit ec;
    dbg.rd(api::MEM_ADDR, a, ea);
    dbg.rd(api::MEM_CTRL, c, ec);
    outcome(!ea && !ec && a == 32'h0 && c == api::MEM_CTRL_RESET,
            $sformatf("%s: after the reset MEM_ADDR reads %08h and MEM_CTRL %08h %s %0b %0b), %s",
                      what, a, c, "(PSLVERR", ea, ec, "expected their reset values 0 and 2"));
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
