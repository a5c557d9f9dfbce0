// od_test_dbg_skew_trace (+dbg_seq=skew_trace, program dbg_reset_sweep, with +sync_skew=apb_tag
// or apb_valid): the first trace-window access after each reset while one bit of the request
// synchronizer u_trace.u_apb_hs.u_sync_req reaches the register block one core cycle after the
// other (od_tb_skew.svh; doc/common.rst, od_sync; doc/trace.rst, Registers: the block never
// takes an access half presented). The access is a TRRDATA read (x = 0x2C: the RAM word at
// TRRADDR; a read advances TRRADDR by 4), which must be taken exactly once and give its own
// answer: no PSLVERR, TRRADDR then reads the offset before the read plus 4, and the word read
// again from that offset (TRRADDR written back; the trace is off, nothing writes the RAM) is
// the word of the first read. Cases: power-on (TRRADDR 0, its reset value), a core reset alone
// (TRRADDR 0 after it), a debug reset alone with the core running (TRRADDR 0x40 written before
// it; the registers are under the core reset only) and both resets together (TRRADDR 0).
// The hook must be armed and must have taken effect during every case (tb_if.skew_cycles), or
// the case fails. The program ends normally afterwards.
class od_test_dbg_skew_trace extends od_test_dbg_seq;

  localparam bit [15:0] TrBase = 16'h3800;
  localparam bit [15:0] TrRaddr = TrBase + 16'h28;
  localparam bit [15:0] TrRdata = TrBase + 16'h2C;
  localparam bit [31:0] DbgResetAddr = 32'h40;
  localparam int unsigned RunLimit = 4000;   // core cycles for the core to reach SYNC 1

  function new();
    super.new("skew_trace");
  endfunction

  // Waits for SYNC 1 of the run after a core reset, at most RunLimit core cycles
  task wait_sync1(input string what);
    int unsigned n;
    n = 0;
    while (mb.cmds.size() == 0 && n < RunLimit) begin
      @(posedge vif.clk);
      n++;
    end
    check(mb.cmds.size() != 0, $sformatf("%s: the program did not reach SYNC 1 within %0d %s",
                                         what, RunLimit, "core cycles"));
    if (mb.cmds.size() != 0) wait_at(1);
  endtask

  // The first trace-window access: a TRRDATA read at offset a (TRRADDR as the page gives it)
  task first_read(input bit [31:0] a, input string what);
    int unsigned c0;
    bit [31:0] d0;
    bit [31:0] d1;
    bit [31:0] v;
    bit e;
    c0 = vif.skew_cycles;
    dbg.rd(TrRdata, d0, e);
    expect_ok(e, {what, ": TRRDATA read"});
    check(vif.skew_armed === 1'b1, {what, ": no synchronizer skew hook armed (+sync_skew)"});
    check(vif.skew_cycles != c0, {what, ": the skew hook never took effect"});
    dbg.rd(TrRaddr, v, e);
    check(!e && v == a + 32'd4, $sformatf("%s: TRRADDR reads %08h (PSLVERR %0b) after one %s %08h",
                                          what, v, e, "TRRDATA read at", a));
    dbg.wr(TrRaddr, a, e);
    expect_ok(e, {what, ": TRRADDR write"});
    dbg.rd(TrRdata, d1, e);
    check(!e && d1 == d0, $sformatf("%s: TRRDATA at %08h reads %08h (PSLVERR %0b), the %s %08h",
                                    what, a, d1, e, "first read gave", d0));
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

  virtual task body();
    bit e;
    wait_at(1);
    first_read(32'h0, "TRRDATA read, the first trace access after power-on");
    if (env.st.done) return;
    env.reset_and_restart(10, 1'b1);
    wait_sync1("core reset");
    first_read(32'h0, "TRRDATA read, the first trace access after a core reset");
    if (env.st.done) return;
    dbg.wr(TrRaddr, DbgResetAddr, e);
    expect_ok(e, "TRRADDR write before the debug reset");
    env.dbg_reset(3, 1300);
    first_read(DbgResetAddr, "TRRDATA read, the first trace access after a debug reset");
    if (env.st.done) return;
    env.reset_and_restart(10, 1'b0);
    wait_sync1("both resets");
    first_read(32'h0, "TRRDATA read, the first trace access after both resets");
    if (env.st.done) return;
    end_program();
  endtask

endclass
