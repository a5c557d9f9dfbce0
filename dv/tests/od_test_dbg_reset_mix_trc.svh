// od_test_dbg_reset_mix_trc (+dbg_seq=reset_mix_trc, program dbg_reset_mix_trc): resets of every
// kind and phase (od_test_dbg_reset_mix_base) under continuous APB traffic to the trace window
// (doc/trace.rst, Registers: debug APB offset 0x3800 + x), while the program accesses the
// encoder's registers in the core-local region (TRSTART and TRSTOP written and read back,
// TRRAMSZ, TRSTAT, RAM window; the program fails on a wrong value). The trace stays off (TRCTRL
// at its reset value, EN = 0), so the trace RAM is written by nothing (the sink gets no word)
// and holds its power-up content through the test; the sequence learns its first 24 words at
// the start. The traffic, in random groups:
//   * TRRDATA read: the RAM word at TRRADDR, which advances by 4
//   * TRRADDR, TRSYNC and TRTSPRE written and read back (TRRADDR a multiple of 4 below 0x34)
//   * TRCTRL (0x3000), TRSTAT, TRLOST, TRTS, TRWPTR (0) and TRRAMSZ (Cfg.trace_ram_bytes) read
//   * an unlisted offset of the window (0x3830): PSLVERR in every state
//   * STATUS and CTRL of the debug unit: no PSLVERR, CTRL 0
// Outcomes (doc/trace.rst, Registers): the window answers every access; an access made while
// the core is in reset, or in progress when the core reset asserts and not yet answered, ends
// with PSLVERR and PRDATA 0 (allowed until CoreSettle core cycles after the release), and a
// window error changes no ERR (ERR read 0 after it); the registers are reset with the core
// (TRSYNC 0x100, TRTSPRE 0, TRRADDR 0) and not by a debug reset; an access taken before a debug
// reset completes with its register writes and, as its transfer continues across the reset, is
// taken again after it (a TRRDATA read may advance TRRADDR twice and returns the word of the
// later take); an access presented across a core reset is not taken again after it. A read
// returns one of the values its register can hold; a write leaves the old or the new value.
// After each episode, in quiet time: TRRADDR, TRSYNC and TRTSPRE read (one of their values),
// TRRAMSZ read, a TRSYNC write of 0x40 read back, an ITCM word read through MEM_DATA (its image
// value), and the debug port works (halt, CAUSE, DPC, x0, s3, resume at DPC).
class od_test_dbg_reset_mix_trc extends od_test_dbg_reset_mix_base;

  localparam bit [15:0] TrBase = 16'h3800;
  localparam bit [7:0] TrCtrl = 8'h00;
  localparam bit [7:0] TrStat = 8'h04;
  localparam bit [7:0] TrLost = 8'h08;
  localparam bit [7:0] TrSync = 8'h0C;
  localparam bit [7:0] TrTsPre = 8'h10;
  localparam bit [7:0] TrTs = 8'h14;
  localparam bit [7:0] TrWptr = 8'h20;
  localparam bit [7:0] TrRamSz = 8'h24;
  localparam bit [7:0] TrRaddr = 8'h28;
  localparam bit [7:0] TrRdata = 8'h2C;
  localparam bit [7:0] TrUnlisted = 8'h30;
  localparam bit [31:0] TrCtrlReset = 32'h0000_3000;
  localparam bit [31:0] TrSyncReset = 32'h0000_0100;
  localparam int unsigned SnapWords = 24;
  localparam int unsigned MaxWords = 2048;
  localparam int unsigned MaxCands = 8;
  // register sets: 0 TRSYNC, 1 TRTSPRE, 2 TRRADDR
  localparam bit [7:0] RegOff[3] = '{TrSync, TrTsPre, TrRaddr};

  bit [31:0]   rv[3][MaxCands];
  int unsigned rn[3];
  bit [31:0]   snap[MaxWords];
  bit          snap_known[MaxWords];
  int unsigned n_rdata;
  int unsigned n_win_err;

  function new();
    super.new("reset_mix_trc");
    n_rdata = 0;
    n_win_err = 0;
    foreach (snap_known[i]) snap_known[i] = 1'b0;
  endfunction

  function bit [31:0] ram_bytes();
    return cfg.dut_cfg.trace_ram_bytes;
  endfunction

  function bit [31:0] reg_mask(int unsigned g);
    if (g == 2) return (ram_bytes() - 1) & ~32'h3;
    return 32'h0000_FFFF;
  endfunction

  function bit [31:0] reg_reset(int unsigned g);
    return (g == 0) ? TrSyncReset : 32'h0;
  endfunction

  function string reg_name(int unsigned g);
    case (g)
      0: return "TRSYNC";
      1: return "TRTSPRE";
      default: return "TRRADDR";
    endcase
  endfunction

  function bit rhas(int unsigned g, bit [31:0] v);
    for (int unsigned k = 0; k < rn[g]; k++) if (rv[g][k] == v) return 1'b1;
    return 1'b0;
  endfunction

  function void rset1(int unsigned g, bit [31:0] v);
    rv[g][0] = v;
    rn[g] = 1;
  endfunction

  function void radd(int unsigned g, bit [31:0] v);
    if (rhas(g, v)) return;
    if (rn[g] == MaxCands) begin
      outcome(1'b0, $sformatf("test bench: more than %0d values for %s", MaxCands, reg_name(g)));
      return;
    end
    rv[g][rn[g]] = v;
    rn[g]++;
  endfunction

  function string rset_str(int unsigned g);
    string s;
    s = "";
    for (int unsigned k = 0; k < rn[g]; k++) begin
      s = {s, (k == 0) ? "" : " or ", $sformatf("%08h", rv[g][k])};
    end
    return s;
  endfunction

  // the registers are reset with the core
  virtual function void core_reverted();
    for (int unsigned g = 0; g < 3; g++) rset1(g, reg_reset(g));
  endfunction

  // a debug reset alone does not touch them
  virtual function void dbg_reverted();
  endfunction

  function bit [31:0] next_off(bit [31:0] a);
    return (a + 32'd4) & (ram_bytes() - 1);
  endfunction

  // one trace-window transfer (x_t0, x_t1: its times, as xfer gives them)
  task trx(input bit [7:0] x, input bit write, input bit [31:0] wdata, input string what,
           output od_env_pkg::od_apb_txn t);
    realtime t0;
    realtime t1;
    xfer(TrBase + 16'(x), write, wdata, XK_TRACE, 1'b0, what, t);
    t0 = x_t0;
    t1 = x_t1;
    if (t.slverr) begin
      n_win_err++;
      if (x != TrUnlisted) begin
        outcome(core_near(t0, t1), $sformatf("%s: %s: PSLVERR without a core reset", what,
                                             t.sprint()));
      end
      // a window error leaves ERR unchanged (0: every debug-unit error is cleared when read)
      check_err(t1, 8'h01, what);
      x_t0 = t0;
      x_t1 = t1;
    end
  endtask

  virtual task setup_seq();
    // an output of the call that this test does not need (DPC is checked there)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [31:0] v;
    bit e;
    halt_and_wait(dpc);
    dbg.clr_reset();
    expect_ok(dbg.last_err, "CLR_RESET after power-on");
    dbg.rd(TrBase + 16'(TrRamSz), v, e);
    check(!e && v == ram_bytes(), $sformatf("TRRAMSZ reads %0d (PSLVERR %0b), %0d expected", v, e,
                                            ram_bytes()));
    dbg.wr(TrBase + 16'(TrRaddr), 32'h0, e);
    expect_ok(e, "TRRADDR write");
    for (int unsigned w = 0; w < SnapWords; w++) begin
      dbg.rd(TrBase + 16'(TrRdata), snap[w], e);
      expect_ok(e, "TRRDATA read of the RAM's first words");
      snap_known[w] = 1'b1;
    end
    dbg.wr(TrBase + 16'(TrRaddr), 32'h0, e);
    expect_ok(e, "TRRADDR write");
    rset1(0, TrSyncReset);
    rset1(1, 32'h0);
    rset1(2, 32'h0);
    resume_checked();
  endtask

  // ---------------------------------------------------------------------------------------------
  // groups
  // ---------------------------------------------------------------------------------------------
  task g_const(input bit [7:0] x, input bit [31:0] want, input string nm);
    od_env_pkg::od_apb_txn t;
    trx(x, 1'b0, 32'h0, {nm, " read"}, t);
    if (!t.slverr) begin
      outcome(t.rdata == want, $sformatf("%s read: %s; %08h expected", nm, t.sprint(), want));
    end
  endtask

  task g_unlisted();
    od_env_pkg::od_apb_txn t;
    trx(TrUnlisted, $urandom_range(1) == 1, $urandom, "unlisted offset of the window", t);
    outcome(t.slverr, $sformatf("unlisted offset of the window: %s: no PSLVERR", t.sprint()));
  endtask

  task g_reg_write(input int unsigned g, input bit [31:0] v);
    od_env_pkg::od_apb_txn t;
    realtime t0;
    realtime t1;
    string what;
    what = $sformatf("%s write of %08h", reg_name(g), v);
    trx(RegOff[g], 1'b1, v, what, t);
    t0 = x_t0;
    t1 = x_t1;
    if (!t.slverr) begin
      // done after the last core reset, or before it and then reset
      if (core_assert_in(t0, t1) != 0) radd(g, v & reg_mask(g));
      else rset1(g, v & reg_mask(g));
    end
  endtask

  task g_reg_read(input int unsigned g, input bit quiet);
    od_env_pkg::od_apb_txn t;
    realtime t0;
    realtime t1;
    bit [31:0] sv[MaxCands];
    int unsigned sn;
    bit good;
    string what;
    what = $sformatf("%s read", reg_name(g));
    sv = rv[g];
    sn = rn[g];
    trx(RegOff[g], 1'b0, 32'h0, what, t);
    t0 = x_t0;
    t1 = x_t1;
    if (t.slverr) return;
    good = rhas(g, t.rdata);
    for (int unsigned k = 0; k < sn; k++) good |= sv[k] == t.rdata;
    outcome(good, $sformatf("%s: %s; it holds %s", what, t.sprint(), rset_str(g)));
    if ((quiet || good) && !core_near(t0, t1) && !dbg_near(t0, t1)) rset1(g, t.rdata);
  endtask

  task g_rdata();
    od_env_pkg::od_apb_txn t;
    realtime t0;
    realtime t1;
    bit [31:0] av[MaxCands];
    int unsigned an;
    bit [31:0] cands[$];
    bit good;
    bit unknown;
    bit dbg_d;
    bit core_a;
    av = rv[2];
    an = rn[2];
    trx(TrRdata, 1'b0, 32'h0, "TRRDATA read", t);
    t0 = x_t0;
    t1 = x_t1;
    n_rdata++;
    dbg_d = dbg_near(t0, t1);
    core_a = core_assert_in(t0, t1) != 0;
    // offsets the read can have taken its word from (each once)
    for (int unsigned k = 0; k < an; k++) begin
      cands.push_back(av[k]);
      if (dbg_d) cands.push_back(next_off(av[k]));
    end
    for (int unsigned k = 0; k < rn[2]; k++) cands.push_back(rv[2][k]);
    if (core_a) cands.push_back(32'h0);
    cands = cands.unique();
    if (!t.slverr) begin
      good = 1'b0;
      unknown = 1'b0;
      foreach (cands[j]) begin
        int unsigned w;
        w = cands[j] / 4;
        if (!snap_known[w]) unknown = 1'b1;
        else good |= snap[w] == t.rdata;
      end
      outcome(good || unknown, $sformatf({"TRRDATA read: %s; not the RAM word at any offset ",
                                          "TRRADDR can hold (%s)"}, t.sprint(), rset_str(2)));
      if (cands.size() == 1 && !snap_known[cands[0] / 4]) begin
        snap[cands[0] / 4] = t.rdata;
        snap_known[cands[0] / 4] = 1'b1;
      end
      // TRRADDR after it: advanced once (twice across a debug reset); 0 or 4 across a core
      // reset (the read made before it, or after it from the reset value)
      if (core_a) begin
        rset1(2, 32'h0);
        radd(2, 32'h4);
      end else begin
        bit [31:0] nv[MaxCands];
        int unsigned nn;
        nn = 0;
        for (int unsigned k = 0; k < rn[2]; k++) begin
          nv[nn] = next_off(rv[2][k]);
          nn++;
        end
        rn[2] = 0;
        for (int unsigned k = 0; k < nn; k++) begin
          radd(2, nv[k]);
          if (dbg_d) radd(2, next_off(nv[k]));
        end
      end
    end
  endtask

  task g_status();
    od_env_pkg::od_apb_txn t;
    xfer(api::STATUS, 1'b0, 32'h0, XK_LOCAL, 1'b0, "STATUS", t);
    outcome(!t.slverr, $sformatf("STATUS: %s: PSLVERR", t.sprint()));
  endtask

  task g_ctrl();
    od_env_pkg::od_apb_txn t;
    xfer(api::CTRL, 1'b0, 32'h0, XK_DBGREG, 1'b0, "CTRL", t);
    outcome(!t.slverr && t.rdata == 32'h0, $sformatf("CTRL: %s; 0 without PSLVERR expected",
                                                     t.sprint()));
  endtask

  virtual task traffic_group();
    int unsigned w;
    w = $urandom_range(99);
    if (w < 24) begin
      g_rdata();
    end else if (w < 34) begin
      g_reg_write(2, 32'(4 * $urandom_range(12)));
    end else if (w < 42) begin
      g_reg_read(2, 1'b0);
    end else if (w < 49) begin
      g_reg_write(0, $urandom);
    end else if (w < 56) begin
      g_reg_read(0, 1'b0);
    end else if (w < 60) begin
      g_reg_write(1, $urandom);
    end else if (w < 64) begin
      g_reg_read(1, 1'b0);
    end else if (w < 86) begin
      case ($urandom_range(5))
        0: g_const(TrCtrl, TrCtrlReset, "TRCTRL");
        1: g_const(TrStat, 32'h0, "TRSTAT");
        2: g_const(TrLost, 32'h0, "TRLOST");
        3: g_const(TrTs, 32'h0, "TRTS");
        4: g_const(TrWptr, 32'h0, "TRWPTR");
        default: g_const(TrRamSz, ram_bytes(), "TRRAMSZ");
      endcase
    end else if (w < 89) begin
      g_unlisted();
    end else if (w < 96) begin
      g_status();
    end else begin
      g_ctrl();
    end
  endtask

  virtual task episode_resolve();
    od_env_pkg::od_apb_txn t;
    bit [31:0] v;
    bit e;
    int unsigned k;
    for (int unsigned g = 0; g < 3; g++) g_reg_read(g, 1'b1);
    g_const(TrRamSz, ram_bytes(), "TRRAMSZ after the episode");
    g_reg_write(0, 32'h40);
    g_reg_read(0, 1'b1);
    outcome(rn[0] == 1 && rv[0][0] == 32'h40, $sformatf("TRSYNC reads %s after a write of 0x40",
                                                         rset_str(0)));
    k = $urandom_range(63);
    dbg.mem_setup(cfg.dut_cfg.itcm_base + 32'(4 * k), 2, 1'b0, e);
    outcome(!e, "ITCM word read: MEM_ADDR and MEM_CTRL writes");
    xfer(api::MEM_DATA, 1'b0, 32'h0, XK_TCM, 1'b0, "ITCM word read after the episode", t);
    v = env.img.itcm[k];
    outcome(!t.slverr && t.rdata == v, $sformatf("ITCM word %0d: %s; the image holds %08h", k,
                                                 t.sprint(), v));
  endtask

  virtual task body();
    super.body();
    $display("[%0t] %s: %0d TRRDATA reads, %0d window transfers with PSLVERR", $time, name,
             n_rdata, n_win_err);
  endtask

endclass
