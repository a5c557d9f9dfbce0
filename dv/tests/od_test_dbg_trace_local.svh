// od_test_dbg_trace_local (+dbg_seq=trace_local, program trace_apb_local): APB accesses to the
// trace window (debug APB 0x3800 + x) while the program keeps a core-local access to the trace
// registers or the trace RAM window in flight in every cycle (doc/trace.rst, Core-local and APB
// accesses; doc/debug.rst, Accesses and latency). The program runs three stretches (S: a store
// in every cycle to TRSTART and byte 0 of TRSTOP; L: loads of the RAM window; M: TRSTART stores
// and window loads), each three times; from the start of the third run (SYNC 5, 11, 17) to its
// end (SYNC 6, 12, 18) the sequence repeats rounds of reads and writes of every register of the
// window back to back. Checks, from the pages:
//   * every transfer to the window completes within the page's bound: at most 10 debug cycles
//     for the access phase including the completing cycle at 100/400 MHz (od_apb_txn.latency,
//     the measure of doc/debug.rst), core-local traffic in every cycle included; the bound is
//     the page's for the default debug period only, and another period fails the test
//   * values: TRRAMSZ = Cfg.trace_ram_bytes; TRSYNC, TRTSPRE, TRCTRL (EN and TSEN 0), TRWPTR,
//     TRRADDR read back what was written (the fields of the Registers table); TRSTAT 0, TRLOST
//     0 (also after a write), TRTS 0 (the trace and the timestamps are never enabled); a TRRDATA
//     read advances TRRADDR by 4, wrapping at the RAM size, and two reads of one offset agree
//     (nothing writes the RAM); an unlisted offset ends with PSLVERR. TRSTART and TRSTOP read
//     what the APB wrote, except while the program writes them: the core-local store's bytes
//     win (0x12345678 in TRSTART, 0x5A in byte 0 of TRSTOP with the APB word's other bytes);
//     those reads are checked when their transfer completed at least Margin core cycles before
//     the end point's record, and at least one such read per stretch is required
//   * at least MinInside transfers of each stretch complete inside it
// The program's figures (RESULT #0..#2, limits in the test list) give the core's cycle cost.
class od_test_dbg_trace_local extends od_test_dbg_seq;

  localparam bit [15:0] TrBase = 16'h3800;
  localparam bit [15:0] RCtrl = TrBase + 16'h00;
  localparam bit [15:0] RStat = TrBase + 16'h04;
  localparam bit [15:0] RLost = TrBase + 16'h08;
  localparam bit [15:0] RSync = TrBase + 16'h0C;
  localparam bit [15:0] RTsPre = TrBase + 16'h10;
  localparam bit [15:0] RTs = TrBase + 16'h14;
  localparam bit [15:0] RStart = TrBase + 16'h18;
  localparam bit [15:0] RStop = TrBase + 16'h1C;
  localparam bit [15:0] RWptr = TrBase + 16'h20;
  localparam bit [15:0] RRamSz = TrBase + 16'h24;
  localparam bit [15:0] RRaddr = TrBase + 16'h28;
  localparam bit [15:0] RRdata = TrBase + 16'h2C;
  localparam bit [15:0] RUnlisted = TrBase + 16'h30;
  localparam bit [31:0] CtrlReset = 32'h0000_3000;
  // TRCTRL fields written here: SINK, RAMMODE, STALL, FILT (00 .. 10), PRIVM, PRIVU; never EN,
  // TSEN (the timestamp counter would run) or FLUSH
  localparam bit [31:0] CtrlRwMask = 32'h0000_320E;
  localparam bit [31:0] VStart = 32'h1234_5678;
  localparam bit [7:0] VStopB0 = 8'h5A;
  localparam int unsigned BoundDbg = 10;
  localparam longint unsigned DbgPeriodPs = 10000;
  localparam longint unsigned Margin = 64;
  localparam int unsigned MinInside = 50;
  localparam int unsigned NumStretch = 3;

  typedef struct {
    od_env_pkg::od_apb_txn t;
    bit [31:0]             exp;
    string                 what;
  } pend_t;

  pend_t           pend[$];
  od_env_pkg::od_apb_txn txns[$];   // the transfers of the stretch being driven
  int unsigned     n_xfer[NumStretch];
  int unsigned     n_inside[NumStretch];
  int unsigned     n_core_chk[NumStretch];
  int unsigned     max_lat[NumStretch];
  int unsigned     n_rounds[NumStretch];
  int unsigned     n_wait[BoundDbg + 2];
  int unsigned     n_late;
  int unsigned     st_idx;          // stretch being driven
  bit              core_start;      // the program writes TRSTART in this stretch
  bit              core_stop;       // the program writes byte 0 of TRSTOP in this stretch
  longint unsigned c_begin;
  bit [31:0]       ram_bytes;

  function new();
    super.new("trace_local");
    n_late = 0;
    foreach (n_xfer[i]) begin
      n_xfer[i] = 0;
      n_inside[i] = 0;
      n_core_chk[i] = 0;
      max_lat[i] = 0;
      n_rounds[i] = 0;
    end
    foreach (n_wait[i]) n_wait[i] = 0;
  endfunction

  // One transfer; its access phase held to the page's bound
  task xfer(input bit [15:0] a, input bit w, input bit [31:0] d, output od_env_pkg::od_apb_txn t);
    int unsigned l;
    t = new();
    t.addr = a;
    t.write = w;
    t.wdata = d;
    env.apb.xfer(t);
    l = int'(t.latency());
    n_xfer[st_idx]++;
    txns.push_back(t);
    if (l > max_lat[st_idx]) max_lat[st_idx] = l;
    n_wait[(l > BoundDbg) ? BoundDbg + 1 : l]++;
    if (l > BoundDbg) n_late++;
    check(l <= BoundDbg, $sformatf({"%s: access phase %0d debug cycles, the page's bound is %0d ",
                                    "(stretch %0d)"}, t.sprint(), l, BoundDbg, st_idx));
  endtask

  task wr(input bit [15:0] a, input bit [31:0] d, input string what);
    od_env_pkg::od_apb_txn t;
    xfer(a, 1'b1, d, t);
    check(!t.slverr, $sformatf("%s: PSLVERR on a write of a listed register", what));
  endtask

  task rd_expect(input bit [15:0] a, input bit [31:0] exp, input string what);
    od_env_pkg::od_apb_txn t;
    xfer(a, 1'b0, 32'h0, t);
    check(!t.slverr && t.rdata == exp,
          $sformatf("%s: reads %08h (PSLVERR %0b), the page gives %08h", what, t.rdata,
                    t.slverr, exp));
  endtask

  // A read whose value depends on the program's stores: checked when the stretch has ended
  task rd_core(input bit [15:0] a, input bit [31:0] exp, input string what);
    pend_t p;
    od_env_pkg::od_apb_txn t;
    xfer(a, 1'b0, 32'h0, t);
    p.t = t;
    check(!t.slverr, $sformatf("%s: PSLVERR on a read of a listed register", what));
    p.exp = exp;
    p.what = what;
    pend.push_back(p);
  endtask

  task round();
    od_env_pkg::od_apb_txn t;
    bit [31:0] r;
    bit [31:0] d0;
    bit [31:0] a;
    bit [31:0] p;
    string s;
    s = $sformatf("stretch %0d round %0d", st_idx, n_rounds[st_idx]);
    rd_expect(RRamSz, ram_bytes, {s, ": TRRAMSZ"});
    r = $urandom();
    wr(RSync, r, {s, ": TRSYNC"});
    rd_expect(RSync, r & 32'h0000_FFFF, {s, ": TRSYNC after a write"});
    r = $urandom();
    wr(RTsPre, r, {s, ": TRTSPRE"});
    rd_expect(RTsPre, r & 32'h0000_FFFF, {s, ": TRTSPRE after a write"});
    // TRSTART: the word of a core-local SW wins; TRSTOP: the byte of a core-local SB
    r = $urandom();
    wr(RStart, r, {s, ": TRSTART"});
    if (core_start) rd_core(RStart, VStart & 32'hFFFF_FFFE, {s, ": TRSTART under SW"});
    else rd_expect(RStart, r & 32'hFFFF_FFFE, {s, ": TRSTART after a write"});
    r = $urandom();
    wr(RStop, r, {s, ": TRSTOP"});
    if (core_stop) begin
      rd_core(RStop, {r[31:8], VStopB0 & 8'hFE}, {s, ": TRSTOP under SB of byte 0"});
    end else begin
      rd_expect(RStop, r & 32'hFFFF_FFFE, {s, ": TRSTOP after a write"});
    end
    // TRRADDR and TRRDATA (one round in four at the last word: the wrap)
    a = ((n_rounds[st_idx] % 4) == 3) ? ram_bytes - 32'd4 :
        ($urandom() % ram_bytes) & 32'hFFFF_FFFC;
    wr(RRaddr, a, {s, ": TRRADDR"});
    rd_expect(RRaddr, a, {s, ": TRRADDR after a write"});
    xfer(RRdata, 1'b0, 32'h0, t);
    check(!t.slverr, $sformatf("%s: TRRDATA at %08h: PSLVERR", s, a));
    d0 = t.rdata;
    rd_expect(RRaddr, (a + 32'd4) % ram_bytes, {s, ": TRRADDR after a TRRDATA read"});
    wr(RRaddr, a, {s, ": TRRADDR again"});
    rd_expect(RRdata, d0, $sformatf("%s: TRRDATA at %08h again (the RAM is not written)", s, a));
    // TRWPTR: a multiple of 8 below the RAM size; the write clears WRAP and FULL
    p = ($urandom() % ram_bytes) & 32'hFFFF_FFF8;
    wr(RWptr, p, {s, ": TRWPTR"});
    rd_expect(RWptr, p, {s, ": TRWPTR after a write"});
    rd_expect(RStat, 32'h0, {s, ": TRSTAT (trace never enabled)"});
    rd_expect(RLost, 32'h0, {s, ": TRLOST"});
    wr(RLost, $urandom(), {s, ": TRLOST (a write clears)"});
    rd_expect(RLost, 32'h0, {s, ": TRLOST after a write"});
    rd_expect(RTs, 32'h0, {s, ": TRTS (TSEN never set)"});
    // TRCTRL with EN 0 (FILT 11 reserved: not written)
    r = $urandom() & CtrlRwMask;
    if (r[9:8] == 2'b11) r[9] = 1'b0;
    wr(RCtrl, r, {s, ": TRCTRL"});
    rd_expect(RCtrl, r, {s, ": TRCTRL after a write"});
    wr(RCtrl, CtrlReset, {s, ": TRCTRL reset value"});
    // an unlisted offset
    xfer(RUnlisted, 1'b0, 32'h0, t);
    check(t.slverr, $sformatf("%s: unlisted offset 0x30 completed without PSLVERR", s));
    xfer(RUnlisted, 1'b1, $urandom(), t);
    check(t.slverr, $sformatf("%s: write of unlisted offset 0x30 without PSLVERR", s));
    n_rounds[st_idx]++;
  endtask

  // Waits for the SYNC of `point` (earlier points are the program's own; a later one fails)
  task wait_sync(input int unsigned point, output longint unsigned cyc);
    bit [7:0] code;
    int unsigned p;
    forever begin
      mb.next_cmd(code, p, cyc);
      check(code == od_env_pkg::od_dbg_mbox::CMD_SYNC,
            $sformatf("point %0d reached with command %02h, SYNC expected", p, code));
      if (p == point) return;
      check(p < point, $sformatf("the program reached point %0d, the sequence waits for %0d", p,
                                 point));
      if (p > point) return;
    end
  endtask

  task stretch(input int unsigned k, input int unsigned p_begin);
    longint unsigned c_end;
    int unsigned n_pend;
    st_idx = k;
    core_start = (k != 1);
    core_stop = (k == 0);
    pend.delete();
    txns.delete();
    wait_sync(p_begin, c_begin);
    if (env.st.done) return;
    // rounds until the program has reached the end point (its SYNC in the mailbox)
    while (mb.cmds.size() == 0 && !env.st.done) round();
    wait_sync(p_begin + 1, c_end);
    n_pend = 0;
    foreach (pend[i]) begin
      if (pend[i].t.core_cycle_end + Margin < c_end) begin
        n_pend++;
        check(pend[i].t.rdata == pend[i].exp,
              $sformatf("%s: reads %08h, the page gives %08h (core-local store bytes win)",
                        pend[i].what, pend[i].t.rdata, pend[i].exp));
      end
    end
    n_core_chk[k] = n_pend;
    if (core_start || core_stop) begin
      check(n_pend != 0, $sformatf("stretch %0d: no read of a register the program writes %s", k,
                                   "completed inside the stretch"));
    end
    foreach (txns[i]) if (txns[i].core_cycle_end < c_end) n_inside[k]++;
    check(n_inside[k] >= MinInside,
          $sformatf("stretch %0d: %0d transfers inside the stretch, at least %0d required", k,
                    n_inside[k], MinInside));
    $display("[%0t] trace_local: stretch %0d, core cycles %0d .. %0d: %0d rounds, %0d %s %0d %s",
             $time, k, c_begin, c_end, n_rounds[k], n_xfer[k], "transfers,", n_inside[k],
             "completed inside");
    $display("[%0t] trace_local: stretch %0d: longest access phase %0d debug cycles, %0d %s",
             $time, k, max_lat[k], n_pend, "core-dependent reads checked");
  endtask

  virtual task body();
    longint unsigned per;
    string h;
    per = DbgPeriodPs;
    void'($value$plusargs("dbg_period_ps=%d", per));
    check(per == DbgPeriodPs, $sformatf({"debug period %0d ps: the page gives the trace window's ",
                                         "bound at 100/400 MHz only (10000 ps)"}, per));
    if (per != DbgPeriodPs) return;
    ram_bytes = cfg.dut_cfg.trace_ram_bytes;
    stretch(0, 5);
    if (env.st.done) return;
    stretch(1, 11);
    if (env.st.done) return;
    stretch(2, 17);
    h = "";
    foreach (n_wait[i]) h = {h, $sformatf(" %0d:%0d", i, n_wait[i])};
    $display("TRACE_LOCAL %s %s: %0d transfers over the bound of %0d debug cycles; access %s%s",
             cfg.test_name, cfg.cfg_name, n_late, BoundDbg, "phases (debug cycles:count)", h);
  endtask

endclass
