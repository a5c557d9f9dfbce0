// od_test_dbg_loop_lb_inspect: reading the loop buffer through the debug port changes nothing
// (+dbg_seq=lb_inspect, program cases/dbg_lb_inspect.S; doc/loop_buffer.rst, Debug read port).
// The program runs its loop-buffer kernel in a warm-up pass, pass A and pass B; during pass B
// (from its SYNC 2 to the breakpoint after the pass) this sequence reads every loop-buffer line
// through the LB window in a loop, in a process of its own, until the halted pin shows the
// breakpoint halt (then STATUS, CAUSE and DPC are read and checked). After passes A and B the
// sequence reads the whole buffer at the breakpoint: the readings must be the same by the rule
// of od_test_dbg_loop_lb (same valid lines with the same E and L bits per set) and every valid
// line must hold the ITCM contents. The
// program compares the two passes' cycle counts, ITCM reads and hits itself (results #0..#2,
// pass limit 0). The sequence also requires that the inspection loop read every line at least
// twice while pass B ran.
class od_test_dbg_loop_lb_inspect extends od_test_dbg_seq;

  bit          inspecting;
  int unsigned n_reads;

  function new();
    super.new("lb_inspect");
    // a pass (delay loop and kernel) runs about 12,000 core cycles before its breakpoint
    halt_limit = 10000;
    inspecting = 1'b0;
    n_reads = 0;
  endfunction

  task snapshot(output od_test_dbg_loop_lb s, input string what);
    string why;
    s = new(cfg.dut_cfg.lb_lines, cfg.dut_cfg.lb_ways);
    s.read(dbg);
    check(!s.err, {what, ": PSLVERR on an LB window read"});
    why = s.check_data(env.ref_m);
    check(why == "", {what, ": ", why});
  endtask

  // Reads line after line (TAG, LO, HI) until `inspecting` drops
  task inspect();
    int unsigned i;
    /* verilator lint_off UNUSEDSIGNAL */
    // the line contents of a read while running are not compared
    bit [31:0] t;
    bit [31:0] l;
    bit [31:0] h;
    /* verilator lint_on UNUSEDSIGNAL */
    i = 0;
    while (inspecting && !env.st.done) begin
      dbg.lb_read(i, t, l, h);
      check(!dbg.last_err, $sformatf("LB[%0d] read while running: PSLVERR", i));
      n_reads++;
      i = (i + 1 == cfg.dut_cfg.lb_lines) ? 0 : i + 1;
    end
  endtask

  task wait_sync(input int unsigned point);
    /* verilator lint_off UNUSEDSIGNAL */
    // the command code is not needed
    bit [7:0] code;
    mb.wait_point    /* verilator lint_on UNUSEDSIGNAL */
(point, 1'b1, code);
  endtask

  virtual task body();
    /* verilator lint_off UNUSEDSIGNAL */
    // the command code and cycle are not needed
    bit [7:0] code;
    int unsigned p;
    longint unsigned cyc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] a_snap;
    bit [31:0] dpc;
    od_test_dbg_loop_lb s_w;
    od_test_dbg_loop_lb s_a;
    od_test_dbg_loop_lb s_b;
    string why;
    mb.next_cmd(code, p, cyc);
    a_snap = p;
    halt_at_point(1, dpc);
    dbg.set_bp(0, a_snap, 1'b1);
    resume_checked();
    // warm-up pass
    wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_BP, dpc);
    check(dpc == a_snap, $sformatf("warm-up pass: halt at %08h, breakpoint %08h", dpc, a_snap));
    snapshot(s_w, "after the warm-up pass");
    resume_checked();
    // pass A, no inspection
    wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_BP, dpc);
    check(dpc == a_snap, $sformatf("pass A: halt at %08h, breakpoint %08h", dpc, a_snap));
    snapshot(s_a, "after pass A");
    resume_checked();
    // pass B under inspection
    wait_sync(4);
    wait_sync(2);
    inspecting = 1'b1;
    fork
      inspect();
    join_none
    // the breakpoint halt is taken from the halted pin, so that STATUS polls do not take the
    // port from the inspection; STATUS, CAUSE and DPC are checked once the inspection stopped
    while (vif.halted !== 1'b1 && !env.st.done) @(posedge vif.clk);
    inspecting = 1'b0;
    wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_BP, dpc);
    check(dpc == a_snap, $sformatf("pass B: halt at %08h, breakpoint %08h", dpc, a_snap));
    check(n_reads >= 2 * cfg.dut_cfg.lb_lines,
          $sformatf("%0d LB line reads during pass B, at least %0d expected", n_reads,
                    2 * cfg.dut_cfg.lb_lines));
    snapshot(s_b, "after pass B");
    why = s_b.diff(s_a);
    check(why == "", {"loop buffer after pass B (inspected) against pass A: ", why});
    if (why != "") $display("  B: %s\n  A: %s", s_b.sprint(), s_a.sprint());
    $display("[%0t] lb_inspect: %0d line reads during pass B; %s", $time, n_reads, s_b.sprint());
    dbg.set_bp(0, 32'd0, 1'b0);
    resume_checked();
    wait_sync(3);
  endtask

endclass
