// od_dbg_test_err: every PSLVERR case of doc/debug.rst (Errors) with its ERR code: undefined
// addresses, read-only and write-only registers, misaligned PADDR, partial strobes, an illegal
// MEM_CTRL size, misaligned memory addresses, the core-local region, a bus error, accesses
// that need a halted core while it runs, STEP while running, two run commands in one write,
// illegal CSRs, FPRs without an FPU, an odd DPC, loop-buffer lines and words past the buffer,
// and accesses while the core is held in reset. A failed access changes nothing.
class od_dbg_test_err extends od_dbg_test;
  function new(od_dbg_env env);
    super.new(env);
  endfunction

  task automatic run();
    logic [31:0] d;
    env.prog_spin();
    // Undefined addresses and directions
    foreach (undef[i]) begin
      env.expect_err(1'b0, undef[i], '0, od_dbg_pkg::ERR_DECODE, $sformatf(
                     "read of undefined %04h", undef[i]));
      env.expect_err(1'b1, undef[i], 32'h1, od_dbg_pkg::ERR_DECODE, $sformatf(
                     "write of undefined %04h", undef[i]));
    end
    env.expect_err(1'b1, od_dbg_pkg::REG_ID, 32'h1, od_dbg_pkg::ERR_DECODE, "write ID");
    env.expect_err(1'b1, od_dbg_pkg::REG_STATUS, 32'h1, od_dbg_pkg::ERR_DECODE, "write STATUS");
    env.expect_err(1'b1, od_dbg_pkg::REG_CAUSE, 32'h1, od_dbg_pkg::ERR_DECODE, "write CAUSE");
    env.expect_err(1'b0, od_dbg_pkg::REG_CMD, '0, od_dbg_pkg::ERR_DECODE, "read CMD");
    env.expect_err(1'b1, od_dbg_pkg::WIN_LB, '0, od_dbg_pkg::ERR_DECODE, "write LB");
    env.expect_err(1'b0, od_dbg_pkg::WIN_LB + 16'hC, '0, od_dbg_pkg::ERR_DECODE, "LB word 3");
    if (LB_LINES < od_dbg_pkg::LB_MAX_LINES) begin
      env.expect_err(1'b0, od_dbg_pkg::WIN_LB + 16'(16 * LB_LINES), '0, od_dbg_pkg::ERR_DECODE,
                     "LB line past the buffer");
    end
    if (NUM_BP < 4) begin
      env.expect_err(1'b1, od_dbg_pkg::WIN_BP + 16'(4 * NUM_BP), 32'h1, od_dbg_pkg::ERR_DECODE,
                     "breakpoint past the configuration");
    end
    env.expect_err(1'b1, od_dbg_pkg::WIN_WP + 16'(16 * NUM_WP), 32'h1, od_dbg_pkg::ERR_DECODE,
                   "watchpoint past the configuration");
    env.expect_err(1'b0, od_dbg_pkg::WIN_WP + 16'hC, '0, od_dbg_pkg::ERR_DECODE,
                   "watchpoint word 3");
    env.expect_err(1'b0, od_dbg_pkg::REG_CTRL + 16'h2, '0, od_dbg_pkg::ERR_DECODE,
                   "misaligned PADDR");
    env.expect_err(1'b1, od_dbg_pkg::REG_CTRL, 32'h1, od_dbg_pkg::ERR_DECODE, "partial PSTRB",
                   4'h1);
    env.rd_exp(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL unchanged by the refused writes");
    env.expect_err(1'b1, od_dbg_pkg::REG_MEM_CTRL, 32'h13, od_dbg_pkg::ERR_ILLEGAL,
                   "MEM_CTRL size 3");
    // Memory: alignment, region, bus error
    env.mem_setup(CFG.xdtcm_base + 32'h2, 2, 1'b1);
    env.expect_err(1'b0, od_dbg_pkg::REG_MEM_DATA, '0, od_dbg_pkg::ERR_ALIGN, "misaligned word");
    env.rd_exp(od_dbg_pkg::REG_MEM_ADDR, CFG.xdtcm_base + 32'h2, "no auto-increment on error");
    env.mem_setup(CFG.xdtcm_base + 32'h1, 1, 1'b0);
    env.expect_err(1'b1, od_dbg_pkg::REG_MEM_DATA, '0, od_dbg_pkg::ERR_ALIGN, "misaligned half");
    env.mem_setup(CFG.periph_base + 32'h10, 2, 1'b0);
    env.expect_err(1'b0, od_dbg_pkg::REG_MEM_DATA, '0, od_dbg_pkg::ERR_ACCESS,
                   "core-local region read");
    env.expect_err(1'b1, od_dbg_pkg::REG_MEM_DATA, '0, od_dbg_pkg::ERR_ACCESS,
                   "core-local region write");
    env.mem_setup({od_dbg_tb_cfg_pkg::BIU_ERR_HI, 16'h0040}, 2, 1'b1);
    env.expect_err(1'b0, od_dbg_pkg::REG_MEM_DATA, '0, od_dbg_pkg::ERR_ACCESS, "bus error read");
    env.expect_err(1'b1, od_dbg_pkg::REG_MEM_DATA, '0, od_dbg_pkg::ERR_ACCESS, "bus error write");
    env.rd_exp(od_dbg_pkg::REG_MEM_ADDR, {od_dbg_tb_cfg_pkg::BIU_ERR_HI, 16'h0040},
               "no auto-increment after a bus error");
    // Accesses that need a halted core while it runs
    env.expect_err(1'b0, od_dbg_pkg::WIN_GPR + 16'h4, '0, od_dbg_pkg::ERR_NOT_HALTED, "GPR read");
    env.expect_err(1'b1, od_dbg_pkg::WIN_GPR + 16'h4, '0, od_dbg_pkg::ERR_NOT_HALTED, "GPR write");
    env.expect_err(1'b0, od_dbg_pkg::WIN_FPR, '0, od_dbg_pkg::ERR_NOT_HALTED, "FPR read");
    env.expect_err(1'b0, od_dbg_pkg::WIN_CSR + 16'(4 * 12'h300), '0, od_dbg_pkg::ERR_NOT_HALTED,
                   "CSR read");
    env.expect_err(1'b1, od_dbg_pkg::WIN_CSR + 16'(4 * 12'h300), '0, od_dbg_pkg::ERR_NOT_HALTED,
                   "CSR write");
    env.expect_err(1'b0, od_dbg_pkg::REG_DPC, '0, od_dbg_pkg::ERR_NOT_HALTED, "DPC read");
    env.expect_err(1'b1, od_dbg_pkg::REG_DPC, PROG_BASE, od_dbg_pkg::ERR_NOT_HALTED, "DPC write");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'h1 << od_dbg_pkg::CMD_STEP,
                   od_dbg_pkg::ERR_NOT_HALTED, "STEP while running");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'h3, od_dbg_pkg::ERR_ILLEGAL, "HALT and RESUME");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'h6, od_dbg_pkg::ERR_ILLEGAL, "RESUME and STEP");
    env.status(d);
    od_dbg_log::check(!d[od_dbg_pkg::STATUS_HALT_REQ], "refused commands requested no halt");
    // Halted: illegal CSR, FPR without FPU, odd DPC
    env.halt();
    env.expect_err(1'b0, od_dbg_pkg::WIN_CSR + 16'(4 * 12'h7FF), '0, od_dbg_pkg::ERR_ILLEGAL,
                   "unimplemented CSR");
    env.expect_err(1'b1, od_dbg_pkg::WIN_CSR + 16'(4 * 12'hF11), '0, od_dbg_pkg::ERR_ILLEGAL,
                   "read-only CSR write");
    env.cif.fpu_present = 1'b0;
    env.expect_err(1'b1, od_dbg_pkg::WIN_FPR + 16'h10, '0, od_dbg_pkg::ERR_ILLEGAL,
                   "FPR write without FPU");
    env.expect_err(1'b1, od_dbg_pkg::REG_DPC, PROG_BASE + 32'h3, od_dbg_pkg::ERR_ILLEGAL,
                   "odd DPC");
    env.resume();
    // The core held in reset: core-side state answers ERR_RESET, configuration still works
    env.wr(od_dbg_pkg::WIN_BP, 32'h0000_0F01, "BP0 before the core reset");
    fork
      env.reset_core(3000);
    join_none
    env.dbg_cycles(10);
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'hC, "STATUS while the core is in reset");
    env.expect_err(1'b0, od_dbg_pkg::WIN_GPR, '0, od_dbg_pkg::ERR_RESET, "GPR in reset");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'h1, od_dbg_pkg::ERR_RESET, "HALT in reset");
    env.expect_err(1'b0, od_dbg_pkg::REG_CAUSE, '0, od_dbg_pkg::ERR_RESET, "CAUSE in reset");
    env.mem_setup(CFG.ydtcm_base, 2, 1'b0);
    env.expect_err(1'b0, od_dbg_pkg::REG_MEM_DATA, '0, od_dbg_pkg::ERR_RESET, "memory in reset");
    env.expect_err(1'b0, od_dbg_pkg::WIN_LB, '0, od_dbg_pkg::ERR_RESET, "loop buffer in reset");
    env.rd_exp(od_dbg_pkg::WIN_BP, 32'h0000_0F01, "BP0 kept and readable in core reset");
    env.wr(od_dbg_pkg::REG_CTRL, 32'h0, "CTRL in core reset");
    // CMD while the core is in reset (doc/debug.rst, Commands while the core is held in reset)
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'h1 << od_dbg_pkg::CMD_CLR_RESET,
                   od_dbg_pkg::ERR_RESET, "CLR_RESET in core reset");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'h2, od_dbg_pkg::ERR_RESET, "RESUME in reset");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'h4, od_dbg_pkg::ERR_RESET, "STEP in reset");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'hA, od_dbg_pkg::ERR_RESET,
                   "RESUME with CLR_RESET in reset");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'h3, od_dbg_pkg::ERR_ILLEGAL,
                   "two run commands in reset");
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'hE, od_dbg_pkg::ERR_ILLEGAL,
                   "two run commands with CLR_RESET in reset");
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'hC, "reset flag stays set while in reset");
    wait (env.cif.rst_core_n);
    env.core_cycles(10);
    // a refused command with CLR_RESET changes nothing: STEP of a running core
    env.expect_err(1'b1, od_dbg_pkg::REG_CMD, 32'hC, od_dbg_pkg::ERR_NOT_HALTED,
                   "STEP with CLR_RESET, core running");
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h4, "reset flag kept after a refused CLR_RESET");
    env.cmd(od_dbg_pkg::CMD_CLR_RESET, "CLR_RESET after the core reset");
    env.rd_exp(od_dbg_pkg::REG_STATUS, 32'h0, "STATUS after the core reset");
    env.wr(od_dbg_pkg::WIN_BP, 32'h0, "BP0 off");
  endtask

  logic [15:0] undef[14] = '{
      16'h0018,
      16'h001C,
      16'h002C,
      16'h0030,
      16'h00FC,
      16'h0300,
      16'h1104,
      16'h1200,
      16'h1FFC,
      16'h2400,
      16'h3000,
      16'h3FFC,
      16'h8000,
      16'hFFFC
  };
endclass
