// od_test_dbg_reset_mix (+dbg_seq=reset_mix, program dbg_reset_mix): resets of every kind and
// phase (od_test_dbg_reset_mix_base) under continuous debug traffic (doc/debug.rst, Resets,
// Register map, Accesses and latency). The traffic, in random groups:
//   * STATUS read: no PSLVERR; HALTED and HALT_REQ 0 (the traffic leaves the core running);
//     IN_RESET 1 when the core reset pin was low for the whole status path (4 Td + 5 Tc before
//     the completion), 0 when it was high for that and the release path (CoreSettle, 8 Tc,
//     more); CORE_RESET 1 after a core reset that no CLR_RESET followed, 0 after a CLR_RESET
//     that no core reset followed (with the same margins); none of these checks near a debug
//     reset (until 3 debug cycles after it, when the status synchronizer has refilled)
//   * CTRL read (0: never written): no PSLVERR, a core reset included (it keeps working)
//   * BP_ADDR[0] write (enable 0) and read back: the value written, or 0 after a debug reset
//   * MEM_DATA word reads and byte, halfword and word writes (MEM_ADDR, MEM_CTRL, MEM_DATA) of a
//     word of the program's X DTCM block, Y DTCM block or AXI-space block (only the debug port
//     writes them); GPR reads of a running core (ERR_NOT_HALTED)
//   * HALT, wait for HALTED, x0 and two of s0 .. s3 read (the values the program set before
//     SYNC 1, when the halt came after it), RESUME; CMD CLR_RESET
// Outcomes (doc/debug.rst, Resets; Register map: a refused access reads 0): without a reset the
// page's outcome; a core reset near the transfer (until CoreSettle core cycles after its
// release) also allows PSLVERR with ERR_RESET for accesses that need the core; a transfer across
// a debug reset is a new access after it, when MEM_ADDR and MEM_CTRL hold their reset values (0
// and word): a memory access whose MEM_ADDR write had completed before the reset goes to the
// word at address 0 (a read returns it, a write writes it), and an operation the access port
// had accepted runs to its end (a write to the target word is done or not). A read returns one
// of the values its word can hold; a write leaves its word with the old value or the written
// bytes merged in, never part of them (TCM words return to the image at a core reset: the bench
// reloads the TCMs then). After each episode the words left uncertain and the word at address 0
// are read in quiet time (each must hold one of its values; address 0 is then restored to the
// image), the debug port works (halt, CAUSE, DPC, x0, s3, resume at DPC) and ERR is 0.
class od_test_dbg_reset_mix extends od_test_dbg_reset_mix_base;

  localparam bit [31:0] AxiBlk = 32'h8000_2000;
  localparam int unsigned BlkWords = 64;
  localparam int unsigned MaxCands = 8;
  localparam bit [31:0] S3Value = 32'h5EC0_C0DE;
  localparam realtime AmbPs = 300ps;   // a debug reset this close to a completion: either way

  bit [31:0]   blk[3];
  bit [31:0]   cv[3][BlkWords][MaxCands];   // values word i of block r can hold
  int unsigned cn[3][BlkWords];
  bit          touched[3][BlkWords];
  bit [31:0]   w0v[MaxCands];               // values the word at address 0 can hold
  int unsigned w0n;
  bit [31:0]   img0;
  bit [31:0]   bpv[MaxCands];               // values BP_ADDR[0] can hold
  int unsigned bpn;
  realtime     clr_t0;                      // last CLR_RESET without PSLVERR: setup, completion
  realtime     clr_t1;
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned n_redirect;                  // memory accesses sent to address 0 by a debug reset
  int unsigned n_halts_traffic;

  function new();
    super.new("reset_mix");
    n_rd = 0;
    n_wr = 0;
    n_redirect = 0;
    n_halts_traffic = 0;
    clr_t0 = 0;
    clr_t1 = 0;
  endfunction

  static function bit [31:0] axi_word(int unsigned i);
    return {8'hA7, 8'(i), 8'h5C, 8'(8'hC0 ^ 8'(i))};
  endfunction

  virtual function void configure();
    super.configure();
    for (int unsigned i = 0; i < BlkWords; i++) begin
      for (int unsigned b = 0; b < 4; b++) begin
        env.axi_slv.mem.wr(AxiBlk + 32'(4 * i + b), axi_word(i)[8*b+:8]);
      end
    end
  endfunction

  function bit [31:0] img_word(int unsigned r, int unsigned i);
    case (r)
      0: return env.img.xdtcm[(blk[0] - cfg.dut_cfg.xdtcm_base) / 4 + i];
      1: return env.img.ydtcm[(blk[1] - cfg.dut_cfg.ydtcm_base) / 4 + i];
      default: return axi_word(i);
    endcase
  endfunction

  // candidate sets
  function void set1(int unsigned r, int unsigned i, bit [31:0] v);
    cv[r][i][0] = v;
    cn[r][i] = 1;
  endfunction

  function bit has(int unsigned r, int unsigned i, bit [31:0] v);
    for (int unsigned k = 0; k < cn[r][i]; k++) if (cv[r][i][k] == v) return 1'b1;
    return 1'b0;
  endfunction

  function void add(int unsigned r, int unsigned i, bit [31:0] v);
    if (has(r, i, v)) return;
    if (cn[r][i] == MaxCands) begin
      outcome(1'b0, $sformatf("test bench: more than %0d values for block %0d word %0d",
                              MaxCands, r, i));
      return;
    end
    cv[r][i][cn[r][i]] = v;
    cn[r][i]++;
  endfunction

  function bit w0_has(bit [31:0] v);
    for (int unsigned k = 0; k < w0n; k++) if (w0v[k] == v) return 1'b1;
    return 1'b0;
  endfunction

  function void w0_add(bit [31:0] v);
    if (w0_has(v) || w0n == MaxCands) return;
    w0v[w0n] = v;
    w0n++;
  endfunction

  function bit bp_has(bit [31:0] v);
    for (int unsigned k = 0; k < bpn; k++) if (bpv[k] == v) return 1'b1;
    return 1'b0;
  endfunction

  function string set_str(bit [31:0] v[MaxCands], int unsigned n);
    string s;
    s = "";
    for (int unsigned k = 0; k < n; k++) s = {s, (k == 0) ? "" : " or ", $sformatf("%08h", v[k])};
    return s;
  endfunction

  // the bench reloads the TCMs at a core reset: the TCM words hold the image again
  virtual function void core_reverted();
    for (int unsigned r = 0; r < 2; r++) begin
      for (int unsigned i = 0; i < BlkWords; i++) set1(r, i, img_word(r, i));
    end
    w0v[0] = img0;
    w0n = 1;
  endfunction

  // the debug reset clears BP_ADDR
  virtual function void dbg_reverted();
    bpv[0] = 32'h0;
    bpn = 1;
  endfunction

  static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, int unsigned size,
                                   int unsigned lane);
    bit [31:0] mask;
    mask = ((size == 0) ? 32'h0000_00FF : ((size == 1) ? 32'h0000_FFFF : 32'hFFFF_FFFF)) <<
        (8 * lane);
    return (old & ~mask) | ((data << (8 * lane)) & mask);
  endfunction

  virtual task setup_seq();
    // an output of the call that this test does not need (DPC is checked there)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit e;
    halt_and_wait(dpc);
    for (int unsigned r = 0; r < 2; r++) begin
      dbg.read_gpr(8 + r, blk[r], e);
      expect_ok(e, $sformatf("s%0d read (block address)", r));
    end
    blk[2] = AxiBlk;
    img0 = env.img.itcm[0];
    for (int unsigned r = 0; r < 3; r++) begin
      for (int unsigned i = 0; i < BlkWords; i++) begin
        set1(r, i, img_word(r, i));
        touched[r][i] = 1'b0;
      end
    end
    w0v[0] = img0;
    w0n = 1;
    bpv[0] = 32'h0;
    bpn = 1;
    dbg.clr_reset();
    expect_ok(dbg.last_err, "CLR_RESET after power-on");
    clr_t1 = $realtime;
    clr_t0 = clr_t1 - 20ns;
    resume_checked();
  endtask

  // ---------------------------------------------------------------------------------------------
  // groups
  // ---------------------------------------------------------------------------------------------
  task g_status();
    od_env_pkg::od_apb_txn t;
    realtime t1;
    realtime w1;
    realtime w2;
    bit quiet_dbg;
    xfer(api::STATUS, 1'b0, 32'h0, XK_LOCAL, 1'b0, "STATUS", t);
    t1 = x_t1;
    outcome(!t.slverr, $sformatf("STATUS: %s: PSLVERR", t.sprint()));
    if (t.slverr) return;
    w1 = 4.0 * td() + 5.0 * tc();
    w2 = real'(CoreSettle) * tc();
    quiet_dbg = !dbg_near(t1 - w1 - w2 - real'(DbgSettle) * td(), t1);
    if (!quiet_dbg) return;
    outcome(t.rdata[1:0] == 2'b00, $sformatf("STATUS %08h: HALTED or HALT_REQ of a running core",
                                             t.rdata));
    if (core_low_all(t1 - w1, t1)) begin
      outcome(t.rdata[api::ST_IN_RESET], $sformatf("STATUS %08h without IN_RESET in a core reset",
                                                   t.rdata));
    end
    if (!core_low_in(t1 - w1 - w2, t1)) begin
      outcome(!t.rdata[api::ST_IN_RESET], $sformatf("STATUS %08h with IN_RESET, the core runs",
                                                    t.rdata));
    end
    // CORE_RESET: set by a core reset that came after the last CLR_RESET, cleared by one
    begin
      realtime c;
      c = 0;
      for (int i = core_lo.size() - 1; i >= 0; i--) begin
        if (core_lo[i] <= t1 - w1) begin
          c = (core_hi[i] == 0 || core_hi[i] > t1 - w1) ? t1 - w1 : core_hi[i];
          break;
        end
      end
      if (c != 0 && c > clr_t1 && !dbg_low_in(c - w1, t1)) begin
        outcome(t.rdata[api::ST_CORE_RESET],
                $sformatf("STATUS %08h without CORE_RESET; the core was in reset at %0t, %s",
                          t.rdata, c, "the last CLR_RESET completed before"));
      end
      if (clr_t1 != 0 && clr_t1 <= t1 - w1 && !core_low_in(clr_t0 - w2, t1)) begin
        outcome(!t.rdata[api::ST_CORE_RESET],
                $sformatf("STATUS %08h with CORE_RESET after the CLR_RESET of %0t; %s", t.rdata,
                          clr_t1, "no core reset since"));
      end
    end
  endtask

  task g_ctrl();
    od_env_pkg::od_apb_txn t;
    xfer(api::CTRL, 1'b0, 32'h0, XK_DBGREG, 1'b0, "CTRL", t);
    outcome(!t.slverr && t.rdata == 32'h0, $sformatf("CTRL: %s; 0 without PSLVERR expected",
                                                     t.sprint()));
  endtask

  task g_bp();
    od_env_pkg::od_apb_txn t;
    realtime t0;
    realtime t1;
    bit [31:0] v;
    bit [31:0] pv[MaxCands];
    int unsigned pn;
    v = $urandom & 32'hFFFF_FFFE;
    xfer(api::BP_BASE, 1'b1, v, XK_DBGREG, 1'b0, "BP_ADDR[0] write", t);
    t0 = x_t0;
    t1 = x_t1;
    outcome(!t.slverr, $sformatf("BP_ADDR[0] write: %s: PSLVERR", t.sprint()));
    // performed once or again after a debug reset: the value; a debug reset after it clears it
    bpv[0] = v;
    bpn = 1;
    pv = bpv;
    pn = bpn;
    xfer(api::BP_BASE, 1'b0, 32'h0, XK_DBGREG, 1'b0, "BP_ADDR[0] read", t);
    t0 = x_t0;
    t1 = x_t1;
    outcome(!t.slverr && (bp_has(t.rdata) || (pn == 1 && pv[0] == t.rdata)),
            $sformatf("BP_ADDR[0] read: %s; written %08h (%s)", t.sprint(), v,
                      "0 only after a debug reset"));
    if (!dbg_near(t0, t1)) begin
      bpv[0] = t.rdata;
      bpn = 1;
    end
  endtask

  task g_clr();
    od_env_pkg::od_apb_txn t;
    realtime t0;
    realtime t1;
    xfer(api::CMD, 1'b1, api::CMD_CLR_RESET, XK_CMD, 1'b0, "CMD CLR_RESET", t);
    t0 = x_t0;
    t1 = x_t1;
    if (!t.slverr) begin
      clr_t0 = t0;
      clr_t1 = t1;
    end else begin
      outcome(core_near(t0, t1), $sformatf("CMD CLR_RESET: %s: PSLVERR without a core reset",
                                           t.sprint()));
      check_err(t1, 8'h10, "CMD CLR_RESET");
    end
  endtask

  // GPR read of a running core: ERR_NOT_HALTED (ERR_RESET near a core reset)
  task g_gpr_run();
    od_env_pkg::od_apb_txn t;
    realtime t0;
    realtime t1;
    xfer(api::GPR_BASE + 16'(4 * $urandom_range(31)), 1'b0, 32'h0, XK_REG, 1'b0,
         "GPR read of a running core", t);
    t0 = x_t0;
    t1 = x_t1;
    outcome(t.slverr, $sformatf("GPR read of a running core: %s: no PSLVERR", t.sprint()));
    if (t.slverr) check_err(t1, core_near(t0, t1) ? 8'h12 : 8'h02, "GPR read of a running core");
  endtask

  task g_halt();
    od_env_pkg::od_apb_txn t;
    realtime t0;
    realtime t1;
    realtime h0;
    realtime hs;
    bit synced;
    bit ok;
    h0 = $realtime;
    xfer(api::CMD, 1'b1, api::CMD_HALT, XK_CMD, 1'b0, "CMD HALT", t);
    t0 = x_t0;
    t1 = x_t1;
    if (t.slverr) begin
      outcome(core_near(t0, t1), $sformatf("CMD HALT: %s: PSLVERR without a core reset",
                                           t.sprint()));
      check_err(t1, 8'h10, "CMD HALT");
    end
    dbg.wait_halted(halt_limit, ok);
    if (!ok) begin
      outcome(core_near(h0, $realtime) || dbg_near(h0, $realtime),
              $sformatf("no halt within %0d debug cycles of CMD HALT, and no reset", halt_limit));
    end else begin
      // the halt may be of a run that a core reset started after the HALT: the registers hold
      // the program's values when SYNC 1 of the current run retired before the halt (nothing
      // retires while halted; the mailbox starts again at each core reset)
      hs = $realtime;
      synced = mb.cmds.size() != 0;
      n_halts_traffic++;
      for (int unsigned j = 0; j < 3; j++) begin
        int unsigned n;
        bit [31:0] want;
        string what;
        // x0, then two of s0 (x8), s1 (x9), s2 (x18), s3 (x19)
        case ((j == 0) ? 4 : $urandom_range(3))
          0: n = 8;
          1: n = 9;
          2: n = 18;
          3: n = 19;
          default: n = 0;
        endcase
        case (n)
          8: want = blk[0];
          9: want = blk[1];
          18: want = AxiBlk;
          19: want = S3Value;
          default: want = 32'h0;
        endcase
        what = $sformatf("x%0d read of the halted core", n);
        xfer(api::GPR_BASE + 16'(4 * n), 1'b0, 32'h0, XK_REG, 1'b0, what, t);
        t0 = x_t0;
        t1 = x_t1;
        if (!t.slverr) begin
          outcome(t.rdata == want || (n != 0 && (!synced || core_low_in(hs, t1))),
                  $sformatf("%s: %s; the program set %08h before SYNC 1", what, t.sprint(), want));
        end else begin
          // a reset since the halt: the core runs again (NOT_HALTED), or is in reset
          bit [7:0] codes;
          codes = 8'h00;
          if (core_near(t0, t1)) codes |= 8'h10;
          if (core_low_in(h0, t1) || dbg_low_in(h0, t1)) codes |= 8'h02;
          outcome(codes != 0, $sformatf("%s: %s: PSLVERR without a reset", what, t.sprint()));
          check_err(t1, codes, what);
        end
      end
    end
    xfer(api::CMD, 1'b1, api::CMD_RESUME, XK_CMD, 1'b0, "CMD RESUME", t);
    t0 = x_t0;
    t1 = x_t1;
    if (t.slverr) begin
      outcome(core_near(t0, t1), $sformatf("CMD RESUME: %s: PSLVERR without a core reset",
                                           t.sprint()));
      check_err(t1, 8'h10, "CMD RESUME");
    end
  endtask

  // One memory access of block r, word i: MEM_ADDR, MEM_CTRL, MEM_DATA (see the header)
  task g_mem(input int unsigned r, input int unsigned i, input bit wr, input int unsigned size,
             input int unsigned lane, input bit [31:0] data, input bit quiet);
    od_env_pkg::od_apb_txn t;
    realtime a0;
    realtime a1;
    realtime d0;
    realtime d1;
    realtime da;
    bit [31:0] addr;
    bit [31:0] s0[MaxCands];
    int unsigned n0;
    bit [31:0] z0[MaxCands];
    int unsigned zn0;
    bit early;
    bit amb;
    bit data_win;
    bit core_d;
    bit good;
    string what;
    addr = blk[r] + 32'(4 * i + lane);
    what = $sformatf("MEM_DATA %s of %0d bytes at %08h%s", wr ? "write" : "read", 1 << size,
                     addr, wr ? $sformatf(" (%08h)", data) : "");
    s0 = cv[r][i];
    n0 = cn[r][i];
    z0 = w0v;
    zn0 = w0n;
    xfer(api::MEM_ADDR, 1'b1, addr, XK_LOCAL, 1'b0, {what, ": MEM_ADDR"}, t);
    a0 = x_t0;
    a1 = x_t1;
    outcome(!t.slverr, {what, ": MEM_ADDR write ended with PSLVERR"});
    xfer(api::MEM_CTRL, 1'b1, 32'(size), XK_LOCAL, 1'b0, {what, ": MEM_CTRL"}, t);
    outcome(!t.slverr, {what, ": MEM_CTRL write ended with PSLVERR"});
    xfer(api::MEM_DATA, wr, data, (r == 2) ? XK_AXI : XK_TCM, r == 2, what, t);
    d0 = x_t0;
    d1 = x_t1;
    // where the access went: a debug reset after the MEM_ADDR write completed sends it to
    // address 0 (MEM_ADDR at its reset value; MEM_CTRL too when it came after the MEM_CTRL
    // write); one within AmbPs of that completion either way; one after MEM_DATA was presented
    // lets its first attempt run (on the target word) and repeats it at address 0 as a word
    da = dbg_assert_in(a0, d1);
    early = da == 0 || da < a1 - 10ps;
    amb = !early && da <= a1 + AmbPs;
    data_win = !early && da >= d0;
    if (!early) n_redirect++;
    core_d = core_near(d0, d1);
    if (t.slverr) begin
      outcome(core_d, $sformatf("%s: %s: PSLVERR without a core reset", what, t.sprint()));
      check_err(d1, 8'h10, what);
    end
    if (!wr) begin
      n_rd++;
      if (!t.slverr) begin
        good = 1'b0;
        if (early || amb) begin
          for (int unsigned k = 0; k < n0; k++) good |= s0[k] == t.rdata;
          good |= has(r, i, t.rdata);
        end
        if (!early) begin
          for (int unsigned k = 0; k < zn0; k++) good |= z0[k] == t.rdata;
          good |= w0_has(t.rdata);
        end
        outcome(good, $sformatf("%s: %s; the word holds %s%s", what, t.sprint(),
                                set_str(cv[r][i], cn[r][i]), early ? "" : $sformatf(
                                ", the word at address 0 %s", set_str(w0v, w0n))));
        if (quiet && early && !core_near(a0, d1) && !dbg_near(a0, d1)) begin
          set1(r, i, t.rdata);
          touched[r][i] = 1'b0;
        end
      end
      return;
    end
    n_wr++;
    touched[r][i] = 1'b1;
    begin
      bit [31:0] sv[MaxCands];
      int unsigned sn;
      bit maybe;
      bit certain;
      sv = cv[r][i];
      sn = cn[r][i];
      // done for certain without a reset; perhaps when a reset met it (not a refused TCM
      // write near a core reset: the TCM holds the image again and the write is not done)
      certain = early && !t.slverr && !core_d;
      maybe = amb || data_win || (early && core_d && !(r != 2 && t.slverr));
      if (certain) begin
        for (int unsigned k = 0; k < sn; k++) cv[r][i][k] = merge(sv[k], data, size, lane);
      end else if (maybe) begin
        for (int unsigned k = 0; k < sn; k++) add(r, i, merge(sv[k], data, size, lane));
      end
    end
    // the word at address 0: the access sent there (its size, or word when MEM_CTRL was reset
    // as well), or the repetition of an accepted one at MEM_ADDR 0 with MEM_CTRL word
    if (!early) begin
      bit [31:0] zv[MaxCands];
      int unsigned zn;
      zv = w0v;
      zn = w0n;
      for (int unsigned k = 0; k < zn; k++) begin
        w0_add(merge(zv[k], data, size, 0));
        w0_add(merge(zv[k], data, 2, 0));
      end
    end
  endtask

  // a random word of block r whose value is known (a write target), or -1
  function int pick_known(int unsigned r);
    for (int unsigned tries = 0; tries < 8; tries++) begin
      int unsigned i;
      i = $urandom_range(BlkWords - 1);
      if (cn[r][i] == 1) return int'(i);
    end
    return -1;
  endfunction

  virtual task traffic_group();
    int unsigned w;
    int unsigned r;
    w = $urandom_range(99);
    r = $urandom_range(2);
    if (w < 18) begin
      g_status();
    end else if (w < 24) begin
      g_ctrl();
    end else if (w < 30) begin
      g_bp();
    end else if (w < 58) begin
      g_mem(r, $urandom_range(BlkWords - 1), 1'b0, 2, 0, 32'h0, 1'b0);
    end else if (w < 82) begin
      int i;
      int unsigned size;
      int unsigned lane;
      i = pick_known(r);
      size = $urandom_range(2);
      lane = (size == 0) ? $urandom_range(3) : ((size == 1) ? 2 * $urandom_range(1) : 0);
      if (i < 0) g_mem(r, $urandom_range(BlkWords - 1), 1'b0, 2, 0, 32'h0, 1'b0);
      else g_mem(r, 32'(i), 1'b1, size, lane, $urandom, 1'b0);
    end else if (w < 90) begin
      g_halt();
    end else if (w < 95) begin
      g_gpr_run();
    end else begin
      g_clr();
    end
  endtask

  // After the episode, in quiet time: every word a write touched, and three more, read (one of
  // its values, which it then holds); the word at address 0 read and restored to the image
  virtual task episode_resolve();
    od_env_pkg::od_apb_txn t;
    bit e;
    for (int unsigned r = 0; r < 3; r++) begin
      for (int unsigned i = 0; i < BlkWords; i++) begin
        if (touched[r][i] || cn[r][i] != 1) g_mem(r, i, 1'b0, 2, 0, 32'h0, 1'b1);
      end
    end
    for (int unsigned j = 0; j < 3; j++) begin
      g_mem($urandom_range(2), $urandom_range(BlkWords - 1), 1'b0, 2, 0, 32'h0, 1'b1);
    end
    dbg.mem_setup(32'h0, 2, 1'b0, e);
    outcome(!e, "the word at address 0: MEM_ADDR and MEM_CTRL writes");
    xfer(api::MEM_DATA, 1'b0, 32'h0, XK_TCM, 1'b0, "the word at address 0", t);
    outcome(!t.slverr && w0_has(t.rdata),
            $sformatf("the word at address 0: %s; it holds %s", t.sprint(), set_str(w0v, w0n)));
    if (t.rdata != img0) begin
      xfer(api::MEM_DATA, 1'b1, img0, XK_TCM, 1'b0, "restore of the word at address 0", t);
      outcome(!t.slverr, "restore of the word at address 0 ended with PSLVERR");
    end
    w0v[0] = img0;
    w0n = 1;
    xfer(api::ERR, 1'b0, 32'h0, XK_LOCAL, 1'b0, "ERR after the episode", t);
    outcome(!t.slverr && t.rdata == 0, $sformatf("ERR after the episode: %s; 0 expected",
                                                 t.sprint()));
    if (t.rdata != 0) dbg.clear_err();
  endtask

  virtual task body();
    super.body();
    $display("[%0t] %s: %0d memory reads, %0d writes, %0d %s, %0d halts in the traffic", $time,
             name, n_rd, n_wr, n_redirect, "sent to address 0 by a debug reset", n_halts_traffic);
  endtask

endclass
