// od_test_dbg_wp (+dbg_seq=wp, program dbg_wp): data watchpoints of doc/debug.rst. Addresses
// from the program's table (memory window reads). A watchpoint halt has cause WP with the index
// in CAUSE[9:8]; the matching access has retired (it is the last retired instruction) and DPC is
// its next PC. Cases (the program's comments give the accesses): load enable only, store enable
// only (each with an access of the other kind to the same word first, which must not match), a
// byte inside a halfword access (and a byte access beside it that must not match), an address
// mask, the Y address of a dual X/Y load, two watchpoints on one access (lowest index), a
// disabled watchpoint. An unexpected halt shows at the next point (CAUSE WP instead of HALT).
class od_test_dbg_wp extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  bit [31:0] tab[8];

  function new();
    super.new("wp");
  endfunction

  task read_table();
    bit [31:0] base;
    bit e;
    dbg.read_gpr(16, base, e);
    expect_ok(e, "a6 read");
    foreach (tab[i]) begin
      dbg.mem_read(base + 32'(4 * i), 2, tab[i], e);
      expect_ok(e, $sformatf("wp_tab[%0d] read", i));
    end
  endtask

  task clear_all();
    for (int unsigned n = 0; n < num_wp(); n++) dbg.set_wp(n, 32'h0, 32'h0, 1'b0, 1'b0);
  endtask

  // At WAIT point: clear, program the watchpoints (caller), resume
  task at_point(input int unsigned point);
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    halt_at_point(point, dpc);
    clear_all();
  endtask

  task expect_wp(input bit [31:0] pc, input int unsigned n);
    bit [31:0] dpc;
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] c;
    bit e;
    /* verilator lint_on UNUSEDSIGNAL */
    wait_halt_checked(api::CAUSE_WP, dpc);
    dbg.read_cause(c, e);
    check(c[9:8] == 2'(n), $sformatf("CAUSE index %0d for the watchpoint hit at %08h, expected %0d",
                                     c[9:8], pc, n));
    check(mb.last_pc == pc,
          $sformatf("last retired instruction %08h at a watchpoint halt, the access is at %08h",
                                      mb.last_pc, pc));
    check(dpc == pc + 4, $sformatf("DPC %08h after the access at %08h", dpc, pc));
    clear_all();
    resume_checked();
  endtask

  virtual task body();
    int unsigned last;
    last = num_wp() - 1;
    halt_at(1);
    read_table();
    clear_all();
    dbg.set_wp(0, tab[0] + 4, 32'h0, 1'b1, 1'b0);
    resume_checked();
    expect_wp(tab[2], 0);
    at_point(2);
    dbg.set_wp(last, tab[0] + 8, 32'h0, 1'b0, 1'b1);
    resume_checked();
    expect_wp(tab[3], last);
    at_point(3);
    dbg.set_wp(0, tab[0] + 13, 32'h0, 1'b1, 1'b0);
    resume_checked();
    expect_wp(tab[4], 0);
    at_point(4);
    dbg.set_wp(0, tab[0], 32'h3C, 1'b1, 1'b0);
    resume_checked();
    expect_wp(tab[5], 0);
    at_point(5);
    dbg.set_wp(0, tab[1] + 4, 32'h0, 1'b1, 1'b0);
    resume_checked();
    expect_wp(tab[6], 0);
    at_point(6);
    dbg.set_wp(0, tab[0] + 16, 32'h0, 1'b1, 1'b1);
    dbg.set_wp(last, tab[0] + 16, 32'h0, 1'b1, 1'b1);
    resume_checked();
    expect_wp(tab[7], 0);
    at_point(7);
    dbg.set_wp(0, tab[0] + 20, 32'h0, 1'b0, 1'b0);
    resume_checked();
    at_point(8);
    resume_checked();
  endtask

endclass
