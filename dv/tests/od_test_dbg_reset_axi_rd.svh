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
//   * request reference: d = 0 .. 3 core cycles after the rising core clock edge after which the
//     BIU debug request shows at the BIU (the probe of od_tb_if), each at 0.3 + 0.55 k ns after
//     a rising edge, k = 0 .. 3 (the request is held until its grant, which can come in the
//     cycle it is presented)
// What the page gives, checked after each reset (od_test_dbg_reset_mem): the transfer completes
// without PSLVERR with the word when it had completed before the reset, else with the word at
// address 0 (performed again as a word read at MEM_ADDR 0; the result of the read is dropped);
// MEM_ADDR and MEM_CTRL read their reset values; the word at address 0 is unchanged. The read
// runs on the master port at most once (an operation is never performed again), and exactly once
// when the access port had accepted it for certain: its BIU request was presented or its AR
// handshake had taken place at the reset, od_dbg_exec had started it three or more core cycles
// before, or the transfer had completed. Then a read of a second word (AxiBase + 0x400 + 4p,
// CompWord(p)) must return that word (not a response of the abandoned read), and the read is
// repeated and must return AxiWord(p). The sweep must put the reset between the AR handshake
// and the completion of the transfer, and inside a presented BIU debug request, at least once
// each.
class od_test_dbg_reset_axi_rd extends od_test_dbg_reset_mem;

  localparam bit [31:0] AxiBase = 32'h8000_1000;
  localparam bit [31:0] CompOffset = 32'h400;
  localparam int unsigned RLatency = 24;
  localparam int unsigned NumArDelay = 48;
  localparam int unsigned NumQueue = 16;
  localparam int unsigned NumReqDelay = 4;
  localparam int unsigned NumOffsets = 4;
  localparam int unsigned NumPhases = NumArDelay + NumQueue + NumReqDelay * NumOffsets;

  typedef enum int unsigned {
    REF_AR,
    REF_QUEUE,
    REF_REQ
  } ref_e;

  int unsigned n_after_ar;        // resets between the AR handshake and the transfer's end
  int unsigned n_req_inside;      // resets asserted while the BIU debug request was presented
  bit [31:0]   ar_line;           // 64-bit line of the read of the current phase
  int unsigned n_ar_line;         // AR handshakes on the master port for that line

  function new();
    super.new("reset_axi_rd");
    n_after_ar = 0;
    n_req_inside = 0;
    ar_line = '0;
    n_ar_line = 0;
  endfunction

  // AR handshakes of the current phase's line, taken at the edge after the strobe that sees
  // valid and ready (the program makes no AXI access: every other AR is a debug read too)
  task count_ar();
    fork
      forever begin
        @(posedge vif.smp);
        if (vif.axim_req.ar_valid && vif.axim_rsp.ar_ready &&
            (vif.axim_req.ar.addr & ~32'h7) == ar_line) begin
          n_ar_line++;
        end
      end
    join_none
  endtask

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
    bit sure;
    bit seen;
    bit e;
    bit ok;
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
    ar_line = addr & ~32'h7;
    n_ar_line = 0;
    start_xfer(t);
    if (rf == REF_REQ) begin
      wait_shown(t, SHOW_BIU, seen);
      check(seen, {what, ": the BIU debug request was not seen"});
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
    if (rf == REF_REQ) begin
      at_delay(t_shown, delay, off_ps);
    end else begin
      repeat (delay) @(posedge vif.clk);
      #(real'(off_ps) * 1ps);
    end
    in_req = shown(SHOW_BIU);
    reset_now(t, 0, done_before, unsure);
    sure = in_req || seen_ar || n_ar_line != 0 || started_early || (done_before && !unsure);
    if (in_req) n_req_inside++;
    if (rf == REF_AR && !done_before) n_after_ar++;
    wait_answer(t, what, ok);
    if (!ok) return;
    outcome(n_ar_line == 1 || (n_ar_line == 0 && !sure),
            $sformatf("%s: %0d AR handshakes for the read's line, expected %s", what, n_ar_line,
                      sure ? "1 (the access port had accepted it)" : "0 or 1"));
    check_mem_regs(what);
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
    count_ar();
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
