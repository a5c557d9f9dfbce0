// od_test_dbg_random (+dbg_seq=random, a generated stream): a mixed random sequence on the fixed
// seed of the test while the random program runs: halts at random delays (checked as in the
// halt test), and while halted random GPR reads and writes (a GPR is written with the value it
// holds, so that the stream's own control flow is kept; the predictor applies the write to the
// model), FPR, CSR and DPC reads, single steps (one retirement each, DPC the next PC), ITCM
// reads compared with the program image, loop-buffer reads, and breakpoints planted on recently
// retired PCs; while running, STATUS, ID, CTRL and ITCM reads. A breakpoint halt may come at any
// time: the next halt then finds the core halted with cause BP and DPC at one of the planted
// addresses. The sequence counts as finished after MinOps operations with at least MinHalts
// halts, MinSteps steps and one breakpoint halt, and goes on until the program ends.
class od_test_dbg_random extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned MinOps = 150;
  localparam int unsigned MinHalts = 20;
  localparam int unsigned MinSteps = 20;

  bit [31:0]   bp_addr[4];
  bit          bp_on[4];
  int unsigned n_ops;
  int unsigned n_halts;
  int unsigned n_steps;
  int unsigned n_bp_halts;
  int unsigned n_mem;
  bit          halted;

  function new();
    super.new("random");
    n_ops = 0;
    n_halts = 0;
    n_steps = 0;
    n_bp_halts = 0;
    n_mem = 0;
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
    case ($urandom_range(9))
      0, 1: begin
        n = $urandom_range(31);
        dbg.read_gpr(n, v, e);
        expect_ok(e, "GPR read");
        if ($urandom_range(1) == 1) begin
          dbg.write_gpr(n, v, e);
          expect_ok(e, "GPR write");
        end
      end
      2: begin
        dbg.read_fpr($urandom_range(31), v, e);
        expect_ok(e, "FPR read");
      end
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
    case ($urandom_range(4))
      0: dbg.read_status(v, e);
      1: dbg.rd(api::ID, v, e);
      2: dbg.rd(api::CTRL, v, e);
      3: itcm_read();
      default: mb.wait_core_cycles($urandom_range(200, 10));
    endcase
  endtask

  virtual task body();
    wait_dbg_cycles(8);
    forever begin
      if (env.st.done) return;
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
          n_bp_halts >= 1) begin
        finished = 1'b1;
        $display("[%0t] debug sequence random: minimum reached after %0d operations", $time,
                 n_ops);
      end
      if (n_ops % 50 == 0) begin
        $display({"[%0t] random: %0d operations, %0d halts (%0d at breakpoints), %0d steps, ",
                  "%0d ITCM reads"},
                 $time, n_ops, n_halts, n_bp_halts, n_steps, n_mem);
      end
    end
  endtask

endclass
