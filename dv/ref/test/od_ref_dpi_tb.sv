// od_ref_dpi_tb: checks the DPI-C layer and od_ref_pkg::od_ref_model end to end in Verilator.
// Loads a short program (integer, store, MAC, counter read, dual load, compare, ECALL), steps
// it through the class and compares every retire-record field it touches with values worked
// out by hand; then, in the sensor-hub configuration, an interrupt entry, a core-local load and
// an illegal entry through step_ev() and event_error(); then the PMP entry count each
// configuration passes to the model. Prints "dpi: N passed, M failed" and stops with $fatal on
// any failure.
module od_ref_dpi_tb;

  import od_pkg::*;
  import od_ref_pkg::*;

  int unsigned n_pass;
  int unsigned n_fail;

  task automatic check(string what, logic [63:0] got, logic [63:0] exp);
    if (got === exp) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL %s: got 0x%0h expected 0x%0h", what, got, exp);
    end
  endtask

  initial begin
    od_ref_model m;
    /* verilator lint_off UNUSEDSIGNAL */
    // The test checks the fields each instruction writes; the others are zero by construction.
    od_retire_t r;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [31:0] prog[8];
    n_pass = 0;
    n_fail = 0;
    prog[0] = 32'h00500093;  // addi x1, x0, 5
    prog[1] = 32'h00030137;  // lui x2, 0x30
    prog[2] = 32'h00112023;  // sw x1, 0(x2)
    prog[3] = 32'h0010e6fb;  // MACS acc1, x1, x1
    prog[4] = 32'hb00021f3;  // csrr x3, mcycle
    prog[5] = 32'h0070832b;  // dual load x6 <- [a0], x7 <- [a1]
    prog[6] = 32'h0010817b;  // CMPEQ f2, x1, x1
    prog[7] = 32'h00000073;  // ecall
    m = new(OD_CFG_NPU_CONTROL, 32'h0000_0000, 32'h0000_0007);
    for (int unsigned i = 0; i < 8; i++) begin
      m.write_word(4 * i, prog[i]);
    end
    m.write_word(32'h0002_0000, 32'h1111_1111);
    check("read_byte", {56'd0, m.read_byte(32'h0002_0001)}, 64'h11);
    check("set_csr a0", {63'd0, m.set_csr(12'h810, 32'h0002_0000)}, 64'd1);
    check("set_csr m0", {63'd0, m.set_csr(12'h818, 32'd4)}, 64'd1);
    check("set_csr a1", {63'd0, m.set_csr(12'h811, 32'h0003_0000)}, 64'd1);
    check("set_csr m1", {63'd0, m.set_csr(12'h819, 32'd4)}, 64'd1);
    check("set_csr mtvec", {63'd0, m.set_csr(12'h305, 32'h0000_0100)}, 64'd1);
    check("set_csr bad", {63'd0, m.set_csr(12'h7C7, 32'h0)}, 64'd0);

    r = m.step(0);
    check("addi valid", {63'd0, r.valid}, 64'd1);
    check("addi pc", {32'd0, r.pc}, 64'd0);
    check("addi raw", {32'd0, r.raw}, 64'h00500093);
    check("addi rvc", {63'd0, r.rvc}, 64'd0);
    check("addi gpr_we", {63'd0, r.gpr_we}, 64'd1);
    check("addi gpr_waddr", {59'd0, r.gpr_waddr}, 64'd1);
    check("addi gpr_wdata", {32'd0, r.gpr_wdata}, 64'd5);
    check("addi next_pc", {32'd0, r.next_pc}, 64'd4);
    r = m.step(0);
    check("lui wdata", {32'd0, r.gpr_wdata}, 64'h0003_0000);
    r = m.step(0);
    check("sw kind", {62'd0, r.mem[0].kind}, {62'd0, MEMK_STORE});
    check("sw addr", {32'd0, r.mem[0].addr}, 64'h0003_0000);
    check("sw size", {62'd0, r.mem[0].size}, 64'd2);
    check("sw wdata", {32'd0, r.mem[0].wdata}, 64'd5);
    check("sw gpr_we", {63'd0, r.gpr_we}, 64'd0);
    r = m.step(0);
    check("mac acc_we", {60'd0, r.acc_we}, 64'b0010);
    check("mac acc_wdata", {24'd0, r.acc_wdata[0]}, 64'd25);
    r = m.step(32'h0000_1234);
    check("mcycle value", {32'd0, r.gpr_wdata}, 64'h1234);
    check("mcycle csr_we", {63'd0, r.csr_we}, 64'd0);
    r = m.step(0);
    check("dload x", {32'd0, r.gpr_wdata}, 64'h1111_1111);
    check("dload x addr", {59'd0, r.gpr_waddr}, 64'd6);
    check("dload y we", {63'd0, r.gpr2_we}, 64'd1);
    check("dload y addr", {59'd0, r.gpr2_waddr}, 64'd7);
    check("dload y", {32'd0, r.gpr2_wdata}, 64'd5);
    check("dload ar_we", {62'd0, r.ar_we}, 64'b11);
    check("dload ar_idx1", {61'd0, r.ar_idx[1]}, 64'd1);
    check("dload ar_wdata0", {32'd0, r.ar_wdata[0]}, 64'h0002_0004);
    check("dload ar_wdata1", {32'd0, r.ar_wdata[1]}, 64'h0003_0004);
    check("dload mem1 kind", {62'd0, r.mem[1].kind}, {62'd0, MEMK_LOAD});
    check("dload mem1 addr", {32'd0, r.mem[1].addr}, 64'h0003_0000);
    check("dload mem1 rdata", {32'd0, r.mem[1].rdata}, 64'd5);
    r = m.step(0);
    check("cmp sflag_we", {63'd0, r.sflag_we}, 64'd1);
    check("cmp sflag_wdata", {56'd0, r.sflag_wdata}, 64'h04);
    r = m.step(0);
    check("ecall trap", {63'd0, r.trap}, 64'd1);
    check("ecall cause", {58'd0, r.trap_cause}, 64'd11);
    check("ecall tval", {32'd0, r.trap_tval}, 64'd0);
    check("ecall next_pc", {32'd0, r.next_pc}, 64'h100);
    check("ecall pred_off", {63'd0, r.pred_off}, 64'd0);

    check("state x6", {32'd0, m.get_gpr(6)}, 64'h1111_1111);
    check("state acc1", {24'd0, m.get_acc(1)}, 64'd25);
    check("state mcause", {32'd0, m.get_csr(12'h342)}, 64'd11);
    check("state mepc", {32'd0, m.get_csr(12'h341)}, 64'd28);
    check("state mhartid", {32'd0, m.get_csr(12'hF14)}, 64'd7);
    check("state minstret", {32'd0, m.get_csr(12'hB02)}, 64'd7);
    check("state pc", {32'd0, m.get_pc()}, 64'h100);
    check("state priv", {62'd0, m.get_priv()}, 64'd3);
    m.set_gpr(9, 32'hDEAD_BEEF);
    check("set_gpr", {32'd0, m.get_gpr(9)}, 64'hDEAD_BEEF);
    // PMP entries from the configuration: pmpaddr7 exists in both, implemented with 8 entries
    check("pmp npu set", {63'd0, m.set_csr(12'h3B7, 32'h5)}, 64'd1);
    check("pmp npu pmpaddr7", {32'd0, m.get_csr(12'h3B7)}, 64'd5);
    m.free();
    m = new(OD_CFG_SENSOR_HUB, 32'h0000_0000, 32'h0000_0000);
    check("pmp sensor set", {63'd0, m.set_csr(12'h3B7, 32'h5)}, 64'd1);
    check("pmp sensor pmpaddr7", {32'd0, m.get_csr(12'h3B7)}, 64'd0);
    check("pmp sensor set3", {63'd0, m.set_csr(12'h3B3, 32'h5)}, 64'd1);
    check("pmp sensor pmpaddr3", {32'd0, m.get_csr(12'h3B3)}, 64'd5);
    m.free();

    // Sensor-hub: 16 sources, 2 shadow-stack entries; vector table at the ITCM base (reset)
    m = new(OD_CFG_SENSOR_HUB, 32'h0000_0100, 32'h0);
    m.write_word(32'h0000_000C, 32'h0000_0200);  // vector of ID 3
    m.write_word(32'h0000_0010, 32'h0000_0200);  // vector of ID 4
    m.write_word(32'h0000_0100, 32'h00500093);   // addi x1, x0, 5
    m.write_word(32'h0000_0200, 32'h7C3022F3);   // csrr x5, odssctl
    m.write_word(32'h0000_0204, 32'h4043A303);   // lw x6, 1028(x7): CAND at 0x0004_0C04
    m.write_word(32'h0000_0208, 32'h7C3022F3);   // csrr x5, odssctl
    check("irq set mstatus", {63'd0, m.set_csr(12'h300, 32'h0000_1808)}, 64'd1);
    check("irq set mie", {63'd0, m.set_csr(12'h304, 32'h0000_0800)}, 64'd1);
    m.set_gpr(7, 32'h0004_0800);
    r = m.step_ev(0, 0, 1'b1, 1'b0, 1'b0, 7'd3, 4'd5);
    check("irq entry pc", {32'd0, r.pc}, 64'h200);
    check("irq entry intr_before", {63'd0, r.intr_before}, 64'd1);
    check("irq entry intr_id", {57'd0, r.intr_id}, 64'd3);
    check("irq entry intr_prio", {60'd0, r.intr_prio}, 64'd5);
    check("irq entry odssctl", {32'd0, r.gpr_wdata}, 64'h21);  // count 1, depth 2
    check("irq entry legal", {63'd0, m.event_error() == ""}, 64'd1);
    check("irq mepc", {32'd0, m.get_csr(12'h341)}, 64'h100);
    check("irq mcause", {32'd0, m.get_csr(12'h342)}, 64'h8000_0013);
    check("irq odlevel", {32'd0, m.get_csr(12'h7C1)}, 64'd5);
    r = m.step_ev(0, 32'h0002_1013, 1'b0, 1'b0, 1'b0, 7'd0, 4'd0);
    check("periph load kind", {62'd0, r.mem[0].kind}, {62'd0, MEMK_LOAD});
    check("periph load addr", {32'd0, r.mem[0].addr}, 64'h0004_0C04);
    check("periph load rdata", {32'd0, r.mem[0].rdata}, 64'h0002_1013);
    check("periph load x6", {32'd0, r.gpr_wdata}, 64'h0002_1013);
    r = m.step_ev(0, 0, 1'b1, 1'b0, 1'b0, 7'd4, 4'd5);  // priority not above odlevel 5
    check("irq illegal flagged", {63'd0, m.event_error() != ""}, 64'd1);
    check("irq illegal pc", {32'd0, r.pc}, 64'h200);
    m.free();

    $display("dpi: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) begin
      $fatal(1, "od_ref_dpi_tb failed");
    end
    $finish;
  end

endmodule
