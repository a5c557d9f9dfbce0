// od_dbg_test_regs: every register of the map (doc/debug.rst, Register map): reset values,
// read-back of each writable field, fields that read zero, the register windows (breakpoints,
// watchpoints, GPR, FPR, CSR, DPC, loop buffer), and register access of a halted core against
// the core model's state.
class od_dbg_test_regs extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  task automatic run();
    logic [31:0] d;
    logic [31:0] v;
    // Reset values. The core was in reset after the debug side left reset: CORE_RESET is set.
    env.rd_exp(od_dbg_pkg::REG_ID, exp_id(), "ID");
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h4, "STATUS after reset");
    env.rd_exp(od_dbg_pkg::REG_ERR, 32'h0, "ERR after reset");
    env.rd_exp(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL after reset");
    env.rd_exp(od_dbg_pkg::REG_CAUSE, 32'h0, "CAUSE after reset");
    env.rd_exp(od_dbg_pkg::REG_MEM_ADDR, 32'h0, "MEM_ADDR after reset");
    env.rd_exp(od_dbg_pkg::REG_MEM_CTRL, 32'h2, "MEM_CTRL after reset");
    for (int n = 0; n < NUM_BP; n++) begin
      env.rd_exp(od_dbg_pkg::WIN_BP + 16'(4 * n), 32'h0, $sformatf("BP%0d after reset", n));
    end
    for (int n = 0; n < NUM_WP; n++) begin
      for (int k = 0; k < 3; k++) begin
        env.rd_exp(od_dbg_pkg::WIN_WP + 16'(16 * n + 4 * k), 32'h0, $sformatf(
                   "WP%0d word %0d after reset", n, k));
      end
    end
    // CMD: clear the reset flag
    env.cmd(od_dbg_pkg::CMD_CLR_RESET, "CMD CLR_RESET");
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h0, "STATUS after CLR_RESET");
    env.wr(od_dbg_pkg::REG_CMD, 32'h0, "CMD without command");
    // CTRL: two bits
    env.wr(od_dbg_pkg::REG_CTRL, 32'hFFFF_FFFF, "CTRL all ones");
    env.rd_exp(od_dbg_pkg::REG_CTRL, 32'h3, "CTRL reads HALT_ON_RESET and EBREAK_HALT only");
    env.wr(od_dbg_pkg::REG_CTRL, 32'hFFFF_FFFC, "CTRL");
    env.rd_exp(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL cleared");
    // MEM_ADDR: 32 bits; MEM_CTRL: size and auto-increment
    foreach (v_pat[i]) begin
      env.wr(od_dbg_pkg::REG_MEM_ADDR, v_pat[i], "MEM_ADDR");
      env.rd_exp(od_dbg_pkg::REG_MEM_ADDR, v_pat[i], "MEM_ADDR read-back");
    end
    env.wr(od_dbg_pkg::REG_MEM_CTRL, 32'hFFFF_FFF1, "MEM_CTRL");
    env.rd_exp(od_dbg_pkg::REG_MEM_CTRL, 32'h11, "MEM_CTRL reads size and AUTOINC");
    env.wr(od_dbg_pkg::REG_MEM_CTRL, 32'h0, "MEM_CTRL byte");
    env.rd_exp(od_dbg_pkg::REG_MEM_CTRL, 32'h0, "MEM_CTRL byte read-back");
    env.expect_err(1'b1, od_dbg_pkg::REG_MEM_CTRL, 32'h3, od_dbg_pkg::ERR_ILLEGAL, "size 3");
    env.rd_exp(od_dbg_pkg::REG_MEM_CTRL, 32'h0, "MEM_CTRL unchanged by the refused write");
    // Breakpoint and watchpoint registers: every bit
    for (int n = 0; n < NUM_BP; n++) begin
      foreach (v_pat[i]) begin
        v = v_pat[i] ^ (32'h1111_1111 * n);
        env.wr(od_dbg_pkg::WIN_BP + 16'(4 * n), v, $sformatf("BP%0d", n));
        env.rd_exp(od_dbg_pkg::WIN_BP + 16'(4 * n), v, $sformatf("BP%0d read-back", n));
      end
      env.wr(od_dbg_pkg::WIN_BP + 16'(4 * n), 32'h0, $sformatf("BP%0d off", n));
    end
    for (int n = 0; n < NUM_WP; n++) begin
      foreach (v_pat[i]) begin
        v = v_pat[i] ^ (32'h0F0F_0F0F * n);
        env.wr(od_dbg_pkg::WIN_WP + 16'(16 * n), v, $sformatf("WP%0d ADDR", n));
        env.wr(od_dbg_pkg::WIN_WP + 16'(16 * n + 4), ~v, $sformatf("WP%0d MASK", n));
        env.wr(od_dbg_pkg::WIN_WP + 16'(16 * n + 8), v, $sformatf("WP%0d CTRL", n));
        env.rd_exp(od_dbg_pkg::WIN_WP + 16'(16 * n), v, $sformatf("WP%0d ADDR read-back", n));
        env.rd_exp(od_dbg_pkg::WIN_WP + 16'(16 * n + 4), ~v, $sformatf("WP%0d MASK read-back", n));
        env.rd_exp(od_dbg_pkg::WIN_WP + 16'(16 * n + 8), v & 32'h3, $sformatf(
                   "WP%0d CTRL read-back", n));
      end
      env.wr(od_dbg_pkg::WIN_WP + 16'(16 * n + 8), 32'h0, $sformatf("WP%0d off", n));
    end
    // Loop-buffer window: every word of every line against the loop-buffer model
    for (int i = 0; i < LB_LINES; i++) begin
      env.cif.lbm_line[i] = od_pkg::line_addr_t'($urandom());
      env.cif.lbm_v[i]    = $urandom_range(1);
      env.cif.lbm_e[i]    = $urandom_range(1);
      env.cif.lbm_l[i]    = $urandom_range(1);
      env.cif.lbm_data[i] = {$urandom(), $urandom()};
    end
    for (int i = 0; i < LB_LINES; i++) begin
      env.rd_exp(od_dbg_pkg::WIN_LB + 16'(16 * i), {
                 env.cif.lbm_line[i], env.cif.lbm_l[i], env.cif.lbm_e[i], env.cif.lbm_v[i]},
                 $sformatf("LB line %0d tag", i));
      env.rd_exp(od_dbg_pkg::WIN_LB + 16'(16 * i + 4), env.cif.lbm_data[i][31:0], $sformatf(
                 "LB line %0d data low", i));
      env.rd_exp(od_dbg_pkg::WIN_LB + 16'(16 * i + 8), env.cif.lbm_data[i][63:32], $sformatf(
                 "LB line %0d data high", i));
    end
    // Registers of a halted core
    env.prog_spin();
    env.core_cycles(50);
    env.expect_err(1'b0, od_dbg_pkg::WIN_GPR + 16'h4, '0, od_dbg_pkg::ERR_NOT_HALTED,
                   "GPR while running");
    env.halt("halt for register access");
    for (int r = 0; r < 32; r++) begin
      v = $urandom();
      env.wr(od_dbg_pkg::WIN_GPR + 16'(4 * r), v, $sformatf("x%0d", r));
      od_dbg_log::check_eq($sformatf("core model x%0d after the write", r), env.cif.gpr[r],
                           (r == 0) ? 32'h0 : v);
      env.cif.gpr[r] = (r == 0) ? 32'h0 : v ^ 32'hA5A5_0000;
      env.rd_exp(od_dbg_pkg::WIN_GPR + 16'(4 * r), env.cif.gpr[r], $sformatf("x%0d", r));
    end
    env.cif.fpu_present = 1'b0;
    env.expect_err(1'b0, od_dbg_pkg::WIN_FPR + 16'h8, '0, od_dbg_pkg::ERR_ILLEGAL,
                   "FPR without FPU");
    env.cif.fpu_present = 1'b1;
    for (int r = 0; r < 32; r++) begin
      v = $urandom();
      env.wr(od_dbg_pkg::WIN_FPR + 16'(4 * r), v, $sformatf("f%0d", r));
      od_dbg_log::check_eq($sformatf("core model f%0d after the write", r), env.cif.fpr[r], v);
      env.rd_exp(od_dbg_pkg::WIN_FPR + 16'(4 * r), v, $sformatf("f%0d", r));
    end
    env.cif.fpu_present = 1'b0;
    // CSR window: implemented numbers read and write, read-only and unimplemented ones fail
    foreach (csr_nums[i]) begin
      env.rd_exp(od_dbg_pkg::WIN_CSR + 16'(4 * csr_nums[i]), env.cif.csr[csr_nums[i]], $sformatf(
                 "CSR %03h", csr_nums[i]));
      if (csr_nums[i][11:10] != 2'b11) begin
        v = $urandom();
        env.wr(od_dbg_pkg::WIN_CSR + 16'(4 * csr_nums[i]), v, $sformatf("CSR %03h", csr_nums[i]));
        od_dbg_log::check_eq($sformatf("core model CSR %03h", csr_nums[i]),
                             env.cif.csr[csr_nums[i]], v);
        env.rd_exp(od_dbg_pkg::WIN_CSR + 16'(4 * csr_nums[i]), v, $sformatf(
                   "CSR %03h read-back", csr_nums[i]));
      end else begin
        v = env.cif.csr[csr_nums[i]];
        env.expect_err(1'b1, od_dbg_pkg::WIN_CSR + 16'(4 * csr_nums[i]), ~v,
                       od_dbg_pkg::ERR_ILLEGAL, $sformatf("read-only CSR %03h", csr_nums[i]));
        od_dbg_log::check_eq("read-only CSR unchanged", env.cif.csr[csr_nums[i]], v);
      end
    end
    env.expect_err(1'b0, od_dbg_pkg::WIN_CSR + 16'(4 * 12'h123), '0, od_dbg_pkg::ERR_ILLEGAL,
                   "unimplemented CSR read");
    env.expect_err(1'b1, od_dbg_pkg::WIN_CSR + 16'(4 * 12'h123), '0, od_dbg_pkg::ERR_ILLEGAL,
                   "unimplemented CSR write");
    // DPC: the core's next PC; writes need a halfword address; the core resumes there
    env.expect_dpc(env.cif.arch_next_pc, "DPC is the core's next PC");
    env.expect_err(1'b1, od_dbg_pkg::REG_DPC, PROG_BASE + 32'h41, od_dbg_pkg::ERR_ILLEGAL,
                   "odd DPC");
    env.wr(od_dbg_pkg::REG_DPC, PROG_BASE + 32'h42, "DPC");
    od_dbg_log::check_eq("core model next PC after the DPC write", env.cif.arch_next_pc,
                         PROG_BASE + 32'h42);
    env.expect_dpc(PROG_BASE + 32'h42, "DPC read-back");
    d = env.commits();
    env.resume("resume at the written DPC");
    env.core_cycles(40);
    od_dbg_log::check(env.commits() > d, "core runs after resume");
    od_dbg_log::check_eq("first instruction after resume", env.cif.log_pc[d%65536],
                         PROG_BASE + 32'h42);
    env.rd_exp(od_dbg_pkg::REG_ERR, 32'h0, "ERR clear at the end");
  endtask

  logic [31:0] v_pat[5] = '{
      32'h0000_0000,
      32'hFFFF_FFFF,
      32'hA5A5_5A5A,
      32'h5A5A_A5A5,
      32'h1234_5679
  };
  logic [11:0] csr_nums[7] = '{12'h300, 12'h340, 12'h341, 12'h7C0, 12'h800, 12'h8FF, 12'hF14};
endclass
