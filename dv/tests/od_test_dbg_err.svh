// od_test_dbg_err (+dbg_seq=err, program dbg_err): every PSLVERR case of doc/debug.rst with its
// ERR code, each refused access leaving the state unchanged and reading PRDATA 0:
//   ERR_NOT_HALTED  GPR, FPR, CSR and DPC reads and writes and CMD STEP while the core runs (the
//                   refused writes of x18 and a7 are checked by the program)
//   ERR_ILLEGAL     an unimplemented CSR (0x7B0), a counter the page makes illegal (time,
//                   0xC01), a write of a read-only CSR (mvendorid), an odd DPC, two run commands
//                   in one CMD write (running and halted), MEM_CTRL SIZE 3
//   ERR_ACCESS      memory reads and writes of the core-local region, a bus error of the BIU
//                   (an error window of the AXI slave agent's memory)
//   ERR_DECODE      undefined addresses (gaps, breakpoints, watchpoints and loop-buffer lines
//                   beyond the configuration, unused window offsets), PADDR[1:0] != 0, a write
//                   with PSTRB != 4'hF, a read of CMD, writes of ID, STATUS, CAUSE and LB
//   ERR_ALIGN       MEM_DATA with MEM_ADDR not aligned to the size (auto-increment on: MEM_ADDR
//                   does not advance; a refused write writes nothing)
// ERR keeps the code of the last failed access across a successful one and is cleared by a
// write. ERR_RESET is tested by dbg_reset.
class od_test_dbg_err extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam bit [31:0] AXI_ERR_BASE = 32'h9000_0000;
  localparam bit [31:0] AXI_ERR_SIZE = 32'h0000_1000;

  function new();
    super.new("err");
  endfunction

  virtual function void configure();
    env.axi_slv.mem.add_err_region(AXI_ERR_BASE, AXI_ERR_SIZE, 2'b10);
  endfunction

  // A read refused with code: PSLVERR, PRDATA 0, ERR = code (then cleared)
  task refused_read(input bit [15:0] addr, input bit [2:0] code, input string what);
    bit [31:0] v;
    bit e;
    dbg.rd(addr, v, e);
    check(v == 32'h0, $sformatf("%s: PRDATA %08h of a refused read", what, v));
    expect_err(e, code, $sformatf("%s (read %04h)", what, addr));
  endtask

  task refused_write(input bit [15:0] addr, input bit [31:0] data, input bit [2:0] code,
                     input string what);
    bit e;
    dbg.wr(addr, data, e);
    expect_err(e, code, $sformatf("%s (write %04h)", what, addr));
  endtask

  task expect_reg(input bit [15:0] addr, input bit [31:0] value, input string what);
    bit [31:0] v;
    bit e;
    dbg.rd(addr, v, e);
    check(!e && v == value, $sformatf("%s: %04h reads %08h (err %0b), expected %08h", what, addr,
                                      v, e, value));
  endtask

  task running_cases();
    bit e;
    bit [31:0] s;
    wait_at(1);
    // the program spins in its WAIT: the core runs
    dbg.read_status(s, e);
    check(!e && !s[api::ST_HALTED], $sformatf("STATUS %08h: the core should run", s));
    refused_read(api::GPR_BASE + 16'(4 * 18), api::ERR_NOT_HALTED, "GPR read, running");
    refused_write(api::GPR_BASE + 16'(4 * 18), 32'hDEAD_BEEF, api::ERR_NOT_HALTED,
                  "GPR write, running");
    refused_write(api::GPR_BASE + 16'(4 * 17), 32'h1, api::ERR_NOT_HALTED, "a7 write, running");
    refused_read(api::GPR_BASE, api::ERR_NOT_HALTED, "x0 read, running");
    refused_read(api::FPR_BASE + 16'(4 * 3), api::ERR_NOT_HALTED, "FPR read, running");
    refused_write(api::FPR_BASE + 16'(4 * 3), 32'h3F80_0000, api::ERR_NOT_HALTED,
                  "FPR write, running");
    refused_read(api::CSR_BASE + 16'(4 * 32'h341), api::ERR_NOT_HALTED, "CSR read, running");
    refused_write(api::CSR_BASE + 16'(4 * 32'h341), 32'h100, api::ERR_NOT_HALTED,
                  "CSR write, running");
    refused_read(api::DPC, api::ERR_NOT_HALTED, "DPC read, running");
    refused_write(api::DPC, 32'h100, api::ERR_NOT_HALTED, "DPC write, running");
    refused_write(api::CMD, api::CMD_STEP, api::ERR_NOT_HALTED, "STEP, running");
    // two run commands in one write: refused, the core keeps running, no halt requested
    refused_write(api::CMD, api::CMD_HALT | api::CMD_RESUME, api::ERR_ILLEGAL,
                  "HALT and RESUME in one write, running");
    refused_write(api::CMD, api::CMD_HALT | api::CMD_STEP, api::ERR_ILLEGAL,
                  "HALT and STEP in one write, running");
    refused_write(api::CMD, 32'h7, api::ERR_ILLEGAL, "three run commands, running");
    dbg.read_status(s, e);
    check(!e && s[1:0] == 2'b00, $sformatf("STATUS %08h after refused run commands", s));
    common_cases("running");
  endtask

  // Refused in any state of the core
  task common_cases(input string state);
    bit e;
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] v;
    /* verilator lint_on UNUSEDSIGNAL */
    // decode: gaps of the map
    foreach (undef[i]) begin
      refused_read(undef[i], api::ERR_DECODE, {"undefined address, ", state});
      refused_write(undef[i], 32'hFFFF_FFFF, api::ERR_DECODE, {"undefined address, ", state});
    end
    // breakpoints, watchpoints and loop-buffer lines beyond the configuration
    refused_read(api::BP_BASE + 16'(4 * num_bp()), api::ERR_DECODE, {"BP_ADDR[NumBp], ", state});
    refused_write(api::BP_BASE + 16'(4 * num_bp()), 32'h1, api::ERR_DECODE,
                  {"BP_ADDR[NumBp], ", state});
    refused_read(api::WP_BASE + 16'(16 * num_wp()), api::ERR_DECODE,
                 {"WP_ADDR[NumWp], ", state});
    refused_write(api::WP_BASE + 16'(16 * num_wp() + 8), 32'h3, api::ERR_DECODE,
                  {"WP_CTRL[NumWp], ", state});
    refused_read(api::WP_BASE + 16'hC, api::ERR_DECODE, {"WP window offset 12, ", state});
    refused_read(api::LB_BASE + 16'(16 * cfg.dut_cfg.lb_lines), api::ERR_DECODE,
                 {"LB[lb_lines].TAG, ", state});
    refused_read(api::LB_BASE + 16'hC, api::ERR_DECODE, {"LB window offset 12, ", state});
    refused_read(api::DPC + 16'h4, api::ERR_DECODE, {"after DPC, ", state});
    // misaligned PADDR
    refused_read(16'h0001, api::ERR_DECODE, {"PADDR 0001, ", state});
    refused_read(16'h0006, api::ERR_DECODE, {"PADDR 0006, ", state});
    refused_write(16'h000F, 32'h3, api::ERR_DECODE, {"PADDR 000F (CTRL + 3), ", state});
    refused_read(16'h1002, api::ERR_DECODE, {"PADDR 1002 (GPR window), ", state});
    refused_write(16'h0022, 32'h1234, api::ERR_DECODE, {"PADDR 0022 (MEM_ADDR + 2), ", state});
    expect_reg(api::CTRL, 32'h0, {"CTRL after a misaligned write, ", state});
    expect_reg(api::MEM_ADDR, 32'h0, {"MEM_ADDR after a misaligned write, ", state});
    // partial strobes: refused, nothing written
    foreach (strbs[i]) begin
      dbg.apb.write_strb(api::CTRL, 32'h3, strbs[i], e);
      expect_err(e, api::ERR_DECODE, $sformatf("CTRL write with PSTRB %h, %s", strbs[i], state));
      dbg.apb.write_strb(api::MEM_ADDR, 32'hFFFF_FFFF, strbs[i], e);
      expect_err(e, api::ERR_DECODE, $sformatf("MEM_ADDR write with PSTRB %h, %s", strbs[i],
                                               state));
    end
    expect_reg(api::CTRL, 32'h0, {"CTRL after partial-strobe writes, ", state});
    expect_reg(api::MEM_ADDR, 32'h0, {"MEM_ADDR after partial-strobe writes, ", state});
    // wrong direction
    refused_read(api::CMD, api::ERR_DECODE, {"CMD read, ", state});
    refused_write(api::ID, 32'h0, api::ERR_DECODE, {"ID write, ", state});
    refused_write(api::STATUS, 32'hF, api::ERR_DECODE, {"STATUS write, ", state});
    refused_write(api::CAUSE, 32'h0, api::ERR_DECODE, {"CAUSE write, ", state});
    refused_write(api::LB_BASE, 32'h0, api::ERR_DECODE, {"LB[0].TAG write, ", state});
    refused_write(api::LB_BASE + 16'h8, 32'h0, api::ERR_DECODE, {"LB[0].HI write, ", state});
    // MEM_CTRL size 3: refused, MEM_CTRL keeps its value
    refused_write(api::MEM_CTRL, 32'h13, api::ERR_ILLEGAL, {"MEM_CTRL SIZE 3, ", state});
    expect_reg(api::MEM_CTRL, api::MEM_CTRL_RESET, {"MEM_CTRL after a refused write, ", state});
    // ERR keeps its code across a successful access; a write clears it
    refused_write(16'h0018, 32'h0, api::ERR_DECODE, {"undefined address, ", state});
    dbg.rd(16'h0018, v, e);
    dbg.rd(api::ID, v, e);
    expect_ok(e, "ID read");
    expect_reg(api::ERR, 32'(api::ERR_DECODE), {"ERR after a successful access, ", state});
    dbg.clear_err();
    expect_reg(api::ERR, 32'h0, {"ERR after a clearing write, ", state});
    memory_cases(state);
  endtask

  task memory_cases(input string state);
    bit e;
    bit [31:0] v;
    bit [31:0] xbuf;
    xbuf = cfg.dut_cfg.xdtcm_base + cfg.dut_cfg.xdtcm_bytes - 32'h400;
    // core-local region
    dbg.mem_read(cfg.dut_cfg.periph_base, 2, v, e);
    check(v == 32'h0, $sformatf("core-local read: PRDATA %08h", v));
    expect_err(e, api::ERR_ACCESS, {"memory read of the core-local region, ", state});
    dbg.mem_write(cfg.dut_cfg.periph_base + 32'h10, 2, 32'h1, e);
    expect_err(e, api::ERR_ACCESS, {"memory write of the core-local region, ", state});
    // bus error of the BIU
    dbg.mem_read(AXI_ERR_BASE + 32'h40, 2, v, e);
    expect_err(e, api::ERR_ACCESS, {"memory read with an AXI error, ", state});
    dbg.mem_write(AXI_ERR_BASE + 32'h44, 0, 32'h5A, e);
    expect_err(e, api::ERR_ACCESS, {"memory write with an AXI error, ", state});
    // alignment: MEM_ADDR does not advance, nothing is written
    dbg.mem_write(xbuf, 2, 32'h0000_0000, e);
    expect_ok(e, "X DTCM word write");
    dbg.mem_setup(xbuf + 1, 1, 1'b1, e);
    expect_ok(e, "MEM_ADDR/MEM_CTRL");
    refused_write(api::MEM_DATA, 32'hFFFF, api::ERR_ALIGN, {"halfword at an odd address, ", state});
    expect_reg(api::MEM_ADDR, xbuf + 1, {"MEM_ADDR after a refused auto-increment, ", state});
    dbg.mem_setup(xbuf + 2, 2, 1'b1, e);
    refused_read(api::MEM_DATA, api::ERR_ALIGN, {"word at offset 2, ", state});
    refused_write(api::MEM_DATA, 32'hFFFF_FFFF, api::ERR_ALIGN,
                  {"word write at offset 2, ", state});
    expect_reg(api::MEM_ADDR, xbuf + 2, {"MEM_ADDR after refused word accesses, ", state});
    dbg.mem_setup(xbuf + 3, 2, 1'b0, e);
    refused_read(api::MEM_DATA, api::ERR_ALIGN, {"word at offset 3, ", state});
    dbg.mem_read(xbuf, 2, v, e);
    check(!e && v == 32'h0, $sformatf("X DTCM word after refused writes: %08h", v));
    // leave the memory registers at their reset values for the next case
    dbg.mem_setup(32'h0, 2, 1'b0, e);
  endtask

  bit [15:0] undef[10] = '{16'h0018, 16'h001C, 16'h002C, 16'h0030, 16'h00FC, 16'h0300,
                           16'h0FFC, 16'h1104, 16'h3000, 16'h8000};
  bit [3:0] strbs[5] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};

  task halted_cases();
    bit e;
    bit [31:0] v;
    bit [31:0] dpc;
    bit [31:0] s;
    halt_and_wait(dpc);
    refused_read(api::CSR_BASE + 16'(4 * 32'h7B0), api::ERR_ILLEGAL, "unimplemented CSR 7B0");
    refused_write(api::CSR_BASE + 16'(4 * 32'h7B0), 32'h1, api::ERR_ILLEGAL,
                  "unimplemented CSR 7B0 write");
    refused_read(api::CSR_BASE + 16'(4 * 32'hC01), api::ERR_ILLEGAL, "time (C01)");
    refused_write(api::CSR_BASE + 16'(4 * 32'hF11), 32'h1, api::ERR_ILLEGAL,
                  "write of mvendorid (read-only)");
    dbg.read_csr(32'hF11, v, e);
    check(!e && v == 32'h0, $sformatf("mvendorid reads %08h after a refused write", v));
    refused_write(api::DPC, dpc | 32'h1, api::ERR_ILLEGAL, "odd DPC");
    dbg.read_dpc(v, e);
    check(!e && v == dpc, $sformatf("DPC %08h after a refused write, was %08h", v, dpc));
    refused_write(api::CMD, api::CMD_RESUME | api::CMD_STEP, api::ERR_ILLEGAL,
                  "RESUME and STEP in one write, halted");
    refused_write(api::CMD, api::CMD_HALT | api::CMD_RESUME, api::ERR_ILLEGAL,
                  "HALT and RESUME in one write, halted");
    dbg.read_status(s, e);
    check(!e && s[api::ST_HALTED], $sformatf("STATUS %08h: still halted after refused commands",
                                             s));
    common_cases("halted");
    release_wait();
    resume_checked();
  endtask

  virtual task body();
    running_cases();
    halted_cases();
  endtask

endclass
