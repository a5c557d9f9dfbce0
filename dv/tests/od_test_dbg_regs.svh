// od_test_dbg_regs (+dbg_seq=regs, program dbg_regs): the register map of doc/debug.rst.
// From reset: ID (magic, version, the loop-buffer ways and lines, watchpoints and breakpoints of
// the configuration), the reset value of every register, CMD.CLR_RESET, every writable bit of
// CTRL, MEM_ADDR, MEM_CTRL, BP_ADDR and WP_* (unlisted bits read 0), written while the core
// runs (those registers do not need a halt; the breakpoint and watchpoint patterns point at
// addresses the program never reaches). At the program's WAIT 1 (core halted): every GPR and
// FPR read (values checked by the debug predictor against the model), x0 reads 0 and ignores a
// write, x18..x27, f8, f9, mepc and CSR 0x810 written and read back, mscratch holding the WAIT
// command, DPC read and written (the program resumes at regs_dpc and checks every value).
// At WAIT 2: every window again and every loop-buffer line (TAG, LO, HI).
class od_test_dbg_regs extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  function new();
    super.new("regs");
  endfunction

  static function bit [31:0] dbg_val(int unsigned n);
    return 32'hDB000000 | (n << 8) | n;
  endfunction

  task expect_reg(input bit [15:0] addr, input bit [31:0] value, input string what);
    bit [31:0] v;
    bit e;
    dbg.rd(addr, v, e);
    expect_ok(e, {what, " read"});
    check(v == value, $sformatf("%s (%04h) = %08h, expected %08h", what, addr, v, value));
  endtask

  task write_read(input bit [15:0] addr, input bit [31:0] wval, input bit [31:0] rval,
                  input string what);
    bit e;
    dbg.wr(addr, wval, e);
    expect_ok(e, $sformatf("%s write %08h", what, wval));
    expect_reg(addr, rval, what);
  endtask

  task check_reset_values();
    bit [31:0] id;
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned ways_log2;
    /* verilator lint_on UNUSEDSIGNAL */
    ways_log2 = $clog2(cfg.dut_cfg.lb_ways);
    id = {api::ID_MAGIC, api::ID_VERSION, 4'(ways_log2), 8'(cfg.dut_cfg.lb_lines),
          4'(num_wp()), 4'(num_bp())};
    expect_reg(api::ID, id, "ID");
    expect_reg(api::STATUS, 32'h4, "STATUS after power-on (CORE_RESET)");
    expect_reg(api::CTRL, 32'h0, "CTRL reset value");
    expect_reg(api::CAUSE, 32'h0, "CAUSE reset value");
    expect_reg(api::ERR, 32'h0, "ERR reset value");
    expect_reg(api::MEM_ADDR, 32'h0, "MEM_ADDR reset value");
    expect_reg(api::MEM_CTRL, api::MEM_CTRL_RESET, "MEM_CTRL reset value");
    for (int unsigned n = 0; n < num_bp(); n++) begin
      expect_reg(api::BP_BASE + 16'(4 * n), 32'h0, $sformatf("BP_ADDR[%0d] reset value", n));
    end
    for (int unsigned n = 0; n < num_wp(); n++) begin
      expect_reg(api::WP_BASE + 16'(16 * n), 32'h0, $sformatf("WP_ADDR[%0d] reset value", n));
      expect_reg(api::WP_BASE + 16'(16 * n + 4), 32'h0, $sformatf("WP_MASK[%0d] reset value",
                                                                    n));
      expect_reg(api::WP_BASE + 16'(16 * n + 8), 32'h0, $sformatf("WP_CTRL[%0d] reset value",
                                                                    n));
    end
  endtask

  task check_writable_bits();
    bit e;
    // CMD.CLR_RESET clears the sticky CORE_RESET
    dbg.cmd(api::CMD_CLR_RESET, e);
    expect_ok(e, "CMD CLR_RESET");
    expect_reg(api::STATUS, 32'h0, "STATUS after CLR_RESET");
    // CTRL: HALT_ON_RESET and EBREAK_HALT (the program has no EBREAK and is not reset)
    write_read(api::CTRL, 32'hFFFF_FFFF, 32'h3, "CTRL");
    write_read(api::CTRL, 32'h1, 32'h1, "CTRL");
    write_read(api::CTRL, 32'h2, 32'h2, "CTRL");
    write_read(api::CTRL, 32'h0, 32'h0, "CTRL");
    // MEM_ADDR: 32 bits
    foreach (pat[i]) write_read(api::MEM_ADDR, pat[i], pat[i], "MEM_ADDR");
    write_read(api::MEM_ADDR, 32'h0, 32'h0, "MEM_ADDR");
    // MEM_CTRL: SIZE [1:0] (0 to 2), AUTOINC [4]; other bits read 0
    write_read(api::MEM_CTRL, 32'hFFFF_FFEE, 32'h2, "MEM_CTRL");
    write_read(api::MEM_CTRL, 32'hFFFF_FFFE, 32'h12, "MEM_CTRL");
    write_read(api::MEM_CTRL, 32'h0000_0011, 32'h11, "MEM_CTRL");
    write_read(api::MEM_CTRL, 32'h0000_0000, 32'h0, "MEM_CTRL");
    write_read(api::MEM_CTRL, api::MEM_CTRL_RESET, api::MEM_CTRL_RESET, "MEM_CTRL");
    // BP_ADDR[n]: [31:1] address, [0] enable (enabled patterns at unreachable addresses)
    for (int unsigned n = 0; n < num_bp(); n++) begin
      foreach (pat[i]) begin
        write_read(api::BP_BASE + 16'(4 * n), pat[i], pat[i], $sformatf("BP_ADDR[%0d]", n));
      end
      write_read(api::BP_BASE + 16'(4 * n), 32'h0, 32'h0, $sformatf("BP_ADDR[%0d]", n));
    end
    // WP_*[n]: address and mask 32 bits with the watchpoint disabled; WP_CTRL [1:0] with an
    // address in AXI space the program never accesses and no mask
    for (int unsigned n = 0; n < num_wp(); n++) begin
      foreach (pat[i]) begin
        write_read(api::WP_BASE + 16'(16 * n), pat[i], pat[i], $sformatf("WP_ADDR[%0d]", n));
        write_read(api::WP_BASE + 16'(16 * n + 4), pat[i], pat[i],
                   $sformatf("WP_MASK[%0d]", n));
      end
      write_read(api::WP_BASE + 16'(16 * n + 4), 32'h0, 32'h0, $sformatf("WP_MASK[%0d]", n));
      write_read(api::WP_BASE + 16'(16 * n), 32'hFFFF_FFF0, 32'hFFFF_FFF0,
                 $sformatf("WP_ADDR[%0d]", n));
      write_read(api::WP_BASE + 16'(16 * n + 8), 32'hFFFF_FFFF, 32'h3,
                 $sformatf("WP_CTRL[%0d]", n));
      write_read(api::WP_BASE + 16'(16 * n + 8), 32'h1, 32'h1, $sformatf("WP_CTRL[%0d]", n));
      write_read(api::WP_BASE + 16'(16 * n + 8), 32'h2, 32'h2, $sformatf("WP_CTRL[%0d]", n));
      write_read(api::WP_BASE + 16'(16 * n + 8), 32'h0, 32'h0, $sformatf("WP_CTRL[%0d]", n));
      write_read(api::WP_BASE + 16'(16 * n), 32'h0, 32'h0, $sformatf("WP_ADDR[%0d]", n));
    end
    // ERR: a write of any value clears it (it is 0 here: no access failed)
    write_read(api::ERR, 32'hFFFF_FFFF, 32'h0, "ERR");
  endtask

  bit [31:0] pat[4] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_0000};

  // Every GPR and FPR read (the predictor compares them with the model), x0 = 0
  task read_all_windows();
    bit [31:0] v;
    bit e;
    for (int unsigned n = 0; n < 32; n++) begin
      dbg.read_gpr(n, v, e);
      expect_ok(e, $sformatf("x%0d read", n));
      if (n == 0) check(v == 32'h0, $sformatf("x0 reads %08h", v));
    end
    for (int unsigned n = 0; n < 32; n++) begin
      dbg.read_fpr(n, v, e);
      expect_ok(e, $sformatf("f%0d read", n));
    end
    foreach (csrs[i]) begin
      dbg.read_csr(csrs[i], v, e);
      expect_ok(e, $sformatf("CSR %03h read", csrs[i]));
    end
    dbg.read_dpc(v, e);
    expect_ok(e, "DPC read");
  endtask

  int unsigned csrs[12] = '{32'h300, 32'h301, 32'h304, 32'h305, 32'h340, 32'h341, 32'h342,
                            32'h343, 32'hF14, 32'h800, 32'h802, 32'h810};

  task halted_window();
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] v;
    bit [31:0] target;
    bit e;
    wait_at(1);
    halt_and_wait(dpc);
    read_all_windows();
    // mscratch holds the WAIT command of point 1
    dbg.read_csr(32'h340, v, e);
    check(!e && v == 32'hA000_0161, $sformatf("mscratch = %08h, the WAIT 1 command is A0000161",
                                              v));
    // x0 ignores writes
    dbg.write_gpr(0, 32'hFFFF_FFFF, e);
    expect_ok(e, "x0 write");
    dbg.read_gpr(0, v, e);
    check(!e && v == 32'h0, $sformatf("x0 reads %08h after a write", v));
    for (int unsigned n = 18; n < 28; n++) begin
      dbg.write_gpr(n, dbg_val(n), e);
      expect_ok(e, $sformatf("x%0d write", n));
      dbg.read_gpr(n, v, e);
      check(!e && v == dbg_val(n), $sformatf("x%0d reads %08h after writing %08h", n, v,
                                             dbg_val(n)));
    end
    dbg.write_fpr(8, 32'h3FC0_0000, e);
    expect_ok(e, "f8 write");
    dbg.write_fpr(9, 32'hC049_0FDB, e);
    expect_ok(e, "f9 write");
    dbg.read_fpr(8, v, e);
    check(!e && v == 32'h3FC0_0000, $sformatf("f8 reads %08h", v));
    dbg.read_fpr(9, v, e);
    check(!e && v == 32'hC049_0FDB, $sformatf("f9 reads %08h", v));
    dbg.write_csr(32'h341, 32'h0000_1234, e);
    expect_ok(e, "mepc write");
    dbg.read_csr(32'h341, v, e);
    check(!e && v == 32'h0000_1234, $sformatf("mepc reads %08h", v));
    dbg.write_csr(32'h810, 32'h0002_0100, e);
    expect_ok(e, "CSR 810 write");
    dbg.read_csr(32'h810, v, e);
    check(!e && v == 32'h0002_0100, $sformatf("CSR 810 reads %08h", v));
    // DPC: resume at the address in a6
    dbg.read_gpr(16, target, e);
    expect_ok(e, "a6 read");
    dbg.write_dpc(target, e);
    expect_ok(e, "DPC write");
    dbg.read_dpc(v, e);
    check(!e && v == target, $sformatf("DPC reads %08h after writing %08h", v, target));
    release_wait();
    resume_checked();
  endtask

  task final_window();
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    bit [31:0] tag;
    bit [31:0] lo;
    bit [31:0] hi;
    /* verilator lint_on UNUSEDSIGNAL */
    wait_at(2);
    halt_and_wait(dpc);
    read_all_windows();
    for (int unsigned i = 0; i < cfg.dut_cfg.lb_lines; i++) begin
      dbg.lb_read(i, tag, lo, hi);
      check(!dbg.last_err, $sformatf("loop-buffer line %0d read: PSLVERR", i));
    end
    release_wait();
    resume_checked();
  endtask

  virtual task body();
    // the status synchronizer and both reset synchronizers settle after the release
    wait_dbg_cycles(8);
    check_reset_values();
    check_writable_bits();
    halted_window();
    final_window();
  endtask

endclass
