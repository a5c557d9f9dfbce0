// od_test_dbg_irq_chain (+dbg_seq=irq_chain, program dbg_irq_chain): breakpoints and a
// watchpoint inside an interrupt handler, and a single step of the handler's MRET while a tail
// chain is pending (doc/debug.rst, Run control; doc/trap.rst, tail chaining). The program
// announces h1_bp, h1_wp_next, h1_mret and wword; at WAIT 1 the sequence plants breakpoint 0 at
// h1_bp, breakpoint 1 at h1_mret and watchpoint 0 (stores) on wword, and resumes. Checked:
//   * breakpoint halt in h1 (source 1 entered once): cause BP, index 0, DPC h1_bp, odlevel 5,
//     mcause the external interrupt of source 1;
//   * watchpoint halt on h1's store: cause WP, index 0, DPC h1_wp_next (the PC after the
//     access), wword reads 0x5A5A through MEM_DATA;
//   * breakpoint halt at the MRET (index 1, DPC h1_mret, not executed) with source 2 pending
//     (h1 triggered it; priority 3 below h1's 5); then STEP: exactly the MRET retires, cause
//     STEP, DPC is the mepc read before the step (the return into the main loop, not a chained
//     handler: no interrupt is taken during a step), no interrupt entry, odlevel 0;
//   * after the resume (breakpoints and watchpoint off) source 2 is taken, exactly once, and the
//     program ends at WAIT 2 with its own checks of the entry order and of wword.
class od_test_dbg_irq_chain extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned CsrMepc = 32'h341;
  localparam int unsigned CsrMcause = 32'h342;
  localparam int unsigned CsrOdlevel = 32'h7C1;
  localparam int unsigned IrqCauseBase = 16;

  od_test_dbg_irq_mon imon;

  function new();
    super.new("irq_chain");
  endfunction

  task rd_csr(input int unsigned n, output bit [31:0] v);
    bit e;
    dbg.read_csr(n, v, e);
    expect_ok(e, $sformatf("CSR %03h read", n));
  endtask

  task check_index(input int unsigned idx, input string what);
    bit [31:0] c;
    bit e;
    dbg.read_cause(c, e);
    check(!e && c[9:8] == 2'(idx), $sformatf("%s: CAUSE %08h, index %0d expected", what, c,
                                             idx));
  endtask

  virtual task body();
    /* verilator lint_off UNUSEDSIGNAL */
    // the command codes and cycles are not needed
    bit [7:0] code;
    longint unsigned cyc;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned p;
    bit [31:0] a_bp;
    bit [31:0] a_wp_next;
    bit [31:0] a_mret;
    bit [31:0] a_wword;
    bit [31:0] dpc;
    bit [31:0] ret_pc;
    bit [31:0] v;
    bit e;
    int unsigned n0;
    int unsigned n1;
    longint unsigned r0;
    imon = new();
    env.mon.add(imon);
    mb.next_cmd(code, p, cyc);
    a_bp = p;
    mb.next_cmd(code, p, cyc);
    a_wp_next = p;
    mb.next_cmd(code, p, cyc);
    a_mret = p;
    mb.next_cmd(code, p, cyc);
    a_wword = p;
    halt_at_point(1, dpc);
    dbg.set_bp(0, a_bp, 1'b1);
    check(!dbg.last_err, "BP_ADDR[0] write");
    dbg.set_bp(1, a_mret, 1'b1);
    check(!dbg.last_err, "BP_ADDR[1] write");
    dbg.set_wp(0, a_wword, 32'h0, 1'b0, 1'b1);
    check(!dbg.last_err, "WP[0] write");
    n0 = imon.n_intr;
    resume_checked();
    // breakpoint inside the handler of source 1
    wait_halt_checked(api::CAUSE_BP, dpc);
    check(dpc == a_bp, $sformatf("breakpoint halt with DPC %08h, h1_bp is %08h", dpc, a_bp));
    check_index(0, "breakpoint in h1");
    check(imon.n_intr == n0 + 1, $sformatf("%0d interrupt entries before the breakpoint in h1",
                                           imon.n_intr - n0));
    rd_csr(CsrOdlevel, v);
    check(v == 32'd5, $sformatf("odlevel %0d at the breakpoint in h1, 5 expected", v));
    rd_csr(CsrMcause, v);
    check(v == (32'h8000_0000 | (IrqCauseBase + 1)),
          $sformatf("mcause %08h in h1, source 1 expected", v));
    resume_checked();
    // watchpoint on h1's store
    wait_halt_checked(api::CAUSE_WP, dpc);
    check(dpc == a_wp_next, $sformatf("watchpoint halt with DPC %08h, expected %08h", dpc,
                                      a_wp_next));
    check_index(0, "watchpoint in h1");
    dbg.mem_read(a_wword, 2, v, e);
    check(!e && v == 32'h5A5A, $sformatf("wword reads %08h (err %0b) after the watched store", v,
                                         e));
    resume_checked();
    // breakpoint at the MRET with source 2 pending
    wait_halt_checked(api::CAUSE_BP, dpc);
    check(dpc == a_mret, $sformatf("breakpoint halt with DPC %08h, h1_mret is %08h", dpc,
                                   a_mret));
    check_index(1, "breakpoint at the MRET");
    rd_csr(CsrMepc, ret_pc);
    rd_csr(CsrOdlevel, v);
    check(v == 32'd5, $sformatf("odlevel %0d at the MRET, 5 expected", v));
    n1 = imon.n_intr;
    r0 = mb.retired;
    dbg.cmd(api::CMD_STEP, e);
    expect_ok(e, "CMD STEP of the MRET");
    wait_halt_checked(api::CAUSE_STEP, dpc);
    check(mb.retired == r0 + 1, $sformatf("the step of the MRET retired %0d instructions",
                                          mb.retired - r0));
    check(mb.last_pc == a_mret, $sformatf("the step retired %08h, not the MRET at %08h",
                                          mb.last_pc, a_mret));
    check(dpc == ret_pc, $sformatf({"DPC %08h after the stepped MRET, mepc was %08h (a tail ",
                                    "chain started during the step?)"}, dpc, ret_pc));
    check(imon.n_intr == n1, "an interrupt entry during the step of the MRET");
    rd_csr(CsrOdlevel, v);
    check(v == 32'd0, $sformatf("odlevel %0d after the stepped MRET, 0 expected", v));
    dbg.set_bp(0, 32'h0, 1'b0);
    dbg.set_bp(1, 32'h0, 1'b0);
    dbg.set_wp(0, 32'h0, 32'h0, 1'b0, 1'b0);
    check(!dbg.last_err, "breakpoints and watchpoint off");
    // the pending source 2 is taken once the core runs (the first record may be its entry)
    dbg.cmd(api::CMD_RESUME, e);
    expect_ok(e, "CMD RESUME after the step");
    halt_at(2);
    check(imon.n_intr == n1 + 1, $sformatf("%0d interrupt entries after the resume, 1 expected",
                                           imon.n_intr - n1));
    resume_checked();
    $display("[%0t] irq_chain: DPC after the stepped MRET %08h (mepc %08h)", $time, dpc, ret_pc);
  endtask

endclass
