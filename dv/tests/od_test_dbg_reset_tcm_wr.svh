// od_test_dbg_reset_tcm_wr (+dbg_seq=reset_tcm_wr, program dbg_reset_access): a debug reset
// alone (dbg_rst_ni, three debug cycles, the core running) swept over debug partial writes into
// the three TCMs (doc/debug.rst, Resets, "Debug reset, core running"; Memory access: a partial
// write is a read-modify-write in the bank controller that ends one cycle after its grant).
// Each phase writes a byte or a halfword (alternately, every lane in turn) with MEM_DATA into a
// fresh word of the program's block in ITCM, X DTCM or Y DTCM (dbg_ra_iblk, dbg_ra_xblk,
// dbg_ra_yblk; each word holds its block's constant until then) and asserts the debug reset:
//   * coarse: 3q core cycles after the transfer is queued, q = 0 .. 15 (APB phases, the request
//     crossing, the TCM request and its merge, the response crossing)
//   * fine: d = 0 .. 5 core cycles after the rising core clock edge that first sees the debug
//     request of that TCM valid at its arbiter (the probe of od_tb_if), each at four points of the
//     core cycle
// always 0.3 + 0.55 k ns after a rising core clock edge (k = 0 .. 3), never at an edge. What the
// page gives, checked after each reset (od_test_dbg_reset_mem): the transfer completes without
// PSLVERR; the word at address 0 holds the transfer's data when the transfer had not completed
// at the reset (performed again as a word write at MEM_ADDR 0), else its old value (the sequence
// restores it); the target word holds its old value or the old value with the written lanes
// replaced (the write took place or not, whole; never when the transfer had completed before
// the reset); then the write is repeated and the word must hold the merge. The sweep must put the
// reset inside a presented TCM request at least once per TCM.
class od_test_dbg_reset_tcm_wr extends od_test_dbg_reset_mem;

  localparam int unsigned NumCoarse = 16;
  localparam int unsigned NumFineDelay = 6;
  localparam int unsigned NumOffsets = 4;
  localparam int unsigned ItcmValid = $bits(od_tcm_pkg::od_itcm_req_t) - 1;
  localparam int unsigned DtcmValid = $bits(od_tcm_pkg::od_dtcm_req_t) - 1;
  localparam bit [31:0] BlkWord[3] = '{32'h1A2B_3C4D, 32'h2A3B_4C5D, 32'h3A4B_5C6D};

  int unsigned n_req_inside[3];   // resets asserted while the TCM request was presented
  int unsigned n_took[3];         // phases whose write took place before the repetition
  int unsigned n_not_taken[3];

  function new();
    super.new("reset_tcm_wr");
    foreach (n_req_inside[i]) begin
      n_req_inside[i] = 0;
      n_took[i] = 0;
      n_not_taken[i] = 0;
    end
  endfunction

  static function string tcm_name(int unsigned r);
    return (r == 0) ? "ITCM" : ((r == 1) ? "X DTCM" : "Y DTCM");
  endfunction

  // the debug request of TCM r valid at its arbiter
  function bit req_valid(int unsigned r);
    case (r)
      0: return vif.dbg_itcm_req[ItcmValid];
      1: return vif.dbg_xdtcm_req[DtcmValid];
      default: return vif.dbg_ydtcm_req[DtcmValid];
    endcase
  endfunction

  static function int unsigned offset_ps(int unsigned k);
    return 300 + 550 * (k % NumOffsets);
  endfunction

  // One phase: word w of block r, a byte (size 0) or halfword (size 1) write; the reset `delay`
  // core cycles after the queueing (fine 0) or after the request is first seen (fine 1)
  task phase(input int unsigned r, input int unsigned w, input bit fine, input int unsigned delay,
             input int unsigned off_ps);
    od_env_pkg::od_apb_txn t;
    bit [31:0] addr;
    bit [31:0] old_w;
    bit [31:0] mask;
    bit [31:0] merged;
    bit [31:0] v;
    int unsigned size;
    int unsigned lane;
    bit done_before;
    bit unsure;
    bit in_req;
    bit e;
    bit ok;
    int unsigned n;
    string what;
    size = w % 2;
    lane = (size == 0) ? (w / 2) % 4 : 2 * ((w / 2) % 2);
    addr = blk[r] + 4 * w + lane;
    old_w = BlkWord[r];
    mask = ((size == 0) ? 32'h0000_00FF : 32'h0000_FFFF) << (8 * lane);
    t = new();
    t.addr = api::MEM_DATA;
    t.write = 1'b1;
    t.wdata = {4'hE, 4'(r), 8'(w), 8'(8'h5A ^ 8'(w)), 8'(8'hC3 + 8'(w))};
    merged = (old_w & ~mask) | ((t.wdata << (8 * lane)) & mask);
    what = $sformatf("%s %s write at %08h, reset %0d core cycles after the %s + %0d ps",
                     tcm_name(r), (size == 0) ? "byte" : "halfword", addr, delay,
                     fine ? "request is presented" : "queueing", off_ps);
    dbg.mem_setup(addr, size, 1'b0, e);
    expect_ok(e, {what, ": MEM_ADDR and MEM_CTRL writes"});
    start_xfer(t);
    if (fine) begin
      n = 0;
      while (!req_valid(r) && !t.done && n < AnswerLimit) begin
        @(posedge vif.clk);
        n++;
      end
      check(req_valid(r), {what, ": the debug request was not seen at the arbiter"});
    end
    repeat (delay) @(posedge vif.clk);
    #(real'(off_ps) * 1ps);
    in_req = req_valid(r);
    reset_now(t, 0, done_before, unsure);
    if (in_req) n_req_inside[r]++;
    wait_answer(t, what, ok);
    if (!ok) return;
    check_word0(t, done_before, unsure, what);
    // the target word: the write took place (whole) or not
    dbg.mem_read(addr & ~32'h3, 2, v, e);
    if (v == merged) n_took[r]++;
    else if (v == old_w) n_not_taken[r]++;
    outcome(!e && (v == merged || (v == old_w && (!done_before || unsure))),
            $sformatf("%s: the word reads %08h after the reset (PSLVERR %0b); %s %08h%s", what, v,
                      e, "expected the merge", merged, (done_before && !unsure) ?
                      " (the transfer had completed)" : $sformatf(" or the old word %08h",
                                                                   old_w)));
    // the access repeated after the reset
    dbg.mem_write(addr, size, t.wdata, e);
    outcome(!e, {what, ": the repeated write ended with PSLVERR"});
    dbg.mem_read(addr & ~32'h3, 2, v, e);
    outcome(!e && v == merged, $sformatf("%s: after the repeated write the word reads %08h %s %08h",
                                         what, v, "(PSLVERR), expected", merged));
  endtask

  virtual task body();
    int unsigned w;
    setup();
    if (env.st.done) return;
    for (int unsigned r = 0; r < 3; r++) begin
      w = 0;
      for (int unsigned q = 0; q < NumCoarse; q++) begin
        phase(r, w, 1'b0, 3 * q, offset_ps(q));
        w++;
        if (env.st.done) return;
      end
      for (int unsigned d = 0; d < NumFineDelay; d++) begin
        for (int unsigned k = 0; k < NumOffsets; k++) begin
          phase(r, w, 1'b1, d, offset_ps(k));
          w++;
          if (env.st.done) return;
        end
      end
    end
    for (int unsigned r = 0; r < 3; r++) begin
      $display("[%0t] %s: %s: %0d resets inside a presented request, %0d writes taken, %0d %s",
               $time, name, tcm_name(r), n_req_inside[r], n_took[r], n_not_taken[r],
               "not taken before the repetition");
      check(n_req_inside[r] != 0, {tcm_name(r), ": no reset met a presented debug request"});
    end
    check(n_bad == 0, $sformatf("%0d wrong outcomes in %0d phases; the first: %s", n_bad,
                                n_phases, first_bad));
    $display("[%0t] %s: %0d phases, %0d transfers performed again after the reset", $time, name,
             n_phases, n_redone);
    if (env.st.done) return;
    end_program();
  endtask

endclass
