// od_test_dbg_irq: halt and step inside nested interrupt handlers (+dbg_seq=irq, program
// cases/dbg_irq.S; doc/debug.rst, Run control; doc/trap.rst, Interrupt entry and return).
// 1. At the program's WAIT 20 (in h2, level 5, two shadow-stack entries) the core is halted;
//    odlevel, odssctl, mepc and mcause are read (checked against the reference model by the
//    debug predictor; odlevel must also be 5). The pin of edge source 3 (priority 7) is pulsed
//    while halted; after 200 core cycles the core must still be halted with no entry taken.
//    Six steps follow with the request pending: each one record (predictor), none with an
//    interrupt entry (interrupts are masked during a step).
// 2. RESUME: the request is taken after the resume; the interrupt monitor holds the entry
//    (the overflow-trap entry first in sensor-hub) to the bound of doc/trap.rst, counted from
//    the first cycle in which the core is no longer halted. The program's WAIT 30 in h3 halts
//    the core again: an entry must have been taken, odlevel is 7; all 21 words of the oldest
//    shadow-stack entry are read through odssidx/odssdata (checked against the model).
// 3. The rest of h3 is stepped, its MRET included: after the MRET step DPC is the return PC in
//    h2 (the model's next PC), odlevel is 5 again and odssctl shows one entry fewer. RESUME;
//    the handlers return and the program checks the order of the entries and empty stacks.
class od_test_dbg_irq extends od_test_dbg_seq;

  localparam int unsigned Src3 = 3;
  localparam int unsigned MaxSteps = 40;
  localparam bit [11:0] CSR_MEPC = 12'h341;
  localparam bit [11:0] CSR_MCAUSE = 12'h342;
  localparam bit [11:0] CSR_ODLEVEL = 12'h7C1;
  localparam bit [11:0] CSR_ODSSCTL = 12'h7C3;
  localparam bit [11:0] CSR_ODSSIDX = 12'h7C5;
  localparam bit [11:0] CSR_ODSSDATA = 12'h7C6;

  od_test_dbg_irq_mon imon;

  function new();
    super.new("irq");
  endfunction

  task rd_csr(input bit [11:0] n, output bit [31:0] v);
    bit e;
    dbg.read_csr(32'(n), v, e);
    expect_ok(e, $sformatf("CSR %03h read", n));
  endtask

  task step_checked(output bit [31:0] dpc);
    bit e;
    dbg.cmd(od_env_pkg::od_dbg_api::CMD_STEP, e);
    expect_ok(e, "CMD STEP");
    wait_halt_checked(od_env_pkg::od_dbg_api::CAUSE_STEP, dpc);
  endtask

  virtual task body();
    /* verilator lint_off UNUSEDSIGNAL */
    // the command code and cycle are not needed
    bit [7:0] code;
    int unsigned p;
    longint unsigned cyc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] a_mret;
    bit [31:0] dpc;
    bit [31:0] v;
    bit [31:0] ss_before;
    bit [31:0] s;
    bit e;
    int unsigned n0;
    int unsigned nsteps;
    imon = new();
    env.mon.add(imon);
    mb.next_cmd(code, p, cyc);
    a_mret = p;
    // 1: halted in h2
    halt_at_point(20, dpc);
    rd_csr(CSR_ODLEVEL, v);
    check(v == 32'd5, $sformatf("odlevel %0d in h2, 5 expected", v));
    rd_csr(CSR_ODSSCTL, v);
    rd_csr(CSR_MEPC, v);
    rd_csr(CSR_MCAUSE, v);
    n0 = imon.n_intr;
    env.irq.drv.pulse_at(Src3, 0, 4);
    mb.wait_core_cycles(200);
    dbg.read_status(s, e);
    check(!e && s[od_env_pkg::od_dbg_api::ST_HALTED], "the core left the halted state");
    check(imon.n_intr == n0, "an interrupt entry retired while the core was halted");
    for (int unsigned i = 0; i < 6; i++) begin
      step_checked(dpc);
      check(imon.n_intr == n0, $sformatf("step %0d with source 3 pending took an interrupt", i));
    end
    rd_csr(CSR_ODLEVEL, v);
    check(v == 32'd5, $sformatf("odlevel %0d after the steps, 5 expected", v));
    // 2: resume; source 3 is taken; halted again in h3
    dbg.cmd(od_env_pkg::od_dbg_api::CMD_RESUME, e);
    expect_ok(e, "CMD RESUME");
    halt_at_point(30, dpc);
    check(imon.n_intr > n0, "no interrupt entry after the resume with source 3 pending");
    rd_csr(CSR_ODLEVEL, v);
    check(v == 32'd7, $sformatf("odlevel %0d in h3, 7 expected", v));
    rd_csr(CSR_ODSSCTL, ss_before);
    rd_csr(CSR_MEPC, v);
    rd_csr(CSR_MCAUSE, v);
    for (int unsigned w = 0; w < 21; w++) begin
      dbg.write_csr(32'(CSR_ODSSIDX), w, e);
      expect_ok(e, "odssidx write");
      rd_csr(CSR_ODSSDATA, v);
    end
    // 3: step to the end of h3, its MRET included
    nsteps = 0;
    while (nsteps < MaxSteps && !env.st.done) begin
      step_checked(dpc);
      nsteps++;
      check(imon.n_intr == n0 + ((cfg.dut_cfg.shadow_depth < 3) ? 2 : 1),
            "an interrupt entry during a step in h3");
      if (mb.last_pc == a_mret) break;
    end
    check(mb.last_pc == a_mret, $sformatf("the MRET at %08h was not stepped in %0d steps",
                                          a_mret, nsteps));
    rd_csr(CSR_ODLEVEL, v);
    check(v == 32'd5, $sformatf("odlevel %0d after the stepped MRET, 5 expected", v));
    rd_csr(CSR_ODSSCTL, v);
    check(v[3:0] + 4'd1 == ss_before[3:0],
          $sformatf("odssctl %08h after the stepped MRET, %08h before", v, ss_before));
    // the entry of source 3 after the resume was measured by the interrupt monitor (which fails
    // the test above the bound)
    check(env.irq.mon.n_entry >= 3, $sformatf("the interrupt monitor measured %0d entries",
                                              env.irq.mon.n_entry));
    $display("[%0t] irq: %0d entries seen, MRET stepped after %0d steps, DPC %08h", $time,
             imon.n_intr, nsteps, dpc);
    resume_checked();
  endtask

endclass
