// od_test_dbg_random (+dbg_seq=random, a generated stream of the branch_loops profile): a mixed
// random sequence on the fixed seed of the test while the random program runs: halts at random
// delays (checked as in the halt test), and while halted random GPR reads and writes (a register
// of the generator's data pool gets a random value: the stream uses those registers as data
// only, so its control flow stays bounded; every other register is written with the value it
// holds), FPR writes of random values and reads (the stream has no FP instruction), CSR and DPC
// reads, single steps (one retirement each, DPC the next PC), memory writes of random size and
// value into the words the program loads (its data windows in X DTCM, Y DTCM and the ITCM),
// memory reads of those words, ITCM reads compared with the program image, AXI-space writes and
// reads through the BIU (a scratch window at AxiBase), loop-buffer reads, and breakpoints
// planted on recently retired PCs; while running, STATUS, ID, CTRL, ITCM and AXI-space reads.
// The predictor applies every write to the model (the scoreboard goes on comparing the program
// with it) and runs with strict_reads: every GPR, FPR, CSR and memory read is checked against
// the model (a read it cannot predict fails the test). A breakpoint halt may come at any time:
// the next halt then finds the core halted with cause BP and DPC at one of the planted
// addresses. The sequence reports when it has done MinOps operations with at least MinHalts
// halts, MinSteps steps, one breakpoint halt, MinMem memory writes and MinAxi AXI-space reads
// (a figure of the log, not a pass condition: memory writes start only once the program has
// retired its first loads, after its start-up code), and goes on until the program ends.
class od_test_dbg_random extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned MinOps = 150;
  localparam int unsigned MinHalts = 20;
  localparam int unsigned MinSteps = 20;
  localparam int unsigned MinMem = 10;
  localparam int unsigned MinAxi = 5;
  // AXI-space scratch window (outside every TCM and the core-local region; the program does
  // not use AXI space)
  localparam bit [31:0] AxiBase = 32'h8000_0000;
  localparam int unsigned AxiBytes = 256;
  // registers the generator uses as data only (its pool without ra, and t0..t2 of its indirect
  // jumps); x4 tp, x8 s0, x9 s1, x10..x17 a0..a7, x18..x20 s2..s4, x28 t3, x29 t4
  localparam int unsigned NumFree = 16;
  localparam int unsigned FreeRegs[NumFree] = '{4, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19,
                                                20, 28, 29};

  bit [31:0]   bp_addr[4];
  bit          bp_on[4];
  int unsigned n_ops;
  int unsigned n_halts;
  int unsigned n_steps;
  int unsigned n_bp_halts;
  int unsigned n_mem;
  int unsigned n_mem_wr;
  int unsigned n_axi_rd;
  int unsigned n_axi_wr;
  bit          halted;
  bit [31:0]   axi_words[$];   // AXI scratch words written (whole words) by the sequence
  od_test_dbg_random_mon dmon;

  function new();
    super.new("random");
    n_ops = 0;
    n_halts = 0;
    n_steps = 0;
    n_bp_halts = 0;
    n_mem = 0;
    n_mem_wr = 0;
    n_axi_rd = 0;
    n_axi_wr = 0;
    halted = 1'b0;
    foreach (bp_on[i]) bp_on[i] = 1'b0;
  endfunction

  // Halts the core; a breakpoint halt may have come first (already halted, or racing the HALT
  // command): then the cause is BP and DPC one of the planted addresses
  task halt_any();
    bit [31:0] s;
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] c;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] dpc;
    bit ok;
    bit e;
    dbg.read_status(s, e);
    if (!s[api::ST_HALTED]) begin
      dbg.cmd(api::CMD_HALT, e);
      expect_ok(e, "CMD HALT");
    end
    dbg.wait_halted(halt_limit, ok);
    check(ok, "no halt after HALT");
    dbg.read_cause(c, e);
    dbg.read_dpc(dpc, e);
    check(dpc == expected_dpc(), $sformatf("DPC %08h at a halt, expected %08h", dpc,
                                           expected_dpc()));
    if (c[2:0] == api::CAUSE_BP) begin
      bit hit;
      hit = 1'b0;
      for (int n = 0; n < num_bp(); n++) hit |= bp_on[n] && bp_addr[n] == {dpc[31:1], 1'b0};
      check(hit, $sformatf("breakpoint halt at %08h, no breakpoint planted there", dpc));
      n_bp_halts++;
    end else begin
      check(c[2:0] == api::CAUSE_HALT, $sformatf("halt with cause %s", api::cause_name(c[2:0])));
    end
    halt_count++;
    halted = 1'b1;
    n_halts++;
  endtask

  task step_checked();
    bit [31:0] dpc0;
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    longint unsigned n0;
    longint unsigned l0;
    bit e;
    dbg.read_dpc(dpc0, e);
    n0 = mb.retired;
    l0 = mb.n_leave;
    dbg.cmd(api::CMD_STEP, e);
    expect_ok(e, "CMD STEP");
    for (int i = 0; i < 2000 && mb.n_leave == l0; i++) @(negedge vif.clk);
    check(mb.n_leave != l0, "the core did not leave the halted state after STEP");
    wait_halt_checked(api::CAUSE_STEP, dpc);
    check(mb.retired == n0 + 1, $sformatf("a step from %08h retired %0d instructions", dpc0,
                                          mb.retired - n0));
    check(mb.last_pc == dpc0, $sformatf("the step from %08h retired %08h", dpc0, mb.last_pc));
    n_steps++;
  endtask

  task itcm_read();
    bit [31:0] a;
    bit [31:0] v;
    bit [31:0] w;
    bit e;
    if (mb.pc_hist.size() == 0) return;
    a = {mb.pc_hist[$urandom_range(mb.pc_hist.size() - 1)][31:2], 2'b00};
    if ((a & ~(cfg.dut_cfg.itcm_bytes - 1)) != cfg.dut_cfg.itcm_base) return;
    dbg.mem_read(a, 2, v, e);
    w = env.img.itcm[(a - cfg.dut_cfg.itcm_base) / 4];
    check(!e && v == w, $sformatf("ITCM word %08h: %08h (err %0b), program image %08h", a, v, e,
                                  w));
    n_mem++;
  endtask

  virtual function void configure();
    env.dbg_pred.strict_reads = 1'b1;
    dmon = new();
    env.mon.add(dmon);
  endfunction

  function bit is_free_reg(int unsigned n);
    foreach (FreeRegs[i]) if (FreeRegs[i] == n) return 1'b1;
    return 1'b0;
  endfunction

  // A GPR the model predicts (written since reset); x0 otherwise
  function int unsigned defined_gpr();
    int unsigned n;
    for (int i = 0; i < 8; i++) begin
      n = $urandom_range(31);
      if (n == 0 || env.dbg_pred.gpr_def[n]) return n;
    end
    return 0;
  endfunction

  // Memory write (size 0..2, random value) into a word the program loads, then sometimes a
  // read back of the same word (the predictor checks it against the model)
  task data_write();
    bit [31:0] a;
    bit [31:0] v;
    int unsigned size;
    bit e;
    if (dmon.addrs.size() == 0) return;
    a = dmon.addrs[$urandom_range(dmon.addrs.size() - 1)];
    size = $urandom_range(2);
    a = a + 32'($urandom_range(3) & ~((1 << size) - 1));
    v = $urandom();
    dbg.mem_write(a, size, v, e);
    expect_ok(e, $sformatf("MEM_DATA write %08h size %0d", a, size));
    n_mem_wr++;
    if ($urandom_range(1) == 1) begin
      dbg.mem_read({a[31:2], 2'b00}, 2, v, e);
      expect_ok(e, "MEM_DATA read after a write");
      n_mem++;
    end
  endtask

  task data_read();
    bit [31:0] a;
    // the value is checked by the predictor (strict_reads)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] v;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e;
    if (dmon.addrs.size() == 0) return;
    a = dmon.addrs[$urandom_range(dmon.addrs.size() - 1)];
    dbg.mem_read(a, 2, v, e);
    expect_ok(e, $sformatf("MEM_DATA read %08h", a));
    n_mem++;
  endtask

  // AXI-space scratch: whole-word writes, then byte, halfword or word writes inside written
  // words and reads of written words (a word never written holds the AXI agent's pattern,
  // which the model does not know: it is not read)
  task axi_write();
    bit [31:0] a;
    bit [31:0] v;
    int unsigned size;
    bit e;
    v = $urandom();
    if (axi_words.size() == 0 || $urandom_range(2) == 0) begin
      a = AxiBase + 32'(4 * $urandom_range(AxiBytes / 4 - 1));
      size = 2;
    end else begin
      a = axi_words[$urandom_range(axi_words.size() - 1)];
      size = $urandom_range(2);
      a = a + 32'($urandom_range(3) & ~((1 << size) - 1));
    end
    dbg.mem_write(a, size, v, e);
    expect_ok(e, $sformatf("AXI-space MEM_DATA write %08h size %0d", a, size));
    if (!e && size == 2) axi_words.push_back(a);
    n_axi_wr++;
  endtask

  task axi_read();
    bit [31:0] a;
    // the value is checked by the predictor (strict_reads)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] v;
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned size;
    bit e;
    if (axi_words.size() == 0) return;
    a = axi_words[$urandom_range(axi_words.size() - 1)];
    size = $urandom_range(2);
    a = a + 32'($urandom_range(3) & ~((1 << size) - 1));
    dbg.mem_read(a, size, v, e);
    expect_ok(e, $sformatf("AXI-space MEM_DATA read %08h size %0d", a, size));
    n_axi_rd++;
  endtask

  static function int unsigned csr_pick(int unsigned k);
    case (k)
      0: return 32'h300;
      1: return 32'h301;
      2: return 32'h305;
      3: return 32'h341;
      4: return 32'h342;
      default: return 32'hF14;
    endcase
  endfunction

  task halted_op();
    bit [31:0] v;
    bit e;
    int unsigned n;
    case ($urandom_range(15))
      0, 1: begin
        n = defined_gpr();
        dbg.read_gpr(n, v, e);
        expect_ok(e, "GPR read");
        if ($urandom_range(1) == 1) begin
          if (is_free_reg(n)) v = $urandom();
          dbg.write_gpr(n, v, e);
          expect_ok(e, "GPR write");
        end
      end
      2: begin
        n = $urandom_range(31);
        if (!env.dbg_pred.fpr_def[n] || $urandom_range(1) == 1) begin
          dbg.write_fpr(n, $urandom(), e);
          expect_ok(e, "FPR write");
        end
        dbg.read_fpr(n, v, e);
        expect_ok(e, "FPR read");
      end
      10, 14, 15: data_write();
      11: data_read();
      12: axi_write();
      13: axi_read();
      3: begin
        dbg.read_csr(csr_pick($urandom_range(5)), v, e);
        expect_ok(e, "CSR read");
      end
      4: begin
        dbg.read_dpc(v, e);
        expect_ok(e, "DPC read");
      end
      5, 6: begin
        repeat ($urandom_range(4, 1)) step_checked();
      end
      7: itcm_read();
      8: begin
        // an output of the call that this test does not need (or read for the predictor)
        /* verilator lint_off UNUSEDSIGNAL */
        bit [31:0] tag;
        bit [31:0] lo;
        bit [31:0] hi;
        /* verilator lint_on UNUSEDSIGNAL */
        dbg.lb_read($urandom_range(cfg.dut_cfg.lb_lines - 1), tag, lo, hi);
        check(!dbg.last_err, "loop-buffer read");
      end
      default: begin
        // plant or clear a breakpoint on a recently retired PC
        n = $urandom_range(num_bp() - 1);
        if (bp_on[n] || mb.pc_hist.size() == 0) begin
          bp_on[n] = 1'b0;
          dbg.set_bp(n, 32'h0, 1'b0);
        end else begin
          bp_addr[n] = mb.pc_hist[$urandom_range(mb.pc_hist.size() - 1)];
          bp_on[n] = 1'b1;
          dbg.set_bp(n, bp_addr[n], 1'b1);
        end
        check(!dbg.last_err, "BP_ADDR write");
      end
    endcase
  endtask

  task running_op();
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] v;
    bit e;
    /* verilator lint_on UNUSEDSIGNAL */
    case ($urandom_range(5))
      0: dbg.read_status(v, e);
      1: dbg.rd(api::ID, v, e);
      2: dbg.rd(api::CTRL, v, e);
      3: itcm_read();
      4: axi_read();
      default: mb.wait_core_cycles($urandom_range(200, 10));
    endcase
  endtask

  virtual task body();
    wait_dbg_cycles(8);
    forever begin
      if (env.st.done) begin
        string m;
        m = $sformatf("[%0t] random: %0d operations, %0d memory writes, ", $time, n_ops, n_mem_wr);
        m = {m, $sformatf("%0d AXI-space writes, %0d AXI-space reads at the end of the program",
                          n_axi_wr, n_axi_rd)};
        $display("%s", m);
        return;
      end
      if (!halted) begin
        if ($urandom_range(3) == 0) halt_any();
        else running_op();
      end else begin
        if ($urandom_range(5) == 0) begin
          resume_checked();
          halted = 1'b0;
        end else begin
          halted_op();
        end
      end
      n_ops++;
      if (!finished && n_ops >= MinOps && n_halts >= MinHalts && n_steps >= MinSteps &&
          n_bp_halts >= 1 && n_mem_wr >= MinMem && n_axi_rd >= MinAxi) begin
        finished = 1'b1;
        $display("[%0t] debug sequence random: minimum reached after %0d operations", $time,
                 n_ops);
      end
      if (n_ops % 50 == 0) begin
        string m;
        m = $sformatf("[%0t] random: %0d operations, %0d halts (%0d at breakpoints), ", $time,
                      n_ops, n_halts, n_bp_halts);
        m = {m, $sformatf("%0d steps, %0d memory reads, %0d memory writes, ", n_steps, n_mem,
                          n_mem_wr)};
        m = {m, $sformatf("%0d AXI-space writes, %0d AXI-space reads, %0d data words seen",
                          n_axi_wr, n_axi_rd, dmon.addrs.size())};
        $display("%s", m);
      end
    end
  endtask

endclass
