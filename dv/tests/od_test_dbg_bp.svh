// od_test_dbg_bp (+dbg_seq=bp, program dbg_bp): instruction breakpoints of doc/debug.rst. The
// targets come from the program's table (memory window reads). A breakpoint halt has cause BP
// with the index in CAUSE[9:8], DPC at the target, and the target has not executed (it has not
// retired since the breakpoint was set, and the last retired instruction's next PC is the
// target). Cases: every index on its own target, resumed with the breakpoints enabled (the first
// instruction after a resume ignores a breakpoint at it), so they fire in program order; two
// breakpoints on one PC (the lowest index); disabled breakpoints (no halt); a breakpoint on the
// wrong path of a taken branch (no halt); a breakpoint in a loop of three passes (three halts).
// A halt that should not happen is found at the next point: the sequence's HALT then finds the
// core halted with cause BP.
class od_test_dbg_bp extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  bit [31:0] tab[6];

  function new();
    super.new("bp");
  endfunction

  task read_table();
    bit [31:0] base;
    bit e;
    dbg.read_gpr(16, base, e);
    expect_ok(e, "a6 read");
    foreach (tab[i]) begin
      dbg.mem_read(base + 32'(4 * i), 2, tab[i], e);
      expect_ok(e, $sformatf("bp_tab[%0d] read", i));
    end
    check(tab[1][1] == 1'b1, $sformatf("bp_t1 %08h is not at an odd halfword", tab[1]));
  endtask

  task clear_all();
    for (int unsigned n = 0; n < num_bp(); n++) dbg.set_bp(n, 32'h0, 1'b0);
  endtask

  // Resume, then expect a breakpoint halt at pc with index n
  task expect_bp(input bit [31:0] pc, input int unsigned n);
    bit [31:0] dpc;
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] c;
    bit e;
    /* verilator lint_on UNUSEDSIGNAL */
    longint unsigned n_before;
    mb.watch_pc(pc);
    n_before = mb.pc_count[pc];
    wait_halt_checked(api::CAUSE_BP, dpc);
    dbg.read_cause(c, e);
    check(c[9:8] == 2'(n), $sformatf("CAUSE index %0d for the breakpoint at %08h, expected %0d",
                                     c[9:8], pc, n));
    check(dpc == pc, $sformatf("DPC %08h at a breakpoint on %08h", dpc, pc));
    check(mb.pc_count[pc] == n_before,
          $sformatf("the instruction at %08h executed before its breakpoint", pc));
  endtask

  virtual task body();
    int unsigned nt;
    // WAIT 1: every index
    halt_at(1);
    read_table();
    nt = (num_bp() < 4) ? num_bp() : 4;
    for (int unsigned n = 0; n < num_bp(); n++) dbg.set_bp(n, tab[n % 4], 1'b1);
    resume_checked();
    for (int unsigned n = 0; n < nt; n++) begin
      expect_bp(tab[n], n);
      resume_checked();
    end
    // WAIT 2: two breakpoints on one PC
    halt_at(2);
    clear_all();
    dbg.set_bp(0, tab[2], 1'b1);
    dbg.set_bp(num_bp() - 1, tab[2], 1'b1);
    resume_checked();
    expect_bp(tab[2], 0);
    resume_checked();
    // WAIT 3: disabled breakpoints
    halt_at(3);
    clear_all();
    dbg.set_bp(0, tab[0], 1'b0);
    dbg.set_bp(1, tab[1], 1'b0);
    resume_checked();
    // WAIT 4: the wrong path of a taken branch
    halt_at(4);
    clear_all();
    dbg.set_bp(0, tab[4], 1'b1);
    resume_checked();
    // WAIT 5: three passes of a loop
    halt_at(5);
    clear_all();
    dbg.set_bp(num_bp() - 1, tab[5], 1'b1);
    resume_checked();
    for (int i = 0; i < 3; i++) begin
      expect_bp(tab[5], num_bp() - 1);
      resume_checked();
    end
    halt_at(6);
    clear_all();
    resume_checked();
  endtask

endclass
