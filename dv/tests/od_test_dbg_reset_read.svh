// od_test_dbg_reset_read (+dbg_seq=reset_read, program dbg_reset_sweep): a debug memory read
// that a core reset meets (doc/debug.rst, Resets, "Core reset, debug side running": the request
// in progress is answered with ERR_RESET and PSLVERR, no reset loses a crossing word; Register
// map: a refused access reads 0). A MEM_DATA word read must return its word, or end with PSLVERR,
// ERR = ERR_RESET and PRDATA 0, whatever the phase of the reset; a read without PSLVERR leaves
// ERR at 0. The core reset alone (rst_ni low for three core cycles, asserted 0.7 or 1.9 ns after
// a rising core clock edge; dbg_rst_ni high, ecc_init_i 0) is swept across the whole access, one
// reset per read, MEM_CTRL word size:
//   * AXI space: a word of the AXI slave agent's memory holding 0xC0DE1234 (read latency 8 core
//     cycles, AR always ready): the reset 0 .. 95 core cycles after the read is queued at the APB
//     agent, and 0 .. 31 core cycles after the read's AR handshake on the master port
//   * X DTCM: the program's word dbg_rs_xword (0xC0DE5678, never written; its address is a6 at
//     the first halt): the reset 0 .. 63 core cycles after the read is queued
// A wrong outcome is printed (WRONG lines of the log) and the sweeps go on; the count of each
// sweep is checked after the last one, so one run shows every failing phase of every sweep.
// Each word is read once without a reset first (its value). A read must complete within 2000
// core cycles of the reset release (else the sequence fails; the APB checker's hang bound and the
// cycle watchdog stay armed as well). The sweep must put at least one reset inside an access
// (the transfer not complete when the reset asserts) and see ERR_RESET at least once per target
// (a sweep that missed the access would check nothing). The program ends normally after the
// sweep (a7 set while halted).
class od_test_dbg_reset_read extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam bit [31:0] AxiAddr = 32'h8000_0240;
  localparam bit [31:0] AxiWord = 32'hC0DE_1234;
  localparam bit [31:0] XWord = 32'hC0DE_5678;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned AnswerLimit = 2000;    // core cycles after the release

  bit [31:0]   x_addr;
  int unsigned n_reads;
  int unsigned n_data;
  int unsigned n_err_reset;
  int unsigned n_inside;        // resets asserted while the read's transfer was in progress
  int unsigned n_bad;           // wrong outcomes of the current sweep
  string       first_bad;
  bit          verdicts[$];     // the checks of each sweep, made after the last sweep
  string       summaries[$];

  function new();
    super.new("reset_read");
    n_reads = 0;
    n_data = 0;
    n_err_reset = 0;
    n_inside = 0;
    n_bad = 0;
    first_bad = "";
  endfunction

  virtual function void configure();
    for (int unsigned b = 0; b < 4; b++) env.axi_slv.mem.wr(AxiAddr + 32'(b), AxiWord[8*b+:8]);
    env.axi_slv.drv.ar_ready_pct = 100;
    env.axi_slv.drv.r_lat_min = 8;
    env.axi_slv.drv.r_lat_max = 8;
  endfunction

  // ERR after a read: ERR_RESET (then cleared) after PSLVERR, 0 after a read that completed.
  // A wrong outcome is counted and printed; the sweep goes on, and its end fails the test with
  // the count and the first one (so that one run shows every failing phase).
  task check_outcome(input od_env_pkg::od_apb_txn t, input bit [31:0] word, input string what);
    bit [2:0] code;
    bit good;
    string msg;
    n_reads++;
    dbg.read_err(code);
    if (t.slverr) begin
      good = code == api::ERR_RESET && t.rdata == 32'h0;
      msg = $sformatf("%s: PSLVERR with ERR %0d (%s), PRDATA %08h; ERR_RESET and 0 expected",
                      what, code, api::err_name(code), t.rdata);
      if (code == api::ERR_RESET) n_err_reset++;
      dbg.clear_err();
    end else begin
      good = t.rdata == word && code == api::ERR_NONE;
      msg = $sformatf("%s: no PSLVERR, PRDATA %08h, ERR %0d (%s); the word %08h and ERR 0 %s",
                      what, t.rdata, code, api::err_name(code), word, "expected");
      if (t.rdata == word) n_data++;
    end
    n_checks++;
    if (!good) begin
      if (n_bad == 0) first_bad = msg;
      n_bad++;
      $display("[%0t] reset_read: WRONG %s", $time, msg);
    end
  endtask

  // Waits until the transfer completed; fails when it has not within AnswerLimit core cycles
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
  endtask

  // One MEM_DATA read with a core reset `delay` core cycles after the reference point: the
  // queueing of the read (axi_ref 0) or its AR handshake on the master port (axi_ref 1)
  task read_with_reset(input bit [31:0] word, input int unsigned delay, input bit axi_ref,
                       input int unsigned phase_ps, input string what, output bit ok);
    od_env_pkg::od_apb_txn t;
    bit seen_ar;
    t = new();
    t.addr = api::MEM_DATA;
    t.write = 1'b0;
    seen_ar = 1'b0;
    fork
      env.apb.xfer(t);
    join_none
    // align to a rising core clock edge
    @(posedge vif.clk);
    if (axi_ref) begin
      // the AR handshake is taken at the edge after the strobe that sees valid and ready
      while (!seen_ar && !t.done) begin
        @(posedge vif.smp);
        seen_ar = vif.axim_req.ar_valid && vif.axim_rsp.ar_ready;
        @(posedge vif.clk);
      end
      check(seen_ar, {what, ": the read completed without an AR handshake on the master port"});
    end
    repeat (delay) @(posedge vif.clk);
    if (!t.done && env.apb.vif.psel) n_inside++;
    env.reset_assert(1'b1, phase_ps);
    repeat (ResetCycles) @(posedge vif.clk);
    env.reset_release();
    wait_answer(t, what, ok);
    if (ok) check_outcome(t, word, what);
  endtask

  task sweep(input bit [31:0] addr, input bit [31:0] word, input int unsigned max_delay,
             input bit axi_ref, input string name);
    bit [31:0] v;
    bit e;
    bit ok;
    int unsigned n_err0;
    n_err0 = n_err_reset;
    n_bad = 0;
    dbg.mem_setup(addr, 2, 1'b0, e);
    expect_ok(e, {name, ": MEM_ADDR and MEM_CTRL writes"});
    dbg.rd(api::MEM_DATA, v, e);
    check(!e && v == word, $sformatf("%s: read without a reset gives %08h (PSLVERR %0b), %s %08h",
                                     name, v, e, "expected", word));
    for (int unsigned d = 0; d <= max_delay; d++) begin
      for (int unsigned p = 0; p < 2; p++) begin
        string what;
        what = $sformatf("%s, reset %0d core cycles after the %s + %0d ps", name, d,
                         axi_ref ? "AR handshake" : "queueing of the read", (p != 0) ? 1900 : 700);
        read_with_reset(word, d, axi_ref, (p != 0) ? 1900 : 700, what, ok);
        if (!ok || env.st.done) return;
      end
    end
    verdicts.push_back(n_bad == 0);
    summaries.push_back($sformatf("%s: %0d of %0d reset phases gave a wrong outcome; the first: %s",
                                  name, n_bad, 2 * (max_delay + 1), first_bad));
    verdicts.push_back(n_err_reset > n_err0);
    summaries.push_back({name, ": no read of the sweep ended with ERR_RESET"});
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
    // an output of the call that this test does not need
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e;
    wait_at(1);
    halt_and_wait(dpc);
    dbg.read_gpr(16, x_addr, e);
    expect_ok(e, "a6 read (address of dbg_rs_xword)");
    resume_checked();
    // every sweep runs; their checks follow the last one (a failed check ends the test)
    sweep(AxiAddr, AxiWord, 95, 1'b0, "AXI word");
    sweep(AxiAddr, AxiWord, 31, 1'b1, "AXI word (AR reference)");
    sweep(x_addr, XWord, 63, 1'b0, "X DTCM word");
    if (env.st.done) return;
    foreach (verdicts[i]) check(verdicts[i], summaries[i]);
    check(n_inside != 0, "no reset of the sweep asserted while a read was in progress");
    $display("[%0t] reset_read: %0d reads across a core reset: %0d with the word, %0d %s, %0d %s",
             $time, n_reads, n_data, n_err_reset, "ERR_RESET", n_inside,
             "resets inside an access");
    end_program();
  endtask

endclass
