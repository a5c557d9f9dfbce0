// od_test_dbg_reset_tcm_wr (+dbg_seq=reset_tcm_wr, program dbg_reset_access): a debug reset
// alone (dbg_rst_ni, three debug cycles, the core running) swept over debug partial writes into
// the three TCMs (doc/debug.rst, Resets; Memory access: a partial write is a read-modify-write
// in the bank controller that ends one cycle after its grant). Each phase writes a byte or a
// halfword (alternately, every lane in turn) with MEM_DATA into a fresh word of the program's
// block in ITCM, X DTCM or Y DTCM (dbg_ra_iblk, dbg_ra_xblk, dbg_ra_yblk; each word holds its
// block's constant until then) and asserts the debug reset, always 0.3 + 0.55 k ns after a
// rising core clock edge (k = 0 .. 3), never at an edge:
//   * queue reference: 3q core cycles after the transfer is queued, q = 0 .. 15 (APB phases,
//     the request crossing, the TCM request and its merge, the response crossing), k = q mod 4
//   * start reference: d = 0 .. 7 core cycles after the rising core clock edge after which the
//     operation start of od_dbg_exec shows (the probe of od_tb_if), each at k = 0 .. 3: the
//     start passing its synchronizer, the acceptance, the request and the merge
//   * request reference: d = 0 .. 3 core cycles after the edge after which the debug request of
//     that TCM shows at its arbiter, each at k = 0 .. 3
// What the page gives, checked after each reset (od_test_dbg_reset_mem): the transfer completes
// without PSLVERR; MEM_ADDR and MEM_CTRL read their reset values; the word at address 0 holds
// the transfer's data when the transfer had not completed at the reset (performed again as a word
// write at MEM_ADDR 0), else its old value (the sequence restores it). The target word holds the
// merge (the old value with the written lanes replaced) when the write was accepted by the
// access port for certain: its TCM request was presented at the reset (it runs to its grant and
// merge), od_dbg_exec had started it three or more core cycles before the reset, or the
// transfer had completed; otherwise the merge or the old value (accepted or not, whole). Then
// the write is repeated and the word must hold the merge. The sweep must, in every TCM, put the
// reset inside a presented TCM request and after a certain acceptance before the transfer's
// end, at least once each.
class od_test_dbg_reset_tcm_wr extends od_test_dbg_reset_mem;

  localparam int unsigned NumQueue = 16;
  localparam int unsigned NumStartDelay = 8;
  localparam int unsigned NumReqDelay = 4;
  localparam int unsigned NumOffsets = 4;
  localparam int unsigned BlkWords = 64;
  localparam int unsigned NumPhases = NumQueue + (NumStartDelay + NumReqDelay) * NumOffsets;
  localparam bit [31:0] BlkWord[3] = '{32'h1A2B_3C4D, 32'h2A3B_4C5D, 32'h3A4B_5C6D};

  typedef enum int unsigned {
    REF_QUEUE,
    REF_START,
    REF_REQ
  } ref_e;

  int unsigned n_req_inside[3];   // resets asserted while the TCM request was presented
  int unsigned n_acc_open[3];     // resets after a certain acceptance, transfer not complete
  int unsigned n_took[3];         // phases whose write took place before the repetition
  int unsigned n_not_taken[3];

  function new();
    super.new("reset_tcm_wr");
    foreach (n_req_inside[i]) begin
      n_req_inside[i] = 0;
      n_acc_open[i] = 0;
      n_took[i] = 0;
      n_not_taken[i] = 0;
    end
  endfunction

  static function string tcm_name(int unsigned r);
    return (r == 0) ? "ITCM" : ((r == 1) ? "X DTCM" : "Y DTCM");
  endfunction

  static function string ref_name(ref_e rf);
    case (rf)
      REF_QUEUE: return "queueing";
      REF_START: return "operation start";
      default: return "request is presented";
    endcase
  endfunction

  static function int unsigned offset_ps(int unsigned k);
    return 300 + 550 * (k % NumOffsets);
  endfunction

  // One phase: word w of block r, a byte (size 0) or halfword (size 1) write; the reset `delay`
  // core cycles after the reference rf, plus off_ps
  task phase(input int unsigned r, input int unsigned w, input ref_e rf,
             input int unsigned delay, input int unsigned off_ps);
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
    bit sure;
    bit seen;
    bit e;
    bit ok;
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
                     ref_name(rf), off_ps);
    dbg.mem_setup(addr, size, 1'b0, e);
    expect_ok(e, {what, ": MEM_ADDR and MEM_CTRL writes"});
    start_xfer(t);
    case (rf)
      REF_START: begin
        wait_start(t, seen);
        check(seen, {what, ": the operation start of od_dbg_exec was not seen"});
        at_delay(t_start, delay, off_ps);
      end
      REF_REQ: begin
        wait_shown(t, show_e'(r), seen);
        check(seen, {what, ": the debug request was not seen at the arbiter"});
        at_delay(t_shown, delay, off_ps);
      end
      default: begin
        repeat (delay) @(posedge vif.clk);
        #(real'(off_ps) * 1ps);
      end
    endcase
    in_req = shown(show_e'(r));
    reset_now(t, 0, done_before, unsure);
    sure = in_req || started_early || (done_before && !unsure);
    if (in_req) n_req_inside[r]++;
    if ((in_req || started_early) && !done_before) n_acc_open[r]++;
    wait_answer(t, what, ok);
    if (!ok) return;
    check_mem_regs(what);
    check_word0(t, done_before, unsure, what);
    // the target word: the write took place (whole) or not; taken when accepted for certain
    dbg.mem_read(addr & ~32'h3, 2, v, e);
    if (v == merged) n_took[r]++;
    else if (v == old_w) n_not_taken[r]++;
    outcome(!e && (v == merged || (v == old_w && !sure)),
            $sformatf("%s: the word reads %08h after the reset (PSLVERR %0b); %s %08h%s", what, v,
                      e, "expected the merge", merged, sure ? $sformatf(
                      " (accepted: request presented %0b, started early %0b, completed %0b)",
                      in_req, started_early, done_before) : $sformatf(" or the old word %08h",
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
    if (NumPhases > BlkWords) begin
      check(1'b0, "more phases than words in a block");
      return;
    end
    setup();
    if (env.st.done) return;
    for (int unsigned r = 0; r < 3; r++) begin
      w = 0;
      for (int unsigned q = 0; q < NumQueue; q++) begin
        phase(r, w, REF_QUEUE, 3 * q, offset_ps(q));
        w++;
        if (env.st.done) return;
      end
      for (int unsigned d = 0; d < NumStartDelay; d++) begin
        for (int unsigned k = 0; k < NumOffsets; k++) begin
          phase(r, w, REF_START, d, offset_ps(k));
          w++;
          if (env.st.done) return;
        end
      end
      for (int unsigned d = 0; d < NumReqDelay; d++) begin
        for (int unsigned k = 0; k < NumOffsets; k++) begin
          phase(r, w, REF_REQ, d, offset_ps(k));
          w++;
          if (env.st.done) return;
        end
      end
    end
    for (int unsigned r = 0; r < 3; r++) begin
      $display("%s", $sformatf({"[%0t] %s: %s: %0d resets inside a presented request, %0d ",
                                "after a certain acceptance before the transfer's end, %0d ",
                                "writes taken, %0d not taken before the repetition"}, $time,
                               name, tcm_name(r), n_req_inside[r], n_acc_open[r], n_took[r],
                               n_not_taken[r]));
      check(n_req_inside[r] != 0, {tcm_name(r), ": no reset met a presented debug request"});
      check(n_acc_open[r] != 0, {tcm_name(r), ": no reset fell after a certain acceptance ",
                                 "before the transfer's end"});
    end
    check(n_bad == 0, $sformatf("%0d wrong outcomes in %0d phases; the first: %s", n_bad,
                                n_phases, first_bad));
    $display("[%0t] %s: %0d phases, %0d transfers performed again after the reset", $time, name,
             n_phases, n_redone);
    if (env.st.done) return;
    end_program();
  endtask

endclass
