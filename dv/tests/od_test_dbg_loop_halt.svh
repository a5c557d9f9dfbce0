// od_test_dbg_loop_halt: halts and resumes at random cycles while hardware loops and the MAC
// run (+dbg_seq=loop_halt, program cases/dbg_loop_halt.S; doc/debug.rst, Run control). Between
// the program's SYNC 1 and SYNC 2 the sequence waits a random number of core cycles (10 to 300,
// $urandom on the test's fixed seed), halts (cause HALT, DPC the next PC of the last retired
// instruction), reads both loops' registers, the four accumulators, odflags and the GPRs of the
// kernel (every value checked against the reference model by the debug predictor, which also
// checks that nothing retires while halted), steps one instruction in one halt out of four
// (cause STEP, one record) and resumes. The scoreboard compares every instruction; the program
// checks the kernel's sums and the final loop counts. At least MinHalts halts must land inside
// the kernel.
class od_test_dbg_loop_halt extends od_test_dbg_seq;

  localparam int unsigned MinHalts = 10;
  localparam int unsigned MaxHalts = 60;

  function new();
    super.new("loop_halt");
  endfunction

  task read_state();
    /* verilator lint_off UNUSEDSIGNAL */
    // read values are checked by the debug predictor
    bit [31:0] v;
    bit e;
    int unsigned gprs[$];
    /* verilator lint_on UNUSEDSIGNAL */
    for (int unsigned n = 32'h802; n <= 32'h807; n++) begin
      dbg.read_csr(n, v, e);
      expect_ok(e, $sformatf("loop CSR %03h read", n));
    end
    for (int unsigned n = 32'h830; n <= 32'h837; n++) begin
      dbg.read_csr(n, v, e);
      expect_ok(e, $sformatf("accumulator CSR %03h read", n));
    end
    dbg.read_csr(32'h800, v, e);
    expect_ok(e, "odflags read");
    gprs = '{5, 6, 7, 11, 12, 19, 20, 21, 22};
    foreach (gprs[i]) begin
      dbg.read_gpr(gprs[i], v, e);
      expect_ok(e, $sformatf("x%0d read", gprs[i]));
    end
  endtask

  function bit kernel_done();
    // SYNC 2 retired (the mailbox keeps the command until it is taken)
    foreach (mb.cmds[i]) if (mb.cmds[i].arg == 20'd2) return 1'b1;
    return 1'b0;
  endfunction

  virtual task body();
    /* verilator lint_off UNUSEDSIGNAL */
    // the command code and DPC are checked by the base class
    bit [7:0] code;
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e;
    int unsigned n;
    int unsigned nstep;
    mb.wait_point(1, 1'b1, code);
    n = 0;
    nstep = 0;
    while (n < MaxHalts && !env.st.done) begin
      mb.wait_core_cycles($urandom_range(300, 10));
      if (kernel_done() || env.st.done) break;
      halt_and_wait(dpc);
      if (kernel_done()) begin
        resume_checked();
        break;
      end
      n++;
      read_state();
      if ($urandom_range(3, 0) == 0) begin
        dbg.cmd(od_env_pkg::od_dbg_api::CMD_STEP, e);
        expect_ok(e, "CMD STEP");
        wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_STEP, dpc);
        read_state();
        nstep++;
      end
      resume_checked();
    end
    mb.wait_point(2, 1'b0, code);
    check(n >= MinHalts, $sformatf("%0d halts inside the kernel, at least %0d expected", n,
                                   MinHalts));
    $display("[%0t] loop_halt: %0d halts inside the kernel, %0d of them with a step", $time, n,
             nstep);
  endtask

endclass
