// od_test_dbg_step (+dbg_seq=step, program dbg_step): single step of doc/debug.rst. At WAIT 1
// DPC is set to step_begin (a6) and CTRL.EBREAK_HALT set; then STEP until DPC reaches step_end
// (a5). Before each step the instruction at DPC is read through the memory window (ITCM). For
// every instruction but an EBREAK: the core leaves the halted state, exactly one instruction
// retires (the one at the old DPC), the halt has cause STEP and DPC is that instruction's next
// PC (the trap entry, mtvec, when it trapped). For an EBREAK: cause EBREAK, nothing retires, DPC
// stays at it, and the sequence writes DPC past it. The straight code, the 16-bit pairs, the
// jump, both branches, the call, the trap with its handler and the EBREAK must all have been
// stepped. WAIT 2 ends the test.
class od_test_dbg_step extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned MaxSteps = 200;

  int unsigned n_steps;
  int unsigned n_rvc;
  int unsigned n_trap;
  int unsigned n_ebreak;
  int unsigned n_ctrl;

  function new();
    super.new("step");
    n_steps = 0;
    n_rvc = 0;
    n_trap = 0;
    n_ebreak = 0;
    n_ctrl = 0;
  endfunction

  // The instruction at a halfword address (ITCM) through the memory window
  task fetch_insn(input bit [31:0] pc, output bit [31:0] insn, output int unsigned len);
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] lo;
    bit [31:0] hi;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e1;
    bit e2;
    dbg.mem_read(pc, 1, lo, e1);
    expect_ok(e1, $sformatf("ITCM halfword read at %08h", pc));
    if (lo[1:0] == 2'b11) begin
      dbg.mem_read(pc + 2, 1, hi, e2);
      expect_ok(e2, $sformatf("ITCM halfword read at %08h", pc + 2));
      insn = {hi[15:0], lo[15:0]};
      len = 4;
    end else begin
      insn = {16'h0, lo[15:0]};
      len = 2;
    end
  endtask

  // STEP and wait until the core has left the halted state and halted again
  task step_once(input bit [2:0] cause, output bit [31:0] dpc);
    longint unsigned l0;
    bit e;
    l0 = mb.n_leave;
    dbg.cmd(api::CMD_STEP, e);
    expect_ok(e, "CMD STEP");
    for (int i = 0; i < 400 && mb.n_leave == l0; i++) @(negedge vif.clk);
    check(mb.n_leave != l0, "the core did not leave the halted state after STEP");
    wait_halt_checked(cause, dpc);
  endtask

  virtual task body();
    bit [31:0] dpc;
    bit [31:0] begin_pc;
    bit [31:0] end_pc;
    bit [31:0] mtvec;
    bit [31:0] mepc0;
    bit [31:0] mcause0;
    bit [31:0] v;
    bit e;
    halt_at(1);
    dbg.read_gpr(16, begin_pc, e);
    dbg.read_gpr(15, end_pc, e);
    dbg.read_csr(32'h305, mtvec, e);
    expect_ok(e, "mtvec read");
    dbg.write_dpc(begin_pc, e);
    expect_ok(e, "DPC write");
    dbg.set_ctrl(1'b0, 1'b1);
    dpc = begin_pc;
    while (dpc != end_pc && n_steps < MaxSteps && !env.st.done) begin
      bit [31:0] insn;
      int unsigned len;
      bit [31:0] old_pc;
      longint unsigned n0;
      old_pc = dpc;
      fetch_insn(dpc, insn, len);
      n0 = mb.retired;
      n_steps++;
      if (insn == 32'h0010_0073 || insn == 32'h0000_9002) begin
        dbg.read_csr(32'h341, mepc0, e);
        dbg.read_csr(32'h342, mcause0, e);
        step_once(api::CAUSE_EBREAK, dpc);
        n_ebreak++;
        check(dpc == old_pc, $sformatf("DPC %08h after a step into the EBREAK at %08h", dpc,
                                       old_pc));
        check(mb.retired == n0, "a step into an EBREAK retired an instruction");
        dbg.read_csr(32'h341, v, e);
        check(v == mepc0, $sformatf("mepc changed by an EBREAK halt: %08h, was %08h", v, mepc0));
        dbg.read_csr(32'h342, v, e);
        check(v == mcause0, $sformatf("mcause changed by an EBREAK halt: %08h, was %08h", v,
                                      mcause0));
        dpc = old_pc + len;
        dbg.write_dpc(dpc, e);
        expect_ok(e, "DPC write past the EBREAK");
      end else begin
        step_once(api::CAUSE_STEP, dpc);
        check(mb.retired == n0 + 1, $sformatf("a step from %08h retired %0d instructions",
                                              old_pc, mb.retired - n0));
        check(mb.last_pc == old_pc, $sformatf("the step from %08h retired the instruction at %08h",
                                              old_pc, mb.last_pc));
        if (mb.last_rvc) n_rvc++;
        if (insn[6:0] == 7'h6F || insn[6:0] == 7'h63 || insn[6:0] == 7'h67) n_ctrl++;
        if (mb.last_trap) begin
          n_trap++;
          check(dpc == {mtvec[31:2], 2'b00}, $sformatf({"DPC %08h after a step that trapped, ",
                                                         "trap entry %08h"}, dpc, mtvec));
        end
      end
    end
    check(dpc == end_pc, $sformatf("stepping did not reach step_end (%08h) in %0d steps", end_pc,
                                   MaxSteps));
    check(n_rvc >= 4 && n_trap == 1 && n_ebreak == 1 && n_ctrl >= 3,
          $sformatf("steps: %0d 16-bit, %0d traps, %0d EBREAKs, %0d jumps and branches", n_rvc,
                    n_trap, n_ebreak, n_ctrl));
    $display("[%0t] step: %0d steps (%0d 16-bit, %0d traps, %0d EBREAK, %0d jumps/branches)",
             $time, n_steps, n_rvc, n_trap, n_ebreak, n_ctrl);
    dbg.set_ctrl(1'b0, 1'b0);
    resume_checked();
    halt_at(2);
    resume_checked();
  endtask

endclass
