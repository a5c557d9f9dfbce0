// od_test_dbg_reset_axi_rd (+dbg_seq=reset_axi_rd, program dbg_reset_access): a debug reset
// alone (dbg_rst_ni, three debug cycles, the core running) swept over debug memory reads of the
// AXI space (doc/debug.rst, Resets, "Debug reset, core running"; Memory access: every address
// outside the TCMs and the core-local region goes through the BIU debug port). The AXI slave
// agent answers every read RLatency core cycles after its AR handshake (AR always ready), so the
// reset meets the read before its AR, while the BIU waits for R, as R returns and while the
// response crosses back. Each phase reads its own word of the agent's memory (AxiBase + 4p
// holding AxiWord(p)) with a word MEM_DATA read and asserts the debug reset:
//   * AR reference: d = 0 .. 47 core cycles after the read's AR handshake on the master port,
//     0.7 or 1.9 ns after a rising core clock edge (alternately)
//   * queue reference: 4q core cycles after the read is queued, q = 0 .. 15, 0.3 + 0.55 k ns
//     after a rising edge (k = q mod 4)
//   * request reference: d = 0 .. 3 core cycles after the rising core clock edge that first
//     sees the BIU debug request valid at the BIU (the probe of od_tb_if), each at
//     0.3 + 0.55 k ns after a rising edge, k = 0 .. 3 (the request is held until its grant,
//     which can come in the cycle it is presented)
// What the page gives, checked after each reset (od_test_dbg_reset_mem): the transfer completes
// without PSLVERR with the word when it had completed before the reset, else with the word at
// address 0 (performed again as a word read at MEM_ADDR 0); the word at address 0 is unchanged.
// Then a read of a second word (AxiBase + 0x400 + 4p, CompWord(p)) must return that word (not a
// response of the abandoned read), and the read is repeated and must return AxiWord(p). The
// sweep must put the reset between the AR handshake and the completion of the transfer, and
// inside a presented BIU debug request, at least once each.
class od_test_dbg_reset_axi_rd extends od_test_dbg_reset_mem;

  localparam bit [31:0] AxiBase = 32'h8000_1000;
  localparam bit [31:0] CompOffset = 32'h400;
  localparam int unsigned RLatency = 24;
  localparam int unsigned NumArDelay = 48;
  localparam int unsigned NumQueue = 16;
  localparam int unsigned NumReqDelay = 4;
  localparam int unsigned NumOffsets = 4;
  localparam int unsigned NumPhases = NumArDelay + NumQueue + NumReqDelay * NumOffsets;
  localparam int unsigned BiuValid = $bits(od_dbg_pkg::od_dbg_biu_req_t) - 1;

  typedef enum int unsigned {
    REF_AR,
    REF_QUEUE,
    REF_REQ
  } ref_e;

  int unsigned n_after_ar;        // resets between the AR handshake and the transfer's end
  int unsigned n_req_inside;      // resets asserted while the BIU debug request was presented

  function new();
    super.new("reset_axi_rd");
    n_after_ar = 0;
    n_req_inside = 0;
  endfunction

  static function bit [31:0] axi_word(int unsigned p);
    return {8'hA5, 8'(p), 8'h3C, 8'(8'h80 ^ 8'(p))};
  endfunction

  static function bit [31:0] comp_word(int unsigned p);
    return {8'hB6, 8'(p), 8'h4D, 8'(8'h40 ^ 8'(p))};
  endfunction

  virtual function void configure();
    for (int unsigned p = 0; p < NumPhases; p++) begin
      for (int unsigned b = 0; b < 4; b++) begin
        env.axi_slv.mem.wr(AxiBase + 4 * p + b, axi_word(p)[8*b+:8]);
        env.axi_slv.mem.wr(AxiBase + CompOffset + 4 * p + b, comp_word(p)[8*b+:8]);
      end
    end
    env.axi_slv.drv.ar_ready_pct = 100;
    env.axi_slv.drv.r_lat_min = RLatency;
    env.axi_slv.drv.r_lat_max = RLatency;
  endfunction

  task read_checked(input bit [31:0] addr, input bit [31:0] want, input string what);
    bit [31:0] v;
    bit e;
    dbg.mem_read(addr, 2, v, e);
    outcome(!e && v == want, $sformatf("%s: %08h reads %08h (PSLVERR %0b), expected %08h", what,
                                       addr, v, e, want));
  endtask

  static function string ref_name(ref_e r);
    case (r)
      REF_AR: return "AR handshake";
      REF_QUEUE: return "queueing of the read";
      default: return "BIU request is presented";
    endcase
  endfunction

  task phase(input int unsigned p, input ref_e rf, input int unsigned delay,
             input int unsigned off_ps);
    od_env_pkg::od_apb_txn t;
    bit [31:0] addr;
    bit [31:0] want;
    bit seen_ar;
    bit done_before;
    bit unsure;
    bit in_req;
    bit e;
    bit ok;
    int unsigned n;
    string what;
    addr = AxiBase + 4 * p;
    what = $sformatf("AXI read of %08h, reset %0d core cycles after the %s + %0d ps", addr, delay,
                     ref_name(rf), off_ps);
    dbg.mem_setup(addr, 2, 1'b0, e);
    expect_ok(e, {what, ": MEM_ADDR and MEM_CTRL writes"});
    t = new();
    t.addr = api::MEM_DATA;
    t.write = 1'b0;
    seen_ar = 1'b0;
    start_xfer(t);
    if (rf == REF_REQ) begin
      n = 0;
      while (!vif.dbg_biu_req[BiuValid] && !t.done && n < AnswerLimit) begin
        @(posedge vif.clk);
        n++;
      end
      check(vif.dbg_biu_req[BiuValid], {what, ": the BIU debug request was not seen"});
    end
    if (rf == REF_AR) begin
      // the AR handshake is taken at the edge after the strobe that sees valid and ready
      while (!seen_ar && !t.done) begin
        @(posedge vif.smp);
        seen_ar = vif.axim_req.ar_valid && vif.axim_rsp.ar_ready;
        @(posedge vif.clk);
      end
      check(seen_ar, {what, ": the read completed without an AR handshake on the master port"});
    end
    repeat (delay) @(posedge vif.clk);
    #(real'(off_ps) * 1ps);
    in_req = vif.dbg_biu_req[BiuValid];
    reset_now(t, 0, done_before, unsure);
    if (in_req) n_req_inside++;
    if (rf == REF_AR && !done_before) n_after_ar++;
    wait_answer(t, what, ok);
    if (!ok) return;
    want = done_before ? axi_word(p) : word0;
    outcome(t.rdata == want || (unsure && (t.rdata == axi_word(p) || t.rdata == word0)),
            $sformatf("%s: PRDATA %08h, expected %08h (%s)", what, t.rdata, want,
                      done_before ? "the read had completed" :
                      "performed again as a word read at MEM_ADDR 0"));
    check_word0(t, done_before, unsure, what);
    read_checked(AxiBase + CompOffset + 4 * p, comp_word(p), {what, ", then another word"});
    read_checked(addr, axi_word(p), {what, ", the read repeated"});
  endtask

  virtual task body();
    setup();
    if (env.st.done) return;
    for (int unsigned d = 0; d < NumArDelay; d++) begin
      phase(d, REF_AR, d, (d % 2 != 0) ? 1900 : 700);
      if (env.st.done) return;
    end
    for (int unsigned q = 0; q < NumQueue; q++) begin
      phase(NumArDelay + q, REF_QUEUE, 4 * q, 300 + 550 * (q % NumOffsets));
      if (env.st.done) return;
    end
    for (int unsigned d = 0; d < NumReqDelay; d++) begin
      for (int unsigned k = 0; k < NumOffsets; k++) begin
        phase(NumArDelay + NumQueue + NumOffsets * d + k, REF_REQ, d, 300 + 550 * k);
        if (env.st.done) return;
      end
    end
    $display("[%0t] %s: %0d phases, %0d transfers performed again after the reset, %0d %s, %0d %s",
             $time, name, n_phases, n_redone, n_after_ar,
             "resets between the AR handshake and the end", n_req_inside,
             "inside a presented BIU request");
    check(n_after_ar != 0, "no reset fell between the read's AR handshake and its completion");
    check(n_req_inside != 0, "no reset met a presented BIU debug request");
    check(n_bad == 0, $sformatf("%0d wrong outcomes in %0d phases; the first: %s", n_bad,
                                n_phases, first_bad));
    if (env.st.done) return;
    end_program();
  endtask

endclass
