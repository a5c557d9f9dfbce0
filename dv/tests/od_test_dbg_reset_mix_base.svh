// od_test_dbg_reset_mix_base: base of the mixed reset tests of the debug port and the trace
// window (od_test_dbg_reset_mix, od_test_dbg_reset_mix_trc). While the sequence's traffic runs
// on the APB without a pause, a reset episode asserts the core reset (rst_ni) and/or the debug
// reset (dbg_rst_ni) at a swept asynchronous phase, holds it for a random time and releases it;
// the traffic goes on for a random time after the release, then stops, and a check shows that
// debug works (doc/debug.rst, Resets; doc/trace.rst, Registers).
// Episodes. Episode e takes the phase p = e mod P and the kind (e + e / P) mod 7, so that every
// kind meets every phase once in 7 P episodes; a run makes +rst_mix_episodes of them (2 P by
// default: every phase twice, with two kinds) from +rst_mix_first (0 by default). Phases:
// 250 ps steps after a rising core clock edge over one core period (10) and after a rising
// debug clock edge over one debug period (40 at 10 ns): the first assertion of the episode
// falls there. Kinds: the core reset alone, the
// debug reset alone, both asserted at the same instant and released independently, one asserted
// while the other is low (both orders), and one released as the other asserts (both orders; the
// second pin changes -300, -20, 0, 20 or 300 ps from the first one's release). Durations are
// random: a third of them shorter than two cycles of the reset's clock, most up to 40 cycles,
// some up to 300 (core) or 60 (debug) cycles.
// Transfer bounds (PREADY), counted as doc/verification.rst counts them (debug cycles of the
// access phase with its completing cycle, Tc = 2.5 ns, Td the debug period):
//   local register (ID, STATUS, ERR, MEM_*)         2
//   core-side debug register (CTRL, BP_ADDR)        7 + ceil(8 Tc / Td)
//   register of a halted core (GPR)                 7 + ceil(16 Tc / Td)
//   TCM memory access                               7 + ceil((20 + L + 1) Tc / Td), L = 10
//   AXI-space memory, CMD, trace window             no figure in the pages (the BIU's debug port
//                                                   is not timed): the APB checker's hang bound
// A core reset that asserts during a transfer is seen by od_dbg_exec within two cycles and the
// request in progress answered (ERR_RESET or its data): the transfer may instead complete within
// the core-side debug register bound after the assertion (after the setup phase when the core is
// in reset throughout). A transfer across a debug reset is a new access after it: it completes
// within its bound plus 3 debug cycles (the debug side's od_rst_sync and its sampling
// uncertainty) plus ceil(12 Tc / Td) for an operation that the access port finishes first (a
// TCM request, granted within L + 1 cycles, and its merge cycle), after the release of the pin;
// none when that operation can be an AXI-space access.
// Outcomes are counted and printed (WRONG lines of the log, with the episode, its phases and the
// time); the sequence checks the count at its end, so one run shows every failing episode (it
// stops early after MaxBad). A transfer that never completes fails the test through the APB
// checker's hang bound and the cycle watchdog.
// Subclasses: traffic_group() (one group of transfers and its checks), episode_resolve() (after
// the episode: read back and resolve what the resets left uncertain), core_reverted() (hook at
// each core reset assertion: the bench reloads the TCMs then), dbg_reverted() (at each debug
// reset assertion), and setup_seq() (after the program's first point).
virtual class od_test_dbg_reset_mix_base extends od_test_dbg_seq;

  typedef od_env_pkg::od_dbg_api api;

  typedef enum int unsigned {
    RK_CORE,
    RK_DBG,
    RK_BOTH,
    RK_CORE_DBG,
    RK_DBG_CORE,
    RK_HAND_CD,
    RK_HAND_DC
  } rkind_e;

  typedef enum int unsigned {
    XK_LOCAL,
    XK_DBGREG,
    XK_REG,
    XK_TCM,
    XK_AXI,
    XK_CMD,
    XK_TRACE
  } xkind_e;

  localparam int unsigned NumKinds = 7;
  localparam int unsigned TcPs = 2500;
  localparam int unsigned StepPs = 250;
  localparam int unsigned NumCorePhases = TcPs / StepPs;
  localparam int unsigned StarveLimit = 10;     // L, the starvation limit at reset (doc/tcm.rst)
  localparam int unsigned MaxBad = 40;
  localparam int unsigned RunLimit = 8000;      // core cycles for the program to reach SYNC 1
  localparam int HandOffPs[5] = '{-300, -20, 0, 20, 300};
  // debug cycles after a debug reset release in which the debug side may still be in reset
  // (od_rst_sync, two stages, plus one of sampling uncertainty)
  localparam int unsigned DbgSettle = 3;
  // core cycles after a core reset release in which od_dbg_exec may still see the core in reset
  // (od_rst_sync, two stages; the flag held to the first cycle after it; the two-stage
  // reset-domain synchronizer; one of sampling uncertainty for each synchronizer)
  localparam int unsigned CoreSettle = 8;

  longint unsigned td_ps;
  int unsigned     num_phases;
  int unsigned     num_episodes;
  int unsigned     first_episode;
  // reset pins: assertion and release times (release 0 while the pin is low)
  realtime         core_lo[$];
  realtime         core_hi[$];
  realtime         dbg_lo[$];
  realtime         dbg_hi[$];
  realtime         x_t0;            // the last transfer: presented, completed
  realtime         x_t1;
  // traffic
  bit              traffic_on;
  bit              traffic_idle;
  int unsigned     n_groups;
  int unsigned     n_xfers;
  int unsigned     n_slverr;
  int unsigned     n_in_reset;      // transfers that a reset met
  int unsigned     max_lat[7];
  // outcome
  string           ep_desc;
  int unsigned     n_bad;
  string           first_bad;
  int unsigned     n_episodes_run;
  int unsigned     n_kind[7];
  bit              ep_core;         // the current episode asserted the core reset

  function new(string n);
    super.new(n);
    n_groups = 0;
    n_xfers = 0;
    n_slverr = 0;
    n_in_reset = 0;
    n_bad = 0;
    first_bad = "";
    n_episodes_run = 0;
    traffic_on = 1'b0;
    traffic_idle = 1'b1;
    ep_desc = "before the first episode";
    ep_core = 1'b0;
    foreach (max_lat[i]) max_lat[i] = 0;
    foreach (n_kind[i]) n_kind[i] = 0;
  endfunction

  virtual function void configure();
    td_ps = 10000;
    void'($value$plusargs("dbg_period_ps=%d", td_ps));
    if (td_ps < 2000) td_ps = 2000;
    num_phases = NumCorePhases + int'((td_ps + 64'(StepPs) - 1) / 64'(StepPs));
    num_episodes = 2 * num_phases;
    first_episode = 0;
    void'($value$plusargs("rst_mix_episodes=%d", num_episodes));
    void'($value$plusargs("rst_mix_first=%d", first_episode));
  endfunction

  pure virtual task traffic_group();
  pure virtual task episode_resolve();
  pure virtual function void core_reverted();
  pure virtual function void dbg_reverted();
  pure virtual task setup_seq();

  static function string kind_name(rkind_e k);
    case (k)
      RK_CORE: return "core reset alone";
      RK_DBG: return "debug reset alone";
      RK_BOTH: return "both resets at once";
      RK_CORE_DBG: return "core reset, debug reset while it is low";
      RK_DBG_CORE: return "debug reset, core reset while it is low";
      RK_HAND_CD: return "core reset released as the debug reset asserts";
      default: return "debug reset released as the core reset asserts";
    endcase
  endfunction

  static function string xkind_name(xkind_e k);
    case (k)
      XK_LOCAL: return "local register";
      XK_DBGREG: return "core-side debug register";
      XK_REG: return "register of a halted core";
      XK_TCM: return "TCM memory access";
      XK_AXI: return "AXI-space memory access";
      XK_CMD: return "CMD";
      default: return "trace window";
    endcase
  endfunction

  function realtime tc();
    return real'(TcPs) * 1ps;
  endfunction

  function realtime td();
    return real'(td_ps) * 1ps;
  endfunction

  // 7 + ceil(C Tc / Td), the bound of doc/verification.rst for C core cycles of the round trip
  function int unsigned bound_c(int unsigned c);
    return 7 + int'((longint'(c) * longint'(TcPs) + longint'(td_ps) - 1) / longint'(td_ps));
  endfunction

  // debug cycles from t0 to t1, rounded up
  function int unsigned dbg_cycles(realtime t0, realtime t1);
    real n;
    if (t1 <= t0) return 0;
    n = (t1 - t0) / td();
    return int'($ceil(n - 1.0e-6));
  endfunction

  // -------------------------------------------------------------------------------------------
  // reset log
  // -------------------------------------------------------------------------------------------
  task watch_resets();
    fork
      forever begin
        @(negedge vif.rst_n);
        core_lo.push_back($realtime);
        core_hi.push_back(0);
        core_reverted();
        @(posedge vif.rst_n);
        core_hi[core_hi.size()-1] = $realtime;
      end
      forever begin
        @(negedge vif.dbg_rst_n);
        dbg_lo.push_back($realtime);
        dbg_hi.push_back(0);
        dbg_reverted();
        @(posedge vif.dbg_rst_n);
        dbg_hi[dbg_hi.size()-1] = $realtime;
      end
    join_none
  endtask

  // the pin was low at some time in [t0, t1], its release extended by `after`
  function bit core_low_in(realtime t0, realtime t1, realtime after = 0);
    for (int i = core_lo.size() - 1; i >= 0; i--) begin
      realtime hi;
      hi = (core_hi[i] == 0) ? $realtime : core_hi[i];
      if (core_lo[i] <= t1 && hi + after >= t0) return 1'b1;
      if (hi + after < t0) return 1'b0;
    end
    return 1'b0;
  endfunction

  function bit dbg_low_in(realtime t0, realtime t1, realtime after = 0);
    for (int i = dbg_lo.size() - 1; i >= 0; i--) begin
      realtime hi;
      hi = (dbg_hi[i] == 0) ? $realtime : dbg_hi[i];
      if (dbg_lo[i] <= t1 && hi + after >= t0) return 1'b1;
      if (hi + after < t0) return 1'b0;
    end
    return 1'b0;
  endfunction

  // the pin was low throughout [t0, t1]
  function bit core_low_all(realtime t0, realtime t1);
    for (int i = core_lo.size() - 1; i >= 0; i--) begin
      realtime hi;
      hi = (core_hi[i] == 0) ? $realtime : core_hi[i];
      if (core_lo[i] <= t0 && hi >= t1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // latest core reset assertion in [t0, t1]; 0 when none
  function realtime core_assert_in(realtime t0, realtime t1);
    for (int i = core_lo.size() - 1; i >= 0; i--) begin
      if (core_lo[i] >= t0 && core_lo[i] <= t1) return core_lo[i];
      if (core_lo[i] < t0) return 0;
    end
    return 0;
  endfunction

  // latest debug reset assertion in [t0, t1]; 0 when none
  function realtime dbg_assert_in(realtime t0, realtime t1);
    for (int i = dbg_lo.size() - 1; i >= 0; i--) begin
      if (dbg_lo[i] >= t0 && dbg_lo[i] <= t1) return dbg_lo[i];
      if (dbg_lo[i] < t0) return 0;
    end
    return 0;
  endfunction

  // latest debug reset release at or before t; 0 when none
  function realtime dbg_release_before(realtime t);
    for (int i = dbg_hi.size() - 1; i >= 0; i--) begin
      if (dbg_hi[i] != 0 && dbg_hi[i] <= t) return dbg_hi[i];
    end
    return 0;
  endfunction

  // a core reset near [t0, t1]: its release extended by CoreSettle core cycles
  function bit core_near(realtime t0, realtime t1);
    return core_low_in(t0, t1, real'(CoreSettle) * tc());
  endfunction

  // a debug reset near [t0, t1]: its release extended by DbgSettle debug cycles
  function bit dbg_near(realtime t0, realtime t1);
    return dbg_low_in(t0, t1, real'(DbgSettle) * td());
  endfunction

  // -------------------------------------------------------------------------------------------
  // outcomes
  // -------------------------------------------------------------------------------------------
  function void outcome(bit good, string msg);
    n_checks++;
    if (!good) begin
      string m;
      m = $sformatf("[%0t] %s: %s", $time, ep_desc, msg);
      if (n_bad == 0) first_bad = m;
      n_bad++;
      $display("[%0t] %s: WRONG %s", $time, name, m);
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // transfers
  // -------------------------------------------------------------------------------------------
  // The latency check of one completed transfer presented from t0 to t1 (see the header)
  function void check_latency(od_env_pkg::od_apb_txn t, xkind_e k, bit after_axi, realtime t0,
                              realtime t1, string what);
    int unsigned lat;
    int unsigned base;
    int unsigned b8;
    bit ok;
    bit core_ctx;
    bit dbg_ctx;
    string ctx;
    realtime a;
    realtime r;
    lat = int'(t.latency());
    if (lat > max_lat[k]) max_lat[k] = lat;
    b8 = bound_c(8);
    case (k)
      XK_LOCAL: base = 2;
      XK_DBGREG: base = b8;
      XK_REG: base = bound_c(16);
      XK_TCM: base = bound_c(20 + StarveLimit + 1);
      default: base = 0;
    endcase
    core_ctx = core_low_in(t0, t1);
    dbg_ctx = dbg_low_in(t0, t1, real'(DbgSettle) * td());
    if (core_ctx || dbg_ctx) n_in_reset++;
    ok = base == 0 || lat <= base;
    ctx = "no reset";
    if (core_ctx || dbg_ctx) begin
      // each reset gives a bound; the transfer meets one of them (none: the hang bound only).
      // Across a debug reset the transfer is a new access from the release r on, so a core
      // reset counts only from r on.
      bit some;
      realtime te0;
      some = 1'b0;
      ok = 1'b0;
      ctx = "";
      te0 = t0;
      if (dbg_ctx) begin
        r = dbg_release_before(t1);
        if (r > te0) te0 = r;
        if (base != 0 && !after_axi && r != 0) begin
          int unsigned lim;
          lim = base + DbgSettle;
          if (k != XK_LOCAL) lim += int'((12 * longint'(TcPs) + longint'(td_ps) - 1) / td_ps);
          some = 1'b1;
          ok |= dbg_cycles(r, t1) <= lim;
          ctx = $sformatf("debug reset released %0d debug cycles before the end (limit %0d)",
                          dbg_cycles(r, t1), lim);
        end
      end
      if (core_low_in(te0, t1) && k != XK_TRACE) begin
        a = core_assert_in(te0, t1);
        if (core_low_all(te0, t1)) begin
          int unsigned lim;
          lim = (base != 0 && base < b8) ? base : b8;
          if (dbg_ctx) lim += DbgSettle;
          some = 1'b1;
          ok |= (dbg_ctx ? dbg_cycles(te0, t1) : lat) <= lim;
          ctx = {ctx, (ctx == "") ? "" : "; ", $sformatf("core in reset throughout (limit %0d)",
                                                         lim)};
        end else begin
          if (base != 0 && !dbg_ctx) begin
            some = 1'b1;
            ok |= lat <= base;
          end
          if (a != 0 && (base != 0 || a >= te0 + 2.0 * td() + 4.0 * tc())) begin
            some = 1'b1;
            ok |= dbg_cycles(a, t1) <= b8;
            ctx = {ctx, (ctx == "") ? "" : "; ", $sformatf({"core reset asserted %0d debug ",
                                                              "cycles before the end (limit %0d)"},
                                                             dbg_cycles(a, t1), b8)};
          end
        end
      end
      if (ctx == "") ctx = "no figure in this reset context";
      if (!some) ok = 1'b1;
    end
    outcome(ok, $sformatf("%s (%s): %s took %0d debug cycles; the bound is %0d, %s", what,
                          xkind_name(k), t.sprint(), lat, base, ctx));
  endfunction

  // One transfer through the agent; x_t0 is then when the driver presented it (the falling
  // debug edge before its setup phase), x_t1 its completion
  task xfer(input bit [15:0] addr, input bit write, input bit [31:0] wdata, input xkind_e k,
            input bit after_axi, input string what, output od_env_pkg::od_apb_txn t);
    t = new();
    t.addr = addr;
    t.write = write;
    t.wdata = wdata;
    env.apb.xfer(t);
    x_t1 = $realtime;
    x_t0 = x_t1 - real'(t.latency()) * td() - (td() / 2.0 - 250ps);
    n_xfers++;
    if (t.slverr) n_slverr++;
    check_latency(t, k, after_axi, x_t0, x_t1, what);
    if (t.slverr) outcome(t.rdata == 32'h0, $sformatf("%s: %s: a refused access reads 0", what,
                                                      t.sprint()));
  endtask

  // ERR after a refused transfer that ended at t1: one of the codes of `codes` (bit n: code n),
  // or 0 when a debug reset came between; then cleared
  task check_err(input realtime t1, input bit [7:0] codes, input string what);
    od_env_pkg::od_apb_txn t;
    realtime e1;
    bit [7:0] allowed;
    xfer(api::ERR, 1'b0, 32'h0, XK_LOCAL, 1'b0, {what, ": ERR read"}, t);
    e1 = x_t1;
    allowed = codes;
    if (dbg_low_in(t1, e1)) allowed[0] = 1'b1;
    outcome(!t.slverr && t.rdata[31:3] == 0 && allowed[t.rdata[2:0]],
            $sformatf("%s: ERR reads %08h (PSLVERR %0b); the page allows the codes %08b here",
                      what, t.rdata, t.slverr, allowed));
    if (t.rdata[2:0] != 0) begin
      xfer(api::ERR, 1'b1, 32'h0, XK_LOCAL, 1'b0, {what, ": ERR clear"}, t);
      outcome(!t.slverr, {what, ": ERR clear ended with PSLVERR"});
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // episodes
  // -------------------------------------------------------------------------------------------
  function longint unsigned dur_ps(longint unsigned period);
    int unsigned r;
    r = $urandom_range(9);
    if (r < 3) return longint'($urandom_range(32'(2 * period), 100));
    if (r < 9) return longint'($urandom_range(32'(40 * period), 32'(2 * period)));
    return longint'($urandom_range(32'(((period == 64'(TcPs)) ? 300 : 60) * period),
                                   32'(40 * period)));
  endfunction

  task core_low();
    env.reset_assert(1'b1, 0);
  endtask

  task core_high();
    vif.rst_n = 1'b1;
    env.mon.enabled = 1'b1;
  endtask

  // Applies the pin changes at their offsets (ps from now, ascending; equal offsets in list
  // order in one time step): what 0 core low, 1 core high, 2 debug low, 3 debug high, 4 none
  task apply_events(input longint unsigned at[4], input int unsigned what[4]);
    longint unsigned now_ps;
    int unsigned ord[4];
    // order by offset (insertion sort, stable)
    for (int i = 0; i < 4; i++) ord[i] = i;
    for (int i = 1; i < 4; i++) begin
      int j;
      int unsigned v;
      v = ord[i];
      j = i - 1;
      while (j >= 0 && at[ord[j]] > at[v]) begin
        ord[j+1] = ord[j];
        j--;
      end
      ord[j+1] = v;
    end
    now_ps = 0;
    for (int i = 0; i < 4; i++) begin
      if (at[ord[i]] > now_ps) begin
        #(real'(at[ord[i]] - now_ps) * 1ps);
        now_ps = at[ord[i]];
      end
      case (what[ord[i]])
        0: core_low();
        1: core_high();
        2: vif.dbg_rst_n = 1'b0;
        3: vif.dbg_rst_n = 1'b1;
        default: ;
      endcase
    end
  endtask

  // The resets of episode e
  task episode_resets(input int unsigned e);
    rkind_e k;
    int unsigned p;
    int unsigned off;
    longint unsigned dc;
    longint unsigned dd;
    longint unsigned o;
    longint unsigned at[4];
    int unsigned what[4];
    int h;
    string ref_clk;
    p = e % num_phases;
    k = rkind_e'((e + e / num_phases) % NumKinds);
    n_kind[k]++;
    dc = dur_ps(64'(TcPs));
    dd = dur_ps(td_ps);
    h = HandOffPs[$urandom_range(4)];
    ep_core = k != RK_DBG;
    if (p < NumCorePhases) begin
      ref_clk = "core";
      off = p * StepPs;
      @(posedge vif.clk);
    end else begin
      ref_clk = "debug";
      off = (p - NumCorePhases) * StepPs;
      @(posedge vif.dbg_clk);
    end
    // the second pin of the kinds with two: its assertion and release
    case (k)
      RK_CORE: begin
        at = '{0, dc, 0, 0};
        what = '{0, 1, 4, 4};
      end
      RK_DBG: begin
        at = '{0, dd, 0, 0};
        what = '{2, 3, 4, 4};
      end
      RK_BOTH: begin
        at = '{0, dc, 0, dd};
        what = '{0, 1, 2, 3};
      end
      RK_CORE_DBG: begin
        o = longint'($urandom_range(32'(dc), 1));
        at = '{0, dc, o, o + dd};
        what = '{0, 1, 2, 3};
      end
      RK_DBG_CORE: begin
        o = longint'($urandom_range(32'(dd), 1));
        at = '{0, dd, o, o + dc};
        what = '{2, 3, 0, 1};
      end
      RK_HAND_CD: begin
        o = longint'(longint'(dc) + longint'(h));
        if (h < 0 && dc < 300) o = dc;
        at = '{0, dc, o, o + dd};
        what = '{0, 1, 2, 3};
      end
      default: begin
        o = longint'(longint'(dd) + longint'(h));
        if (h < 0 && dd < 300) o = dd;
        at = '{0, dd, o, o + dc};
        what = '{2, 3, 0, 1};
      end
    endcase
    ep_desc = $sformatf({"episode %0d (%s; first assertion %0d ps after a rising %s clock edge; ",
                         "core reset %0d ps, debug reset %0d ps%s)"}, e, kind_name(k), off,
                        ref_clk, (k == RK_DBG) ? 0 : dc, (k == RK_CORE) ? 0 : dd,
                        (k inside {RK_HAND_CD, RK_HAND_DC}) ? $sformatf(", hand-over %0d ps", h) :
                        ((k inside {RK_CORE_DBG, RK_DBG_CORE}) ? $sformatf(", second at +%0d ps",
                                                                           o) : ""));
    #(real'(off) * 1ps);
    $display("[%0t] %s: %s", $time, name, ep_desc);
    apply_events(at, what);
  endtask

  // Waits for SYNC 1 of the current run of the program (after a core reset)
  task wait_run();
    int unsigned n;
    n = 0;
    while (mb.cmds.size() == 0 && n < RunLimit && !env.st.done) begin
      @(posedge vif.clk);
      n++;
    end
    outcome(mb.cmds.size() != 0, $sformatf("the program did not reach SYNC 1 within %0d %s",
                                           RunLimit, "core cycles of the release"));
  endtask

  task traffic();
    traffic_idle = 1'b0;
    while (traffic_on && !env.st.done && n_bad < MaxBad) begin
      traffic_group();
      n_groups++;
    end
    traffic_idle = 1'b1;
  endtask

  // Debug works after the release: halt (CAUSE HALT, DPC the next PC of the last retired
  // instruction), x0 and s3 read, resume (the first retired instruction is the one at DPC)
  task debug_works(output bit halted);
    od_env_pkg::od_apb_txn t;
    bit ok;
    bit [31:0] dpc;
    halted = 1'b0;
    xfer(api::CMD, 1'b1, api::CMD_HALT, XK_CMD, 1'b0, "after the release: CMD HALT", t);
    outcome(!t.slverr, "after the release: CMD HALT ended with PSLVERR");
    dbg.wait_halted(halt_limit, ok);
    outcome(ok, $sformatf("after the release: no halt within %0d debug cycles", halt_limit));
    if (!ok) return;
    halted = 1'b1;
    halt_count++;
    xfer(api::CAUSE, 1'b0, 32'h0, XK_REG, 1'b0, "after the release: CAUSE", t);
    outcome(!t.slverr && t.rdata[2:0] == api::CAUSE_HALT,
            $sformatf("after the release: CAUSE reads %08h (PSLVERR %0b), HALT expected", t.rdata,
                      t.slverr));
    xfer(api::DPC, 1'b0, 32'h0, XK_REG, 1'b0, "after the release: DPC", t);
    dpc = t.rdata;
    outcome(!t.slverr && dpc == expected_dpc(),
            $sformatf({"after the release: DPC reads %08h (PSLVERR %0b), the next PC of the last ",
                       "retired instruction is %08h"}, dpc, t.slverr, expected_dpc()));
    xfer(api::GPR_BASE, 1'b0, 32'h0, XK_REG, 1'b0, "after the release: x0", t);
    outcome(!t.slverr && t.rdata == 0, $sformatf("after the release: x0 reads %08h (PSLVERR %0b)",
                                                 t.rdata, t.slverr));
    xfer(api::GPR_BASE + 16'(4 * 19), 1'b0, 32'h0, XK_REG, 1'b0, "after the release: s3", t);
    outcome(!t.slverr && t.rdata == 32'h5EC0_C0DE,
            $sformatf("after the release: s3 reads %08h (PSLVERR %0b), the program set 5ec0c0de",
                      t.rdata, t.slverr));
  endtask

  task resume_after(input string what);
    od_env_pkg::od_apb_txn t;
    bit [31:0] dpc;
    bit e;
    longint unsigned l0;
    int unsigned nres;
    dbg.read_dpc(dpc, e);
    outcome(!e, {what, ": DPC read before the resume"});
    mb.arm_next();
    l0 = mb.n_leave;
    xfer(api::CMD, 1'b1, api::CMD_RESUME, XK_CMD, 1'b0, {what, ": CMD RESUME"}, t);
    outcome(!t.slverr, {what, ": CMD RESUME ended with PSLVERR"});
    outcome(mb.n_leave != l0, {what, ": RESUME completed before the core left the halted state"});
    // (not when a core reset came first: the mailbox starts again then)
    nres = core_lo.size();
    fork
      begin
        mb.wait_next();
        if (core_lo.size() == nres) begin
          outcome(mb.next_pc == dpc, $sformatf("%s: first instruction after the resume at %08h, %s",
                                               what, mb.next_pc, $sformatf("DPC was %08h", dpc)));
        end
      end
    join_none
  endtask

  // The sweep: every episode with traffic before, during and after its resets
  virtual task body();
    bit halted;
    // outputs of the calls that this test does not need (DPC is checked there)
    /* verilator lint_off UNUSEDSIGNAL */
    bit [31:0] dpc;
    bit e;
    /* verilator lint_on UNUSEDSIGNAL */
    watch_resets();
    wait_at(1);
    setup_seq();
    if (env.st.done) return;
    for (int unsigned ep = first_episode; ep < first_episode + num_episodes && !env.st.done &&
         n_bad < MaxBad; ep++) begin
      traffic_on = 1'b1;
      fork
        traffic();
      join_none
      mb.wait_core_cycles($urandom_range(250, 20));
      episode_resets(ep);
      mb.wait_core_cycles($urandom_range(200, 30));
      traffic_on = 1'b0;
      while (!traffic_idle && !env.st.done) @(posedge vif.clk);
      if (env.st.done) return;
      // quiet: the later release a few debug cycles behind
      wait_dbg_cycles(8);
      if (ep_core) wait_run();
      debug_works(halted);
      episode_resolve();
      if (halted) begin
        resume_after("after the release");
      end else begin
        // withdraws a halt request that did not complete
        dbg.cmd(api::CMD_RESUME, e);
      end
      n_episodes_run++;
    end
    if (env.st.done) return;
    $display("%s", $sformatf({"[%0t] %s: %0d episodes (kinds %0d %0d %0d %0d %0d %0d %0d), %0d ",
                              "groups, %0d transfers, %0d met by a reset, %0d PSLVERR; longest ",
                              "(debug cycles): local %0d, debug register %0d, GPR %0d, TCM %0d, ",
                              "AXI %0d, CMD %0d, trace %0d"}, $time, name, n_episodes_run,
                             n_kind[0], n_kind[1], n_kind[2], n_kind[3], n_kind[4], n_kind[5],
                             n_kind[6], n_groups, n_xfers, n_in_reset, n_slverr, max_lat[0],
                             max_lat[1], max_lat[2], max_lat[3], max_lat[4], max_lat[5],
                             max_lat[6]));
    check(n_bad == 0, $sformatf("%0d wrong outcomes; the first: %s", n_bad, first_bad));
    if (env.st.done) return;
    halt_and_wait(dpc);
    release_wait();
    resume_checked();
  endtask

endclass
