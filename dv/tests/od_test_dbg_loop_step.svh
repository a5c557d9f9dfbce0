// od_test_dbg_loop_step: single step across hardware-loop ends (+dbg_seq=loop_step, program
// cases/dbg_loop_step.S; doc/debug.rst, Run control, Step; doc/hwloop.rst, Interrupts,
// exceptions, debug). The program calls its loop nest twice.
// Pass 1 runs free: breakpoints on the last instruction of the outer body and on nest_end halt
// it at the outer body's three arrivals and at the end; at each halt the whole loop buffer is
// read through the LB window and the loop CSRs are read.
// Pass 2 is stepped: a breakpoint on the nest's first instruction halts it, then every
// instruction up to nest_end is one STEP (cause STEP, DPC the next PC of the stepped record,
// one record per step: the debug predictor), with lp0cnt and lp1cnt read after each step
// (checked against the reference model by the predictor). The sequence counts the steps (60)
// and the back edges (17: DPC below the stepped instruction's PC), and reads the loop buffer at
// the same three arrivals and at nest_end.
// Loop-buffer check (how the two runs are compared): each stepped reading must equal the free
// run's reading at the same point by the rule of od_test_dbg_loop_lb (same valid lines with
// the same E and L bits per set; way positions are not compared, since the fill pointers are
// not reset by the invalidation at the start of each pass), and every valid line must hold the
// ITCM contents. The program compares the two passes' results.
class od_test_dbg_loop_step extends od_test_dbg_seq;

  localparam int unsigned MaxSteps = 200;
  localparam int unsigned ExpSteps = 60;
  localparam int unsigned ExpEdges = 17;
  localparam int unsigned Arrivals = 3;

  bit [31:0] a_nest;
  bit [31:0] a_last;
  bit [31:0] a_end;

  function new();
    super.new("loop_step");
  endfunction

  task get_point(output bit [31:0] a);
    bit [7:0] code;
    int unsigned p;
    /* verilator lint_off UNUSEDSIGNAL */
    // the command's retire cycle is not needed
    longint unsigned cyc;
    /* verilator lint_on UNUSEDSIGNAL */
    mb.next_cmd(code, p, cyc);
    check(code == od_env_pkg::od_dbg_mbox::CMD_SYNC, "the program's address points come first");
    a = p;
  endtask

  task read_loops();
    /* verilator lint_off UNUSEDSIGNAL */
    // read values are checked by the debug predictor
    bit [31:0] v;
    bit e;
    for (int unsigned n = 32'h802    /* verilator lint_on UNUSEDSIGNAL */
; n <= 32'h807; n++) begin
      dbg.read_csr(n, v, e);
      expect_ok(e, $sformatf("loop CSR %03h read", n));
    end
  endtask

  task snapshot(output od_test_dbg_loop_lb s, input string what);
    string why;
    s = new(cfg.dut_cfg.lb_lines, cfg.dut_cfg.lb_ways);
    s.read(dbg);
    check(!s.err, {what, ": PSLVERR on an LB window read"});
    why = s.check_data(env.ref_m);
    check(why == "", {what, ": ", why});
  endtask

  // RESUME where the core may halt again at once (a breakpoint a few instructions on): the
  // STATUS check of resume_checked does not apply; the first record after it must be at DPC
  task resume_to_bp();
    bit e;
    bit [31:0] dpc;
    dbg.read_dpc(dpc, e);
    expect_ok(e, "DPC read before resume");
    mb.arm_next();
    dbg.cmd(od_env_pkg::od_dbg_api::CMD_RESUME, e);
    expect_ok(e, "CMD RESUME");
    fork
      begin
        mb.wait_next();
        check(mb.next_pc == dpc, $sformatf("first instruction after resume at %08h, DPC was %08h",
                                           mb.next_pc, dpc));
      end
    join_none
  endtask

  task step_checked(output bit [31:0] dpc);
    bit e;
    dbg.cmd(od_env_pkg::od_dbg_api::CMD_STEP, e);
    expect_ok(e, "CMD STEP");
    wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_STEP, dpc);
  endtask

  virtual task body();
    bit [31:0] dpc;
    bit [31:0] stepped_pc;
    od_test_dbg_loop_lb free_run[$];
    od_test_dbg_loop_lb s;
    int unsigned nsteps;
    int unsigned edges;
    int unsigned k;
    string why;
    get_point(a_nest);
    get_point(a_last);
    get_point(a_end);
    halt_at_point(1, dpc);
    dbg.set_bp(0, a_last, 1'b1);
    dbg.set_bp(1, a_end, 1'b1);
    resume_to_bp();
    // pass 1, free run: three arrivals at the outer body's last instruction, then the end
    for (int unsigned i = 0; i <= Arrivals; i++) begin
      wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_BP, dpc);
      check(dpc == ((i < Arrivals) ? a_last : a_end),
            $sformatf("pass 1 halt %0d at %08h", i, dpc));
      read_loops();
      snapshot(s, $sformatf("pass 1 halt %0d", i));
      free_run.push_back(s);
      if (i == Arrivals) begin
        dbg.set_bp(0, a_nest, 1'b1);
        dbg.set_bp(1, 32'd0, 1'b0);
      end
      resume_to_bp();
    end
    // pass 2, stepped from the nest's first instruction to nest_end
    wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_BP, dpc);
    check(dpc == a_nest, $sformatf("pass 2 breakpoint halt at %08h, expected %08h", dpc, a_nest));
    dbg.set_bp(0, 32'd0, 1'b0);
    nsteps = 0;
    edges = 0;
    k = 0;
    while (dpc != a_end && nsteps < MaxSteps && !env.st.done) begin
      step_checked(dpc);
      nsteps++;
      stepped_pc = mb.last_pc;
      if (dpc <= stepped_pc) edges++;
      read_loops();
      if (dpc == a_last) begin
        snapshot(s, $sformatf("pass 2 arrival %0d", k));
        if (k < Arrivals) begin
          why = s.diff(free_run[k]);
          check(why == "", $sformatf("loop buffer at arrival %0d, stepped against free run: %s",
                                     k, why));
          if (why != "") $display("  stepped: %s\n  free:    %s", s.sprint(), free_run[k].sprint());
        end
        k++;
      end
    end
    check(dpc == a_end, $sformatf("stepping stopped at %08h after %0d steps", dpc, nsteps));
    check(nsteps == ExpSteps, $sformatf("%0d steps from the nest to its end, the program has %0d",
                                        nsteps, ExpSteps));
    check(edges == ExpEdges, $sformatf("%0d back edges taken by steps, the nest has %0d", edges,
                                       ExpEdges));
    check(k == Arrivals, $sformatf("%0d arrivals at the outer body's last instruction", k));
    snapshot(s, "pass 2 end");
    why = s.diff(free_run[Arrivals]);
    check(why == "", {"loop buffer at nest_end, stepped against free run: ", why});
    if (why != "") begin
      $display("  stepped: %s\n  free:    %s", s.sprint(), free_run[Arrivals].sprint());
    end
    $display("[%0t] loop_step: %0d steps, %0d back edges, loop buffer %0d valid lines at the end",
             $time, nsteps, edges, s.n_valid());
    resume_checked();
  endtask

endclass
