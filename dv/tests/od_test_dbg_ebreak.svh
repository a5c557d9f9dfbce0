// od_test_dbg_ebreak (+dbg_seq=ebreak, program dbg_ebreak): EBREAK of doc/debug.rst. With
// CTRL.EBREAK_HALT an EBREAK (32-bit) and a C.EBREAK halt with cause EBREAK before they commit:
// DPC at them (the next PC of the last retired instruction, and the instruction there, read
// through the memory window, is the EBREAK), mepc and mcause unchanged; the sequence writes DPC
// past each and resumes. Without EBREAK_HALT both trap (the program checks the handler's
// record). WAIT 3 ends the test.
class od_test_dbg_ebreak extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  function new();
    super.new("ebreak");
  endfunction

  task expect_ebreak(input bit [31:0] mepc0, input bit [31:0] mcause0,
                     input int unsigned len);
    bit [31:0] dpc;
    bit [31:0] v;
    bit e;
    wait_halt_checked(api::CAUSE_EBREAK, dpc);
    dbg.mem_read(dpc, 1, v, e);
    expect_ok(e, "ITCM read at DPC");
    if (len == 4) begin
      check(v[15:0] == 16'h0073, $sformatf("instruction at DPC %08h: %04h, not the EBREAK", dpc,
                                           v[15:0]));
    end else begin
      check(v[15:0] == 16'h9002, $sformatf("instruction at DPC %08h: %04h, not the C.EBREAK",
                                           dpc, v[15:0]));
    end
    dbg.read_csr(32'h341, v, e);
    check(!e && v == mepc0, $sformatf("mepc %08h after the EBREAK halt, was %08h", v, mepc0));
    dbg.read_csr(32'h342, v, e);
    check(!e && v == mcause0, $sformatf("mcause %08h after the EBREAK halt, was %08h", v,
                                        mcause0));
    dbg.write_dpc(dpc + len, e);
    expect_ok(e, "DPC write past the EBREAK");
    resume_checked();
  endtask

  virtual task body();
    bit [31:0] mepc0;
    bit [31:0] mcause0;
    // an output of the call that this test does not need (or read for the predictor)
    /* verilator lint_off UNUSEDSIGNAL */
    bit e;
    /* verilator lint_on UNUSEDSIGNAL */
    halt_at(1);
    dbg.set_ctrl(1'b0, 1'b1);
    dbg.read_csr(32'h341, mepc0, e);
    dbg.read_csr(32'h342, mcause0, e);
    check(mepc0 == 32'h444 && mcause0 == 32'hB, $sformatf("mepc %08h, mcause %08h at WAIT 1",
                                                          mepc0, mcause0));
    resume_checked();
    expect_ebreak(mepc0, mcause0, 4);
    expect_ebreak(mepc0, mcause0, 2);
    halt_at(2);
    dbg.set_ctrl(1'b0, 1'b0);
    resume_checked();
    halt_at(3);
    resume_checked();
  endtask

endclass
