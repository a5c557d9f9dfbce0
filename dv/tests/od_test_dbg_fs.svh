// od_test_dbg_fs (+dbg_seq=fs, program dbg_fs): floating-point state through the debug port
// (doc/debug.rst, Floating-point state and mstatus.FS; doc/registers.rst). Halted at WAIT 2:
//   * mstatus.FS written Off through the CSR window; every read and write of fflags, frm and
//     fcsr ends with PSLVERR and ERR_ILLEGAL, and mstatus reads back unchanged;
//   * FPR writes and reads with FS Off complete (f5 = DBG_VAL(5), f6 random) and leave FS Off;
//   * FS written Initial: fcsr = 0x40 completes, mstatus then reads FS Dirty with SD set, frm
//     reads 2, fflags 0, fcsr 0x40;
//   * the old mstatus is written back (FS Off): fcsr is refused again.
// The program checks f5, frm and fflags itself after the resume (it enables FS first). The
// predictor checks every outcome and read against the model as well.
class od_test_dbg_fs extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  localparam int unsigned CsrMstatus = 32'h300;
  localparam int unsigned CsrFflags = 32'h001;
  localparam int unsigned CsrFrm = 32'h002;
  localparam int unsigned CsrFcsr = 32'h003;
  localparam bit [31:0] FsMask = 32'h0000_6000;
  localparam bit [31:0] FsInitial = 32'h0000_2000;
  localparam bit [31:0] SdBit = 32'h8000_0000;

  function new();
    super.new("fs");
  endfunction

  task rd_csr_ok(input int unsigned n, output bit [31:0] v, input string what);
    bit e;
    dbg.read_csr(n, v, e);
    expect_ok(e, what);
  endtask

  task wr_csr_ok(input int unsigned n, input bit [31:0] v, input string what);
    bit e;
    dbg.write_csr(n, v, e);
    expect_ok(e, what);
  endtask

  task fp_csrs_refused(input string state);
    int unsigned nums[3] = '{CsrFflags, CsrFrm, CsrFcsr};
    string names[3] = '{"fflags", "frm", "fcsr"};
    bit [31:0] v;
    bit e;
    foreach (nums[i]) begin
      dbg.read_csr(nums[i], v, e);
      expect_err(e, api::ERR_ILLEGAL, $sformatf("%s read, %s", names[i], state));
      check(v == 32'h0, $sformatf("%s read refused with PRDATA %08h", names[i], v));
      dbg.write_csr(nums[i], 32'h0000_0081, e);
      expect_err(e, api::ERR_ILLEGAL, $sformatf("%s write, %s", names[i], state));
    end
  endtask

  virtual task body();
    bit [31:0] ms0;
    bit [31:0] ms_off;
    bit [31:0] v;
    bit [31:0] f6;
    bit e;
    wait_at(1);
    halt_at(2);
    rd_csr_ok(CsrMstatus, ms0, "mstatus read");
    ms_off = ms0 & ~(FsMask | SdBit);
    wr_csr_ok(CsrMstatus, ms_off, "mstatus write, FS Off");
    rd_csr_ok(CsrMstatus, v, "mstatus read, FS Off");
    check((v & FsMask) == 0, $sformatf("mstatus %08h after writing FS Off", v));
    fp_csrs_refused("FS Off");
    rd_csr_ok(CsrMstatus, v, "mstatus read after the refused FP CSR accesses");
    check(v == ms_off, $sformatf("mstatus %08h after refused accesses, %08h before", v, ms_off));
    // FPRs with FS Off
    dbg.write_fpr(5, od_test_dbg_regs::dbg_val(5), e);
    expect_ok(e, "f5 write, FS Off");
    f6 = $urandom();
    dbg.write_fpr(6, f6, e);
    expect_ok(e, "f6 write, FS Off");
    dbg.read_fpr(5, v, e);
    check(!e && v == od_test_dbg_regs::dbg_val(5),
          $sformatf("f5 read with FS Off: %08h (err %0b), written %08h", v, e,
                    od_test_dbg_regs::dbg_val(5)));
    dbg.read_fpr(6, v, e);
    check(!e && v == f6, $sformatf("f6 read with FS Off: %08h (err %0b), written %08h", v, e,
                                   f6));
    rd_csr_ok(CsrMstatus, v, "mstatus read after the FPR writes");
    check(v == ms_off, $sformatf("mstatus %08h after FPR writes with FS Off, %08h before", v,
                                 ms_off));
    // FS Initial: the FP CSRs are reachable; a write makes FS Dirty
    wr_csr_ok(CsrMstatus, ms_off | FsInitial, "mstatus write, FS Initial");
    wr_csr_ok(CsrFcsr, 32'h0000_0040, "fcsr write, FS Initial");
    rd_csr_ok(CsrMstatus, v, "mstatus read after the fcsr write");
    check((v & FsMask) == FsMask && (v & SdBit) != 0,
          $sformatf("mstatus %08h after a debug fcsr write (FS Dirty and SD expected)", v));
    rd_csr_ok(CsrFrm, v, "frm read");
    check(v == 32'h2, $sformatf("frm %08h, 2 written", v));
    rd_csr_ok(CsrFflags, v, "fflags read");
    check(v == 32'h0, $sformatf("fflags %08h, 0 written", v));
    rd_csr_ok(CsrFcsr, v, "fcsr read");
    check(v == 32'h40, $sformatf("fcsr %08h, 0x40 written", v));
    // back to the program's mstatus (FS Off): refused again
    wr_csr_ok(CsrMstatus, ms0, "mstatus write back");
    rd_csr_ok(CsrMstatus, v, "mstatus read after the write back");
    if ((ms0 & FsMask) == 0) begin
      check(v == ms_off, $sformatf("mstatus %08h after the write back of %08h", v, ms0));
      dbg.read_csr(CsrFcsr, v, e);
      expect_err(e, api::ERR_ILLEGAL, "fcsr read after FS is Off again");
    end
    resume_checked();
  endtask

endclass
