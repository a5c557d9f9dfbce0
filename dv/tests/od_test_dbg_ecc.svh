// od_test_dbg_ecc (+dbg_seq=ecc, program ecc_dbg.S): debug memory accesses of TCM words with ECC
// errors (doc/debug.rst, ERR_ECC and Accesses; doc/tcm.rst, ECC). The program builds the
// buffers of ecc_bufs.inc (X in s2, Y in s3, ITCM in s4) and waits at WAIT 1; halted there the
// sequence, per X and Y DTCM: reads w0 (corrected: the true data, checked by the predictor
// against the model), reads w3 (uncorrectable: ERR_ECC), writes a halfword into w4 (corrected:
// merged, OK), a byte into w7 (uncorrectable: ERR_ECC, nothing written), reads w7 again
// (ERR_ECC), writes w7 as a word (OK, clean), reads w7 and w4 (OK); for the ITCM: reads line 0
// half 0 (corrected), line 1 half 1 (ERR_ECC), writes a halfword into line 2 half 0 (corrected,
// OK), a byte into line 3 half 0 (ERR_ECC), reads it (ERR_ECC) and line 2 (OK). The program
// checks the counters (corrected 2, uncorrectable 3 per TCM), the record (requester debug) and
// the merged words after the resume. The PRDATA of an ERR_ECC read is printed, not checked:
// doc/debug.rst gives 0 for every refused access and "its data as read" for this one.
class od_test_dbg_ecc extends od_test_dbg_seq;

  localparam bit [2:0] ERR_ECC = 3'd7;

  function new();
    super.new("ecc");
  endfunction

  // the data is checked by the debug predictor against the model
  task rd_ok(bit [31:0] a, int unsigned size, string what);
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] v;
    /* verilator lint_on UNUSEDSIGNAL */
    bit        e;
    dbg.mem_read(a, size, v, e);
    expect_ok(e, $sformatf("%s: read at %08h", what, a));
  endtask

  task rd_ecc(bit [31:0] a, int unsigned size, string what);
    bit [31:0] v;
    bit        e;
    dbg.mem_read(a, size, v, e);
    $display("[%0t] debug ECC: %s: read at %08h: err %0b, PRDATA %08h", $time, what, a, e, v);
    expect_err(e, ERR_ECC, $sformatf("%s: read at %08h", what, a));
  endtask

  task wr_ok(bit [31:0] a, int unsigned size, bit [31:0] d, string what);
    bit e;
    dbg.mem_write(a, size, d, e);
    expect_ok(e, $sformatf("%s: write at %08h", what, a));
  endtask

  task wr_ecc(bit [31:0] a, int unsigned size, bit [31:0] d, string what);
    bit e;
    dbg.mem_write(a, size, d, e);
    expect_err(e, ERR_ECC, $sformatf("%s: write at %08h", what, a));
  endtask

  virtual task body();
    bit [31:0] b[3];
    bit        e;
    halt_at(1);
    for (int k = 0; k < 3; k++) begin
      dbg.read_gpr(18 + k, b[k], e);
      expect_ok(e, "buffer address read");
    end
    for (int k = 0; k < 3; k++) begin
      env.dbg_pred.set_ue(b[k] + 12, 1'b1);
      env.dbg_pred.set_ue(b[k] + ((k < 2) ? 28 : 24), 1'b1);
    end
    for (int k = 0; k < 2; k++) begin
      string n;
      n = (k == 0) ? "X DTCM" : "Y DTCM";
      rd_ok(b[k] + 0, 2, {n, " w0 (corrected)"});
      rd_ecc(b[k] + 12, 2, {n, " w3 (uncorrectable)"});
      wr_ok(b[k] + 18, 1, 32'h0000_BEEF, {n, " halfword into w4 (corrected)"});
      wr_ecc(b[k] + 29, 0, 32'h0000_00C3, {n, " byte into w7 (uncorrectable)"});
      rd_ecc(b[k] + 28, 2, {n, " w7 after the refused write"});
      wr_ok(b[k] + 28, 2, 32'h7777_0007, {n, " word into w7"});
      rd_ok(b[k] + 28, 2, {n, " w7 after the word write"});
      rd_ok(b[k] + 16, 2, {n, " w4 after the merge"});
    end
    rd_ok(b[2] + 0, 2, "ITCM line 0 half 0 (corrected)");
    rd_ecc(b[2] + 12, 2, "ITCM line 1 half 1 (uncorrectable)");
    wr_ok(b[2] + 16, 1, 32'h0000_1234, "ITCM halfword into line 2 half 0 (corrected)");
    wr_ecc(b[2] + 26, 0, 32'h0000_0055, "ITCM byte into line 3 half 0 (uncorrectable)");
    rd_ecc(b[2] + 24, 2, "ITCM line 3 half 0 after the refused write");
    rd_ok(b[2] + 16, 2, "ITCM line 2 half 0 after the merge");
    resume_checked();
    wait_at(2);
  endtask

endclass
