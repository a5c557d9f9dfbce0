// od_dbg_mbox: the command channel from a test program to the debugger, and the debugger's
// view of the retire stream. Like the interrupt mailbox (od_irq_mbox), a program writes
// mscratch (CSR 0x340) with the tag 0xA in bits [31:28], a code 0x60..0x6F in bits [7:0] and an
// argument in bits [27:8]; the committed write is in the retire record, so the model sees an
// ordinary CSR write (dv/sw/od_dbg_test.h has the macros):
//   0x60 SYNC    [27:8] point: the program has reached the point; a sequence waiting for it
//                (wait_cmd) goes on and may act at once (halt, breakpoints, memory accesses)
//   0x61 WAIT    [27:8] point: as SYNC; the program then spins until a7 is nonzero, which the
//                debugger writes while the core is halted (it halts, works, sets a7, resumes)
//   0x62 EXPECT  [27:8] n: the program expects at least n debug halts by its end (checked by
//                the debug test against the halts it saw)
//   0x63..0x6F   reserved (an unknown code fails the test)
// Every record also updates what the debugger may predict: the retired count, the PC and the
// next PC of the last retired instruction (DPC of a halt, doc/debug.rst, Run control), and the
// retire count of every PC a sequence watches (wait_pc). A record that retires while the core
// reports halted (halted_o) fails the test: nothing leaves W while the core is halted. retire_o
// shows a record two cycles after it left W and halted_o is not delayed (doc/integration.rst),
// so the last record before a halt may appear in the cycle in which halted_o rises; a record in
// a cycle whose previous cycle had halted_o high is the error. run() samples halted_o on the
// bus agents' strobe (before each rising edge) and counts its edges (a step or resume that has
// left the halted state).
class od_dbg_mbox extends od_retire_listener;

  localparam bit [11:0] CSR_MSCRATCH = 12'h340;
  localparam bit [3:0] TAG = 4'hA;
  localparam bit [7:0] CMD_SYNC = 8'h60;
  localparam bit [7:0] CMD_WAIT = 8'h61;
  localparam bit [7:0] CMD_EXPECT = 8'h62;

  typedef struct {
    bit [7:0]        code;
    bit [19:0]       arg;
    longint unsigned cycle;
    longint unsigned seq;
  } cmd_t;

  virtual od_tb_if vif;
  od_test_status   st;
  cmd_t            cmds[$];
  longint unsigned n_cmds;
  // read by the debug sequences through the mailbox handle
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned     expect_halts;
  /* verilator lint_on UNUSEDSIGNAL */
  longint unsigned retired;
  // read by the debug sequences through the mailbox handle
  /* verilator lint_off UNUSEDSIGNAL */
  bit              any_retired;
  bit [31:0]       last_pc;
  bit [31:0]       last_next_pc;
  bit              last_trap;
  bit [31:0]       last_raw;
  bit              last_rvc;
  longint unsigned last_cycle;
  /* verilator lint_on UNUSEDSIGNAL */
  longint unsigned pc_count[bit [31:0]];
  longint unsigned n_halted_retire;
  bit [31:0]       pc_hist[$];     // the last 64 retired PCs
  longint unsigned n_leave;        // falling edges of halted_o (the core left the halted state)
  longint unsigned n_enter;        // rising edges of halted_o
  bit              prev_halted;
  bit              halted_prev;    // halted_o in the previous cycle (strobe sample)
  bit              armed;
  bit              got_next;
  // read by the debug sequences through the mailbox handle
  /* verilator lint_off UNUSEDSIGNAL */
  bit [31:0]       next_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  function new(virtual od_tb_if v, od_test_status s);
    vif = v;
    st = s;
    clear();
  endfunction

  function void clear();
    cmds.delete();
    n_cmds = 0;
    expect_halts = 0;
    retired = 0;
    any_retired = 1'b0;
    last_pc = 0;
    last_next_pc = 0;
    last_trap = 1'b0;
    last_raw = 0;
    last_rvc = 1'b0;
    last_cycle = 0;
    n_halted_retire = 0;
    armed = 1'b0;
    got_next = 1'b0;
    next_pc = 0;
    n_leave = 0;
    n_enter = 0;
    pc_hist.delete();
    prev_halted = 1'b0;
    foreach (pc_count[p]) pc_count[p] = 0;
  endfunction

  // read by the debug sequences through the mailbox handle
  /* verilator lint_off UNUSEDSIGNAL */
  static function bit is_cmd(bit [31:0] v);
  /* verilator lint_on UNUSEDSIGNAL */
    return v[31:28] == TAG && v[7:4] == 4'h6;
  endfunction

  virtual function void write(od_retire_txn t);
    bit [31:0] v;
    if (halted_prev) begin
      n_halted_retire++;
      st.fail("debug mailbox", $sformatf("instruction at %08h retired while the core is halted",
                                         t.rec.pc));
    end
    retired++;
    any_retired = 1'b1;
    if (armed) begin
      armed = 1'b0;
      got_next = 1'b1;
      next_pc = t.rec.pc;
    end
    last_pc = t.rec.pc;
    last_next_pc = t.rec.next_pc;
    last_trap = t.rec.trap;
    last_raw = t.rec.raw;
    last_rvc = t.rec.rvc;
    last_cycle = t.cycle;
    if (pc_count.exists(t.rec.pc)) pc_count[t.rec.pc]++;
    pc_hist.push_back(t.rec.pc);
    if (pc_hist.size() > 64) void'(pc_hist.pop_front());
    if (t.rec.trap || t.rec.pred_off || !t.rec.csr_we || t.rec.csr_addr != CSR_MSCRATCH) return;
    v = t.rec.csr_wdata;
    if (!is_cmd(v)) return;
    case (v[7:0])
      CMD_SYNC, CMD_WAIT: begin
        cmd_t c;
        c.code = v[7:0];
        c.arg = v[27:8];
        c.cycle = t.cycle;
        c.seq = t.seq;
        cmds.push_back(c);
      end
      CMD_EXPECT: expect_halts = 32'(v[27:8]);
      default: begin
        st.fail("debug mailbox", $sformatf("unknown debug command %08h", v));
        return;
      end
    endcase
    n_cmds++;
  endfunction

  // Waits for the next SYNC or WAIT command (taken from the queue); returns its point
  task next_cmd(output bit [7:0] code, output int unsigned point, output longint unsigned cyc);
    cmd_t c;
    while (cmds.size() == 0) @(negedge vif.clk);
    c = cmds.pop_front();
    code = c.code;
    point = 32'(c.arg);
    cyc = c.cycle;
  endtask

  // Waits for the SYNC or WAIT command of the given point (earlier commands are dropped);
  // fails the test when another point comes first and `strict` is set
  task wait_point(input int unsigned point, input bit strict, output bit [7:0] code);
    int unsigned p;
    // read by the debug sequences through the mailbox handle
    /* verilator lint_off UNUSEDSIGNAL */
    longint unsigned cyc;
    /* verilator lint_on UNUSEDSIGNAL */
    forever begin
      next_cmd(code, p, cyc);
      if (p == point) return;
      if (strict) begin
        st.fail("debug mailbox", $sformatf("program reached point %0d, the sequence waits for %0d",
                                           p, point));
      end
    end
  endtask

  // Watch a PC: pc_count[pc] counts its retirements from now on
  function void watch_pc(bit [31:0] pc);
    if (!pc_count.exists(pc)) pc_count[pc] = 0;
  endfunction

  // Waits until the instruction at pc has retired `times` times since watch_pc
  task wait_pc(input bit [31:0] pc, input longint unsigned times);
    watch_pc(pc);
    while (pc_count[pc] < times) @(negedge vif.clk);
  endtask

  // The PC of the next instruction to retire after arm_next (wait_next, next_pc)
  function void arm_next();
    armed = 1'b1;
    got_next = 1'b0;
  endfunction

  task wait_next();
    while (!got_next) @(negedge vif.clk);
  endtask

  // Samples halted_o once per core cycle (the value the next rising edge sees, which the
  // records of the following falling edge are compared with) and counts its edges
  task run();
    forever begin
      bit h;
      @(posedge vif.smp);
      h = (vif.halted === 1'b1);
      halted_prev = h;
      if (prev_halted && !h) n_leave++;
      if (!prev_halted && h) n_enter++;
      prev_halted = h;
    end
  endtask

  task wait_core_cycles(input int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

endclass
