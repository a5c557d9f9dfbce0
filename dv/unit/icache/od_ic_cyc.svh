// od_ic_cyc: cycle-exact directed scenarios of the instruction-cache unit bench, from
// doc/icache.rst: the order of odicinvl with its refetched request (Maintenance operations),
// the inspection answer and slot (Debug), the odicpf burst and PFBUSY (Maintenance
// operations), a bypass single read withdrawn in a kill cycle, also in favour of a waiting
// burst (Interfaces), back-to-back inspection reads, two tag parity events in one lookup
// (Parity errors), the odicpf and next-line probes of a line that hits with PCHK 0, and the
// same probes of a line whose only copy fails its tag parity with PCHK set (one copy after the
// fill, whatever PCHK is later), and the next-line prefetch's buffer conditions (no burst for
// X + 1 while the other buffer is busy or holds X + 1, now or later; the burst in the next cycle
// when both hold), and odicinvl of a line that a fill buffer holds in part while a debug read or
// a fill write that has waited eight cycles takes the slot of w + 1 (the refetched request is
// answered with the new code, never from that buffer). Every response, fill request and
// inspection is also checked
// against the model by the environment; the cycles below are the page's.
// Cycle names: w is the cycle of a CSR write (the broadcast), t that of a request or read.
class od_ic_cyc extends od_ic_seq;
  function new(od_ic_env env, od_ic_cfg cfg, od_ic_rng rng);
    super.new(env, cfg, rng);
  endfunction

  static function bit has(string n);
    return n inside {"invl_order", "dbg_timing", "pf_timing", "pf_busy", "byp_kill",
                     "dbg_b2b", "perr_two", "pchk_probe", "byp_kill_burst", "pchk_pf_dup",
                     "pchk_nl_dup", "nlpf_busy", "nlpf_held", "nlpf_free", "invl_lfb"};
  endfunction

  task run();
    case (cfg.name)
      "invl_order": invl_order();
      "dbg_timing": dbg_timing();
      "pf_timing":  pf_timing();
      "pf_busy":    pf_busy();
      "byp_kill":   byp_kill();
      "byp_kill_burst": byp_kill_burst();
      "pchk_pf_dup": pchk_pf_dup();
      "pchk_nl_dup": pchk_nl_dup();
      "nlpf_busy":  nlpf_busy();
      "nlpf_held":  nlpf_held();
      "nlpf_free":  nlpf_free();
      "dbg_b2b":    dbg_b2b();
      "perr_two":   perr_two();
      "pchk_probe": pchk_probe();
      "invl_lfb":   invl_lfb();
      default:      err($sformatf("no cycle scenario %s", cfg.name));
    endcase
    check_end();
  endtask

  // A request in the next cycle whose response must come exactly lat cycles after it (the
  // model must say that every part hits); with dbg, an inspection read in the same cycle
  task timed_hit(fl_t a, int lat, string what, bit dbg = 1'b0, int dw = 0, int ds = 0);
    part_t p[2];
    env.model.predict(a, 1'b0, p);
    if (p[0].src != SRC_HIT) err($sformatf("%s: the model says %h misses", what, {a, 3'b0}));
    env.n_entry.part  = p;
    env.n_entry.timed = 1'b1;
    env.n_entry.lat   = lat;
    env.n_req  = 1'b1;
    env.n_addr = a;
    env.n_pair = 1'b0;
    if (dbg) begin
      env.n_dbg      = 1'b1;
      env.n_dbg_way  = dw[0];
      env.n_dbg_set  = 12'(ds);
      env.n_dbg_line = 2'(a[4:3]);
    end
    env.tick();
  endtask

  // Ticks until a fill request is taken (at most n cycles; the caller checks env.takes)
  task wait_take(int unsigned n);
    for (int i = 0; i < n && env.takes.size() == 0; i++) env.tick();
  endtask

  // -----------------------------------------------------------------------------------------------
  // odicinvl of a line written in w: the probe takes the L1 slot of w + 1, so the refetched
  // request of w + 1 looks up in w + 2 against the cleared line (no fetch request is answered
  // from state older than an operation)
  task invl_order();
    fl_t a;
    fl_t b;
    int  lat;
    int unsigned w;
    a = fl(0, set0 + 1, 1);
    b = fl(1, set0 + 4, 2);
    bus(0, 0, 1000, 0);
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(a, 0, "A");
    expect_fetch(a, 1, "A cached");
    expect_fetch(b, 0, "B");
    expect_fetch(b, 1, "B cached");
    // A's code changed through the master port, odicinvl of A in w, kill and A in w + 1: a
    // miss (the fill request valid in w + 4: L1 in w + 2, L2 in w + 3) and the new code
    env.mem.write_line(a[31:5]);
    env.csr_write(CSR_ICINVL, {a, 3'b0} + 32'd6);
    w = env.cyc;
    env.fetch(a, 1'b0, lat, 1'b1);
    if (lat < 4) err($sformatf("A requested in w + 1 of odicinvl of A answered after %0d %s", lat,
                               "cycles: from the array, not the new code (a miss)"));
    if (env.takes.size() == 0 || env.takes[0].addr != a || !env.takes[0].burst)
      err("A requested in w + 1 of odicinvl of A: no burst for A");
    else if (env.takes[0].fv != w + 4)
      err($sformatf("A requested in w + 1 of odicinvl of A: fill request valid in w + %0d, %s",
                    env.takes[0].fv - w, "the page gives w + 4 (lookup in w + 2)"));
    expect_fetch(a, 1, "A with the new code cached");
    // odicinvl of A in w, kill and a hit of B (another set) in w + 1: B looks up in w + 2
    env.csr_write(CSR_ICINVL, {a, 3'b0});
    env.n_kill = 1'b1;
    timed_hit(b, 2, "B in w + 1 of odicinvl of A");
    env.drain();
    env.idle(2);
    expect_fetch(a, 0, "A after the second odicinvl");
    // odicinvl of A in w, the kill alone in w + 1, a hit of B in w + 2: the slot of w + 2 is
    // free, B answers in w + 3
    env.csr_write(CSR_ICINVL, {a, 3'b0});
    env.tick();
    timed_hit(b, 1, "B in w + 2 of odicinvl of A");
    env.drain();
    env.idle(2);
    expect_fetch(a, 0, "A after the third odicinvl");
  endtask

  // -----------------------------------------------------------------------------------------------
  // Inspection: the read takes the L1 slot of its cycle t and is answered in t + 2; a fetch
  // lookup of t moves to t + 1, one of t + 1 is not moved
  task dbg_timing();
    int unsigned s;
    int unsigned r;
    s = set0 + 3;
    r = set0 + 7;
    bus(0, 2, 1000, 0);
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(fl(0, s, 0), 0, "T0 into way 0");
    expect_fetch(fl(1, s, 1), 0, "T1 into way 1");
    expect_fetch(fl(0, r, 0), 0, "T0 of the inspected set into way 0");
    expect_fetch(fl(1, r, 1), 0, "T1 of the inspected set into way 1");
    // the reads inspect set r, the hits are of set s: the hits' LRU updates do not meet the
    // reads (the page does not say in which cycle a read samples the LRU bit)
    env.dbg_strict = 1'b1;
    // a read alone
    for (int k = 0; k < 4; k++) begin
      env.dbg_read(k % 2, r, k);
      env.idle(3);
    end
    // a read and a hit in the same cycle t: the hit answers in t + 2
    timed_hit(fl(0, s, 2), 2, "hit in the cycle of an inspection read", 1'b1, 1, r);
    env.idle(3);
    // a read in t, a hit in t + 1: the hit answers in t + 2
    env.dbg_read(0, r, 3);
    timed_hit(fl(1, s, 1), 1, "hit in the cycle after an inspection read");
    env.idle(3);
    // a stream of hits, a read with the second: the second and every later hit of the stream
    // answer two cycles after their request (one slot lost, one lookup per cycle)
    timed_hit(fl(0, s, 1), 1, "stream: first hit");
    timed_hit(fl(1, s, 2), 2, "stream: hit with an inspection read", 1'b1, 0, r);
    timed_hit(fl(0, s, 3), 2, "stream: third hit");
    timed_hit(fl(1, s, 0), 2, "stream: fourth hit");
    env.drain();
    env.idle(3);
    env.dbg_strict = 1'b0;
  endtask

  // -----------------------------------------------------------------------------------------------
  // odicpf of an absent line written in w: probe in w + 1, decision in w + 2, the burst on
  // fill_req_o in w + 3 (registered like a demand miss); PFBUSY reads 1 from the write
  task pf_timing();
    bit [31:0]   v;
    int unsigned w;
    fl_t         p;
    bus(0, 0, 1000, 0);
    ctl(1, 0, 1, 2'b11, 2'b00);
    for (int k = 0; k < 3; k++) begin
      p = fl(2 + k, set0 + 2 + 3 * k, k + 1);
      env.takes.delete();
      env.csr_write(CSR_ICPF, {p, 3'b0});
      w = env.cyc;
      env.csr_read(CSR_ICCTL, v);
      if (!v[CTL_PFBUSY]) err($sformatf("odicpf of an absent line: PFBUSY reads 0 in w + 1"));
      env.csr_read(CSR_ICCTL, v);
      if (!v[CTL_PFBUSY]) err($sformatf("odicpf of an absent line: PFBUSY reads 0 in w + 2"));
      wait_take(20);
      if (env.takes.size() == 0) begin
        err("odicpf of an absent line: no burst within 20 cycles");
      end else begin
        if (env.takes[0].addr != p || !env.takes[0].burst)
          err($sformatf("odicpf: fill request %h burst %0d, expected %h burst 1",
                        {env.takes[0].addr, 3'b0}, env.takes[0].burst, {p, 3'b0}));
        if (env.takes[0].fv != w + 3)
          err($sformatf("odicpf: burst valid on fill_req_o in w + %0d, the page gives w + 3",
                        env.takes[0].fv - w));
      end
      env.quiesce();
      expect_fetch({p[31:5], 2'(k)}, 1, "line prefetched by odicpf");
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // PFBUSY reads 1 until the BIU takes the burst: with fill_ready_i low odicctl reads PFBUSY
  // and FILLBUSY while the burst waits; a second odicpf while the first burst waits on
  // fill_req_o follows it (the burst is held until taken); a second odicpf while PFBUSY with
  // the first waiting for a buffer replaces the pending address: one burst, for the second
  task pf_busy();
    bit [31:0]   v;
    bit [31:0]   x;
    bit          seen;
    fl_t         p1;
    fl_t         p2;
    fl_t         a;
    fl_t         b;
    bus(0, 0, 0, 0);
    ctl(1, 0, 1, 2'b11, 2'b00);
    p1 = fl(2, set0 + 2, 3);
    env.takes.delete();
    env.csr_write(CSR_ICPF, {p1, 3'b0});
    seen = 1'b0;
    for (int k = 1; k <= 12; k++) begin
      env.csr_read(CSR_ICCTL, v);
      if (!v[CTL_PFBUSY])
        err($sformatf("PFBUSY reads 0 in w + %0d, the BIU has not taken the burst (%h)", k, v));
      if (env.vif.fill_valid === 1'b1) begin
        seen = 1'b1;
        x = env.model.ctl_value(1'b1, 1'b1);
        if (v != x) err($sformatf("odicctl %h while the burst waits on fill_req_o, expected %h",
                                  v, x));
      end
    end
    if (!seen) err("odicpf of an absent line: no burst on fill_req_o within 12 cycles");
    bus(0, 0, 1000, 0);
    env.quiesce();
    if (env.takes.size() != 1 || env.takes[0].addr != p1 || !env.takes[0].burst)
      err($sformatf("odicpf: %0d fill requests, expected one burst for %h", env.takes.size(),
                    {p1, 3'b0}));
    expect_fetch({p1[31:5], 2'd0}, 1, "line prefetched by odicpf");
    // a second odicpf while the first burst waits on fill_req_o: held, the second follows it
    p1 = fl(5, set0 + 20, 1);
    p2 = fl(6, set0 + 22, 2);
    bus(0, 0, 0, 0);
    env.takes.delete();
    env.csr_write(CSR_ICPF, {p1, 3'b0});
    env.idle(5);
    if (env.vif.fill_valid !== 1'b1 || env.vif.fill_addr != p1)
      err("odicpf with fill_ready_i low: the burst is not on fill_req_o in w + 5");
    env.csr_write(CSR_ICPF, {p2, 3'b0});
    for (int k = 1; k <= 8; k++) begin
      env.csr_read(CSR_ICCTL, v);
      if (!v[CTL_PFBUSY]) err($sformatf("second odicpf: PFBUSY reads 0 in w + %0d", k));
    end
    bus(0, 0, 1000, 0);
    env.quiesce();
    if (env.takes.size() != 2 || env.takes[0].addr != p1 || env.takes[1].addr != p2 ||
        !env.takes[0].burst || !env.takes[1].burst)
      err($sformatf("second odicpf after a burst on fill_req_o: %0d fill requests, %s",
                    env.takes.size(), "expected the held burst, then the second address's"));
    expect_fetch({p1[31:5], 2'd3}, 1, "line of the held odicpf burst");
    expect_fetch({p2[31:5], 2'd3}, 1, "line of the second odicpf");
    // both fill buffers busy with two demand misses (the second after a redirect), then two
    // odicpf writes: the second replaces the pending address
    bus(30, 30, 1000, 0);
    a  = fl(0, set0 + 6, 0);
    b  = fl(1, set0 + 9, 1);
    p1 = fl(3, set0 + 12, 2);
    p2 = fl(4, set0 + 15, 1);
    env.issue(a, 1'b0);
    wait_take(20);
    env.takes.delete();
    env.issue(b, 1'b0, 1'b1);
    wait_take(20);
    if (env.takes.size() == 0) err("the second demand burst was not taken");
    env.takes.delete();
    env.csr_write(CSR_ICPF, {p1, 3'b0});
    env.csr_read(CSR_ICCTL, v);
    if (!v[CTL_PFBUSY]) err("odicpf with both buffers busy: PFBUSY reads 0 in w + 1");
    env.csr_write(CSR_ICPF, {p2, 3'b0});
    // the model queued a burst for each write: the first is replaced
    begin
      int i;
      i = -1;
      foreach (env.model.xfill[k]) if (env.model.xfill[k].addr == p1) i = k;
      if (i >= 0) begin
        env.model.xfill.delete(i);
        env.model.n_pf_lo--;
        env.model.n_pf_hi--;
      end
    end
    env.csr_read(CSR_ICCTL, v);
    if (!v[CTL_PFBUSY]) err("second odicpf with both buffers busy: PFBUSY reads 0 in w + 1");
    if (env.takes.size() != 0)
      err("odicpf: a burst issued while both fill buffers were busy");
    env.drain();
    env.quiesce();
    if (env.takes.size() != 1 || env.takes[0].addr != p2 || !env.takes[0].burst)
      err($sformatf("two odicpf writes while PFBUSY: %0d fill requests, expected one burst %s",
                    env.takes.size(), $sformatf("for the second address %h", {p2, 3'b0})));
    expect_fetch({p2[31:5], 2'd0}, 1, "line of the second odicpf");
    expect_fetch({p1[31:5], 2'd0}, 0, "line of the replaced odicpf");
  endtask

  // -----------------------------------------------------------------------------------------------
  // A bypass single read not yet taken is withdrawn in a kill cycle (doc/icache.rst, Interfaces:
  // a burst is held until taken, a single read not yet taken is withdrawn in a kill cycle, as the
  // line-request interface allows). The BIU not ready: the read of X, valid from t + 1 and held
  // until the kill, is not on fill_req_o in the kill cycle t + d and is never taken; a request Y
  // of the kill cycle (odd d) has its own single read from t + d + 1 and is answered with its
  // data; no beat and no response for X. The BIU ready: X is taken in t + 1 unless the kill is
  // in t + 1; after the take the kill drops X's beat (no response) and Y is answered.
  task byp_kill();
    fl_t         x;
    fl_t         y;
    int unsigned t;
    int unsigned k;
    bit          nreq;
    bit          xt;
    ctl(0, 0, 1, 2'b11, 2'b00);
    for (int d = 1; d <= 8; d++) begin
      x    = fl(d % 3, set0 + d, d % 4);
      y    = fl(3, set0 + d + 10, (d + 1) % 4);
      nreq = d[0];
      bus(0, 2, 0, 0);
      env.takes.delete();
      env.issue(x, 1'b0);
      t = env.cyc;
      for (int i = 1; i < d; i++) begin
        env.tick();
        if (env.vif.fill_valid !== 1'b1 || env.vif.fill_addr != x || env.vif.fill_burst !== 1'b0)
          err($sformatf("kill in t + %0d: the single read of %h not on fill_req_o in t + %0d", d,
                        {x, 3'b0}, i));
      end
      if (nreq) begin
        env.issue(y, 1'b0, 1'b1);
      end else begin
        env.n_kill = 1'b1;
        env.tick();
      end
      k = env.cyc;
      if (env.vif.fill_valid === 1'b1)
        err($sformatf("kill in t + %0d: fill_req_o valid (%h burst %0d) in the kill cycle, %s", d,
                      {env.vif.fill_addr, 3'b0}, env.vif.fill_burst,
                      "the single read not taken is withdrawn"));
      for (int i = 1; i <= 3; i++) begin
        env.tick();
        if (nreq && (env.vif.fill_valid !== 1'b1 || env.vif.fill_addr != y ||
                     env.vif.fill_burst !== 1'b0))
          err($sformatf("kill in t + %0d: the single read of Y %h not on fill_req_o in k + %0d",
                        d, {y, 3'b0}, i));
        if (!nreq && env.vif.fill_valid === 1'b1)
          err($sformatf("kill in t + %0d: fill_req_o valid (%h) in k + %0d, no request is live",
                        d, {env.vif.fill_addr, 3'b0}, i));
      end
      bus(0, 2, 1000, 0);
      env.drain();
      env.quiesce();
      foreach (env.takes[i])
        if (env.takes[i].addr == x)
          err($sformatf("kill in t + %0d: the withdrawn single read of %h taken in cycle %0d", d,
                        {x, 3'b0}, env.takes[i].take));
      if (nreq && (env.takes.size() != 1 || env.takes[0].addr != y || env.takes[0].burst ||
                   env.takes[0].fv != k + 1))
        err($sformatf("kill in t + %0d with Y: %0d fill requests, expected Y's single read %s", d,
                      env.takes.size(), "valid from the cycle after the kill"));
      if (!nreq && env.takes.size() != 0)
        err($sformatf("kill in t + %0d: %0d fill requests, expected none", d, env.takes.size()));
    end
    for (int d = 1; d <= 5; d++) begin
      x    = fl(d % 3, set0 + d + 20, d % 4);
      y    = fl(4, set0 + d, (d + 2) % 4);
      nreq = d[0];
      bus(2, 2, 1000, 0);
      env.takes.delete();
      env.issue(x, 1'b0);
      t = env.cyc;
      env.idle(d - 1);
      if (nreq) begin
        env.issue(y, 1'b0, 1'b1);
      end else begin
        env.n_kill = 1'b1;
        env.tick();
      end
      k = env.cyc;
      env.drain();
      env.quiesce();
      xt = 1'b0;
      foreach (env.takes[i]) if (env.takes[i].addr == x) xt = 1'b1;
      if (d == 1 && xt)
        err("BIU ready, kill in t + 1: the single read of X taken in the kill cycle (withdrawn)");
      if (d > 1 && (env.takes.size() == 0 || env.takes[0].addr != x || env.takes[0].fv != t + 1))
        err($sformatf("BIU ready, kill in t + %0d: X's single read not taken in t + 1", d));
      if (nreq && (env.takes.size() == 0 || env.takes[env.takes.size()-1].addr != y ||
                   env.takes[env.takes.size()-1].fv != k + 1))
        err($sformatf("BIU ready, kill in t + %0d: Y's single read not valid in k + 1", d));
    end
    ctl(1, 0, 1, 2'b11, 2'b00);
  endtask

  // -----------------------------------------------------------------------------------------------
  // A single read and a waiting prefetch burst on fill_req_o (doc/icache.rst, Interfaces and
  // Maintenance operations): both fill buffers busy with demand bursts, odicpf of P waits for a
  // buffer (PFBUSY), a single read of X (in the non-cacheable window) waits on fill_req_o, the
  // BIU not ready.
  // Kill: a kill while both buffers are busy: X is not on fill_req_o in the kill cycle; the
  // buffers free and P's burst is registered and shown; the first request the BIU takes is P's
  // burst, X is never taken nor answered; P then hits.
  // Hand-over: the same set-up without a kill: when a buffer frees, P's burst is registered at
  // once and takes the port from X (a burst registered in cycle n is valid in n + 1); the BIU
  // takes P first, then X's single read, and X is answered.
  task byp_kill_burst();
    fl_t a[2];
    fl_t b[2];
    fl_t p[2];
    fl_t x;
    int  n;
    a[0] = fl(0, set0 + 6, 0);
    b[0] = fl(1, set0 + 9, 1);
    p[0] = fl(3, set0 + 12, 2);
    a[1] = fl(0, set0 + 7, 0);
    b[1] = fl(1, set0 + 10, 1);
    p[1] = fl(3, set0 + 13, 2);
    x    = fl(2, set0 + 17, 1);
    bus(0, 2, 1000, 0);
    env.csr_write(CSR_ICNCB, {x[31:5], 5'b00001});
    env.csr_write(CSR_ICNCM, 32'hFFFF_FFE0);
    ctl(1, 0, 1, 2'b11, 2'b00);
    for (int k = 0; k < 2; k++) byp_burst_case(k == 0, a[k], b[k], p[k], x);
    expect_fetch(p[0], 1, "P prefetched by odicpf (kill)");
    expect_fetch(p[1], 1, "P prefetched by odicpf (hand-over)");
    for (int k = 0; k < 2; k++) begin
      expect_fetch(a[k], 1, "A filled after its redirect");
      expect_fetch(b[k], 1, "B filled after the refetch");
    end
    // X after the kill: its own single read (the environment checks its timing)
    env.fetch(x, 1'b0, n);
    env.csr_write(CSR_ICNCB, 32'd0);
    env.idle(1);
  endtask

  // One case of byp_kill_burst: kill (1) or hand-over (0)
  task byp_burst_case(bit kill, fl_t a, fl_t b, fl_t p, fl_t x);
    string       c;
    bit   [31:0] v;
    int unsigned k;
    int unsigned f;
    int unsigned nw;
    int unsigned ny;
    c  = kill ? "kill" : "hand-over";
    nw = env.bus.n_withdrawn;
    ny = env.bus.n_yield;
    bus(30, 30, 1000, 0);
    env.takes.delete();
    env.issue(a, 1'b0);
    wait_take(20);
    env.issue(b, 1'b0, 1'b1);
    for (int i = 0; i < 20 && env.takes.size() < 2; i++) env.tick();
    if (env.takes.size() != 2) err($sformatf("%s: the demand bursts of A and B not both taken", c));
    // odicpf of P in w, the refetch kill in w + 1 empties the queue; no buffer is free
    env.csr_write(CSR_ICPF, {p, 3'b0});
    env.tick();
    bus(30, 30, 0, 0);
    env.takes.delete();
    env.issue(x, 1'b0);
    env.idle(2);
    if (env.vif.fill_valid !== 1'b1 || env.vif.fill_addr != x || env.vif.fill_burst !== 1'b0)
      err($sformatf("%s: the single read of X %h is not on fill_req_o", c, {x, 3'b0}));
    env.csr_read(CSR_ICCTL, v);
    if (!v[CTL_PFBUSY]) err($sformatf("%s: PFBUSY reads 0 while P waits for a buffer", c));
    if (kill) begin
      // the set-up: the bursts of A and B are still receiving their beats (the kill comes
      // before a buffer is free)
      if (env.bus.q.size() != 2)
        err($sformatf("kill: %0d bursts in flight at the kill, the set-up needs 2",
                      env.bus.q.size()));
      if (env.vif.fill_valid !== 1'b1 || env.vif.fill_addr != x || env.vif.fill_burst !== 1'b0)
        err("kill: the single read of X is not held on fill_req_o before the kill");
      env.n_kill = 1'b1;
      env.tick();
      k = env.cyc;
      if (env.vif.fill_valid === 1'b1 && env.vif.fill_addr == x && env.vif.fill_burst === 1'b0)
        err("kill: the single read of X on fill_req_o in the kill cycle: not withdrawn");
    end
    // the beats of A and B arrive, their buffers complete, are written and freed; P's burst is
    // registered as soon as one is free and shown in the next cycle
    for (int i = 0; i < 300 && !env.bus.idle(); i++) env.tick();
    f = 0;
    for (int i = 0; i < 40 && f == 0; i++) begin
      if (env.vif.fill_valid === 1'b1 && env.vif.fill_addr == p && env.vif.fill_burst === 1'b1)
        f = env.cyc;
      else env.tick();
    end
    if (f == 0) err($sformatf("%s: the burst of P %h not on fill_req_o within 40 cycles of %s", c,
                              {p, 3'b0}, "the last beat of A and B"));
    env.csr_read(CSR_ICCTL, v);
    if (!v[CTL_PFBUSY]) err($sformatf("%s: PFBUSY reads 0 before the burst of P is taken", c));
    if (env.takes.size() != 0) err($sformatf("%s: a fill request taken with the BIU not ready", c));
    bus(0, 2, 1000, 0);
    wait_take(20);
    if (env.takes.size() == 0 || env.takes[0].addr != p || !env.takes[0].burst)
      err($sformatf("%s: the first fill request taken is not the burst of P %h (%s)", c,
                    {p, 3'b0}, env.takes.size() == 0 ? "none" :
                    $sformatf("%h burst %0d", {env.takes[0].addr, 3'b0}, env.takes[0].burst)));
    env.drain();
    env.quiesce();
    // the monitor's count: one withdrawal in the kill cycle, or one hand-over to P's burst
    if (env.bus.n_withdrawn - nw != (kill ? 1 : 0) || env.bus.n_yield - ny != (kill ? 0 : 1))
      err($sformatf("%s: %0d single reads withdrawn and %0d handed over to a burst", c,
                    env.bus.n_withdrawn - nw, env.bus.n_yield - ny));
    if (kill) begin
      foreach (env.takes[i])
        if (env.takes[i].addr == x)
          err($sformatf("kill: the withdrawn single read of X taken in cycle %0d (kill in %0d)",
                        env.takes[i].take, k));
    end else begin
      if (env.takes.size() != 2 || env.takes[1].addr != x || env.takes[1].burst)
        err($sformatf("hand-over: %0d fill requests taken, expected P's burst then X's single %s",
                      env.takes.size(), "read"));
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Two inspection reads in consecutive cycles, each answered with its own position (way 0
  // set 200 line 3, then way 1 set 200 line 0; set 200 modulo the sets in sensor-hub)
  task dbg_b2b();
    int unsigned s;
    s = 200 % Sets;
    bus(0, 2, 1000, 0);
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(fl(0, s, 3), 0, "T0 into way 0");
    expect_fetch(fl(1, s, 0), 0, "T1 into way 1");
    env.dbg_read(0, s, 3);
    env.dbg_read(1, s, 0);
    env.idle(4);
    env.dbg_read(1, s, 0);
    env.dbg_read(0, s, 3);
    env.idle(4);
    env.dbg_set(s, 1'b1);
    for (int k = 0; k < 8; k++) env.dbg_read(k % 2, s, 3 - k % 4);
    env.idle(4);
    if (env.n_dbg_rsp != 20) err($sformatf("%0d inspection answers, expected 20", env.n_dbg_rsp));
  endtask

  // -----------------------------------------------------------------------------------------------
  // A (way 0) and B (way 1) of one set written with tag parity errors (PCHK 0 while they are
  // filled, so no lookup sees them), then PCHK 1 and a request of A: two events in one lookup,
  // both lines cleared, ICPERRCNT 2
  task perr_two();
    bit [31:0] v;
    bit [31:0] pa;
    bit        e;
    fl_t       a;
    fl_t       b;
    int unsigned s;
    s = set0 + 2;
    a = fl(0, s, 1);
    b = fl(1, s, 2);
    bus(0, 3, 1000, 0);
    ctl(1, 0, 0, 2'b11, 2'b00);
    env.reg_write(REG_ICINJ, 32'h3);
    expect_fetch(a, 0, "A into way 0 with an inverted tag parity");
    env.reg_write(REG_ICINJ, 32'h3);
    expect_fetch(b, 0, "B into way 1 with an inverted tag parity");
    env.dbg_set(s);
    if (env.model.holds(a[31:5]) != 0 || env.model.holds(b[31:5]) != 1)
      err("model: A is not in way 0 and B in way 1");
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(a, 0, "A with both tags of the set in error");
    env.reg_read(REG_ICPERRCNT, v, e);
    if (v != 2) err($sformatf("ICPERRCNT %0d after two events in one lookup, expected 2", v));
    // of several events in one cycle the record keeps way 0's before way 1's: A's
    env.reg_read(REG_ICPREC, v, e);
    env.reg_read(REG_ICPRECADDR, pa, e);
    if (v[2:0] != 3'b011 || pa[31:5] != a[31:5])
      err($sformatf("ICPREC %h ICPRECADDR %h: the tag event of way 0 (%h) expected", v, pa,
                    {a[31:5], 5'b0}));
    env.dbg_set(s);
    expect_fetch(b, 0, "B cleared by the event of the lookup of A");
    expect_fetch(a, 1, "A refetched");
    expect_fetch(b, 1, "B refetched");
  endtask

  // -----------------------------------------------------------------------------------------------
  // PCHK 0: a line with a bad tag parity hits, so the odicpf probe and the next-line prefetch
  // find it present: no burst, one copy
  task pchk_probe();
    fl_t x;
    fl_t wl;
    int unsigned s;
    s  = set0 + 5;
    x  = fl(0, s, 0);
    wl = fl(0, s - 1, 2);
    bus(0, 3, 1000, 0);
    ctl(1, 0, 0, 2'b11, 2'b00);
    env.reg_write(REG_ICINJ, 32'h3);
    expect_fetch(x, 0, "X with an inverted tag parity");
    expect_fetch(x, 1, "PCHK 0: X hits");
    // odicpf of X
    env.takes.delete();
    env.csr_write(CSR_ICPF, {x, 3'b0} + 32'd8);
    env.idle(6);
    env.quiesce();
    if (env.takes.size() != 0)
      err($sformatf("odicpf of a line that hits with PCHK 0: %0d fill requests, expected none",
                    env.takes.size()));
    expect_fetch({x[31:5], 2'd1}, 1, "X after odicpf: one copy");
    env.dbg_set(s);
    // next-line prefetch: a demand miss of the line before X
    ctl(1, 1, 0, 2'b11, 2'b00);
    env.takes.delete();
    expect_fetch(wl, 0, "demand miss of the line before X");
    if (env.takes.size() != 1)
      err($sformatf("demand miss before a line that hits with PCHK 0: %0d fill requests, %s",
                    env.takes.size(), "expected one (no next-line prefetch)"));
    expect_fetch({x[31:5], 2'd2}, 1, "X after the demand miss before it: one copy");
    env.dbg_set(s);
    ctl(1, 0, 1, 2'b11, 2'b00);
  endtask
  // -----------------------------------------------------------------------------------------------
  // The ways of set s that hold line l valid, read through the inspection port (IC_TAG [0] and
  // [31:5]); the IC_TAG words in tw
  task copies(ln_t l, int unsigned s, output int n, output bit [31:0] tw[2]);
    env.dbg_log.delete();
    env.dbg_read(0, s, 0);
    env.idle(2);
    env.dbg_read(1, s, 0);
    env.idle(4);
    n = 0;
    tw = '{32'd0, 32'd0};
    if (env.dbg_log.size() != 2) begin
      err($sformatf("%0d inspection answers for the two ways of set %0d", env.dbg_log.size(), s));
      return;
    end
    foreach (env.dbg_log[i]) begin
      tw[i] = env.dbg_log[i];
      if (env.dbg_log[i][0] && env.dbg_log[i][31:5] == l) n++;
    end
  endtask

  // One copy of line l in set s (inspection), with the situation named in what
  task one_copy(ln_t l, int unsigned s, string what);
    int        n;
    bit [31:0] tw[2];
    string     m;
    copies(l, s, n, tw);
    if (n != 1) begin
      m = $sformatf("%s: line %h valid in %0d ways (IC_TAG way 0 %h, way 1 %h), expected one",
                    what, {l, 5'b0}, n, tw[0], tw[1]);
      err(m);
      // shown at once as well: a design assertion may stop the run before the report
      $display("NOTE cycle %0d: %s", env.cyc, m);
    end
  endtask

  // The parity event of a probe that cleared the copy of line l in way 0 (tag): ICPERRCNT 1,
  // ICPREC tag way 0, ICPRECADDR l (the record was clear)
  task probe_event(ln_t l, string what);
    bit [31:0] v;
    bit [31:0] pa;
    bit        e;
    env.reg_read(REG_ICPERRCNT, v, e);
    if (v != 1)
      err($sformatf("%s: ICPERRCNT %0d, expected 1 (%s)", what, v,
                    "the bad copy cleared with its parity event, as a lookup clears it"));
    env.reg_read(REG_ICPREC, v, e);
    env.reg_read(REG_ICPRECADDR, pa, e);
    if (v[2:0] != 3'b011 || pa[31:5] != l)
      err($sformatf("%s: ICPREC %h ICPRECADDR %h, expected the tag event of way 0 (%h)", what, v,
                    pa, {l, 5'b0}));
  endtask

  // -----------------------------------------------------------------------------------------------
  // odicpf of a line whose only copy fails its tag parity, PCHK set (doc/icache.rst,
  // Maintenance operations, Parity errors, Replacement): odicctl 0x35, ICINJ arms a tag error,
  // A (set 0x3A) misses and fills into way 0 with the bad tag parity; odicpf of A: the copy is
  // absent for the probe (one burst) and is cleared with its parity event as a lookup clears it,
  // so A is in one way; then odicctl 0x31 (PCHK clear) and a request of A: a hit of one way (no
  // a_one_way_a), and again with PCHK set
  task pchk_pf_dup();
    int unsigned s;
    int          n;
    bit [31:0]   tw[2];
    fl_t         a;
    s = 'h3A;
    a = fl(0, s, 1);
    bus(0, 3, 1000, 0);
    env.csr_write(CSR_ICCTL, 32'h35);
    env.idle(1);
    env.reg_write(REG_ICINJ, 32'h3);
    expect_fetch(a, 0, "A misses and fills with an inverted tag parity");
    if (env.model.holds(a[31:5]) != 0) err("model: A is not in way 0");
    copies(a[31:5], s, n, tw);
    if (n != 1 || !tw[0][0] || !tw[0][3])
      err($sformatf("A filled: IC_TAG way 0 %h, way 1 %h; expected A in way 0 only, %s", tw[0],
                    tw[1], "tag parity error set"));
    env.takes.delete();
    env.csr_write(CSR_ICPF, {a, 3'b0} + 32'd4);
    env.idle(4);
    env.quiesce();
    if (env.takes.size() != 1 || env.takes[0].addr != {a[31:5], 2'd1} || !env.takes[0].burst)
      err($sformatf("odicpf of A whose copy fails its tag parity: %0d fill requests, %s",
                    env.takes.size(), "expected one burst (critical fetch line 1)"));
    one_copy(a[31:5], s, "after odicpf of A");
    probe_event(a[31:5], "odicpf of A");
    ctl(1, 0, 0, 2'b11, 2'b00);
    expect_fetch(a, 1, "A with PCHK clear");
    one_copy(a[31:5], s, "after the request of A with PCHK clear");
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch({a[31:5], 2'd2}, 1, "A with PCHK set again");
    one_copy(a[31:5], s, "after the request of A with PCHK set again");
  endtask

  // -----------------------------------------------------------------------------------------------
  // The next-line prefetch of a line whose only copy fails its tag parity, PCHK set
  // (doc/icache.rst, Next-line prefetch, Parity errors): A (set 0x3A) filled into way 0 with an
  // inverted tag parity (PFEN 0), then PFEN and a demand miss of X, the line before A: A counts
  // as missing (the prefetch burst of A, critical fetch line 0) and its bad copy is cleared with
  // its parity event, so A is in one way; then PCHK clear and a request of A: a hit of one way
  task pchk_nl_dup();
    int unsigned s;
    int          n;
    bit [31:0]   tw[2];
    fl_t         a;
    fl_t         x;
    s = 'h3A;
    a = fl(0, s, 3);
    x = fl(0, s - 1, 2);
    bus(0, 3, 1000, 0);
    env.csr_write(CSR_ICCTL, 32'h35);
    env.idle(1);
    env.reg_write(REG_ICINJ, 32'h3);
    expect_fetch(a, 0, "A misses and fills with an inverted tag parity");
    if (env.model.holds(a[31:5]) != 0) err("model: A is not in way 0");
    copies(a[31:5], s, n, tw);
    if (n != 1 || !tw[0][0] || !tw[0][3])
      err($sformatf("A filled: IC_TAG way 0 %h, way 1 %h; expected A in way 0 only, %s", tw[0],
                    tw[1], "tag parity error set"));
    env.csr_write(CSR_ICCTL, 32'h37);
    env.idle(1);
    env.takes.delete();
    expect_fetch(x, 0, "demand miss of X, the line before A");
    if (env.takes.size() != 2 || env.takes[0].addr != x || !env.takes[1].burst ||
        env.takes[1].addr != {a[31:5], 2'd0})
      err($sformatf("demand miss of X before A with a bad tag copy: %0d fill requests, %s",
                    env.takes.size(), "expected X's burst and the prefetch burst of A"));
    one_copy(a[31:5], s, "after the next-line prefetch of A");
    probe_event(a[31:5], "next-line prefetch of A");
    ctl(1, 0, 0, 2'b11, 2'b00);
    expect_fetch({a[31:5], 2'd1}, 1, "A with PCHK clear");
    one_copy(a[31:5], s, "after the request of A with PCHK clear");
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(a, 1, "A with PCHK set again");
    one_copy(a[31:5], s, "after the request of A with PCHK set again");
  endtask

  // -----------------------------------------------------------------------------------------------
  // Next-line prefetch (doc/icache.rst, Next-line prefetch): a demand miss of X issues the burst
  // for X + 1 in the next cycle only when, besides the other conditions, no fill buffer holds
  // X + 1 and a second buffer is free; the page gives no later issue, so a prefetch not decided
  // with the miss is never issued. X + 1 is in X's 4 KB page, cacheable, with both ways
  // candidates in all the cases below.

  // Watch fill_req_o for a burst of line l from the next cycle; pf0: the prefetch events so far
  task nl_watch(ln_t l, output int unsigned pf0);
    env.fw_on     = 1'b1;
    env.fw_line   = l;
    env.fw_cycles = 0;
    pf0           = env.evt_cnt[EVT_PF];
  endtask

  // X requested in t with no prefetch allowed: the cache idle and 40 cycles more, then no burst
  // for X + 1 was on fill_req_o, no prefetch event, and the only fill request taken since the
  // watch began is X's demand burst, valid in t + 2 (Miss sequence)
  task nl_none(string what, fl_t x, int unsigned t, int unsigned pf0);
    string m;
    env.drain();
    env.quiesce();
    env.idle(40);
    env.quiesce();
    env.fw_on = 1'b0;
    if (env.fw_cycles != 0)
      err($sformatf("%s: a burst for X + 1 %h on fill_req_o in %0d cycles from cycle %0d %s %0d",
                    what, {env.fw_line, 5'b0}, env.fw_cycles, env.fw_first,
                    "(none expected, now or later), X requested in", t));
    if (env.evt_cnt[EVT_PF] != pf0)
      err($sformatf("%s: %0d prefetch events, expected none", what, env.evt_cnt[EVT_PF] - pf0));
    m = "";
    foreach (env.takes[i])
      m = {m, $sformatf(" %h/b%0d/v%0d", {env.takes[i].addr, 3'b0}, env.takes[i].burst,
                        env.takes[i].fv)};
    if (env.takes.size() != 1 || env.takes[0].addr != x || !env.takes[0].burst)
      err($sformatf("%s: fill requests taken (address/burst/valid cycle):%s; %s %h only", what, m,
                    "expected the demand burst of X", {x, 3'b0}));
    else if (env.takes[0].fv != t + 2)
      err($sformatf("%s: X's burst valid in t + %0d, the page gives t + 2", what,
                    env.takes[0].fv - t));
  endtask

  // The one fill request taken so far is a burst for fetch line a
  task nl_setup(fl_t a, string what);
    if (env.takes.size() != 1 || env.takes[0].addr != a || !env.takes[0].burst)
      err($sformatf("%s: %0d fill requests taken, expected one burst for %h", what,
                    env.takes.size(), {a, 3'b0}));
  endtask

  // Condition "a second buffer is free": an earlier demand miss of Y still filling (latency 30;
  // Y + 1 cached, so Y's miss busies one buffer only), then a demand miss of X with X + 1
  // absent: X takes the other buffer, no burst for X + 1 in the next cycle nor when a buffer
  // frees. Case 0: X with the redirect away from Y (kill in X's cycle), Y's burst just taken.
  // Case 1: X in the cycle after Y's critical beat answered Y (three beats of Y to come).
  task nlpf_busy();
    fl_t         x;
    fl_t         y;
    int unsigned t;
    int unsigned pf0;
    string       c;
    bus(30, 30, 1000, 0);
    ctl(1, 1, 1, 2'b11, 2'b00);
    for (int k = 0; k < 2; k++) begin
      c = (k == 0) ? "busy, redirect" : "busy, after Y's answer";
      y = fl(2 * k, set0 + 1 + 8 * k, 2);
      x = fl(2 * k + 1, set0 + 5 + 8 * k, 1 + 2 * k);
      expect_fetch({y[31:5] + 27'd1, 2'd0}, 0, "the line after Y");
      env.takes.delete();
      env.issue(y, 1'b0);
      if (k == 0) wait_take(20);
      else env.drain();
      nl_setup(y, $sformatf("%s: Y's miss", c));
      env.takes.delete();
      nl_watch(x[31:5] + 27'd1, pf0);
      env.issue(x, 1'b0, k == 0);
      t = env.cyc;
      nl_none(c, x, t, pf0);
      expect_fetch({x[31:5], 2'd0}, 1, $sformatf("%s: X filled", c));
      expect_fetch({y[31:5], 2'd3}, 1, $sformatf("%s: Y filled", c));
      expect_fetch({x[31:5] + 27'd1, 2'd2}, 0, $sformatf("%s: X + 1 not prefetched", c));
    end
  endtask

  // Condition "no fill buffer holds it": X + 1 in a fill buffer (latency 30), then a demand miss
  // of X: no second burst for X + 1, now or later. Case 0: a demand miss of X + 1 (X + 2
  // cached, so it busies one buffer only), X with the redirect away from it. Case 1: X in the
  // cycle after X + 1's critical beat answered it. Case 2: X + 1 in a buffer by odicpf.
  task nlpf_held();
    fl_t         x;
    fl_t         n;
    int unsigned t;
    int unsigned pf0;
    string       c;
    bus(30, 30, 1000, 0);
    ctl(1, 1, 1, 2'b11, 2'b00);
    for (int k = 0; k < 3; k++) begin
      c = (k == 0) ? "held, redirect" : ((k == 1) ? "held, after X + 1's answer" : "held, odicpf");
      x = fl(k, set0 + 1 + 8 * k, k + 1);
      n = {x[31:5] + 27'd1, 2'(k)};
      if (k < 2) begin
        expect_fetch({x[31:5] + 27'd2, 2'd0}, 0, "the line after X + 1");
        env.takes.delete();
        env.issue(n, 1'b0);
        if (k == 0) wait_take(20);
        else env.drain();
      end else begin
        env.takes.delete();
        env.csr_write(CSR_ICPF, {n, 3'b0});
        wait_take(20);
        env.idle(2);
      end
      nl_setup(n, $sformatf("%s: the burst of X + 1", c));
      env.takes.delete();
      nl_watch(n[31:5], pf0);
      env.issue(x, 1'b0, k == 0);
      t = env.cyc;
      nl_none(c, x, t, pf0);
      expect_fetch({x[31:5], 2'd3}, 1, $sformatf("%s: X filled", c));
      expect_fetch({n[31:5], 2'd3}, 1, $sformatf("%s: X + 1 filled by its own burst", c));
    end
  endtask

  // Both conditions hold (no buffer busy, X + 1 absent): X's demand burst valid in t + 2 and the
  // burst for X + 1 (critical fetch line 0) in the next cycle, the BIU ready; one prefetch
  // event; X + 1 then hits. Every critical fetch line of X, at latency 0 and 30.
  task nlpf_free();
    fl_t         x;
    int          lat;
    int unsigned pf0;
    string       c;
    ctl(1, 1, 1, 2'b11, 2'b00);
    for (int k = 0; k < 4; k++) begin
      c = $sformatf("free, fetch line %0d", k);
      bus(k[0] ? 30 : 0, k[0] ? 30 : 0, 1000, 0);
      x   = fl(k, set0 + 1 + 4 * k, k);
      pf0 = env.evt_cnt[EVT_PF];
      env.fetch(x, 1'b0, lat);
      if (env.takes.size() != 2 || env.takes[0].addr != x || !env.takes[0].burst ||
          env.takes[1].addr != {x[31:5] + 27'd1, 2'd0} || !env.takes[1].burst)
        err($sformatf("%s: %0d fill requests taken, expected X's burst and the burst of %h", c,
                      env.takes.size(), {x[31:5] + 27'd1, 5'b0}));
      else if (env.takes[1].fv != env.takes[0].fv + 1)
        err($sformatf("%s: the burst of X + 1 valid %0d cycles after X's, the page gives 1", c,
                      env.takes[1].fv - env.takes[0].fv));
      if (env.evt_cnt[EVT_PF] != pf0 + 1)
        err($sformatf("%s: %0d prefetch events, expected 1", c, env.evt_cnt[EVT_PF] - pf0));
      expect_fetch({x[31:5] + 27'd1, 2'(3 - k)}, 1, $sformatf("%s: X + 1 prefetched", c));
    end
  endtask
  // -----------------------------------------------------------------------------------------------
  // odicinvl of a line that a fill buffer holds in part (doc/icache.rst, Maintenance operations
  // and their order with fetch: no fetch request is answered from state older than the
  // operation; Line-fill buffers: an invalidate of the line sets noalloc in a buffer holding it,
  // which then answers no lookup; a request for its line misses and takes another buffer).
  // A miss of A whose critical beat has arrived (A answered) and whose other three beats the
  // slave holds back; A's code rewritten; odicinvl of A in w; kill and a request of A in w + 1,
  // with the slot of w + 1 taken first by
  //   * a debug inspection read in w + 1 (of a set the seed does not use), or
  //   * the fill write of a complete buffer B that debug reads have kept from the slot since
  //     its last beat, w + 1 at 5 to 12 cycles after that beat (at eight cycles of waiting the
  //     write is raised to priority 1, ahead of the invalidate).
  // The only source of A's new code is a new burst, which the slave answers after the held
  // beats (one ID, in order): A must not be answered while they are held (12 cycles), and once
  // they are released it is answered with the new code (a miss and a refill; the scoreboard
  // compares the data with the rewritten memory) and a burst for A was issued after w.
  task invl_lfb();
    ctl(1, 0, 1, 2'b11, 2'b00);
    bus(2, 2, 1000, 0);
    invl_lfb_case(0, 0);
    for (int m = 5; m <= 12; m++) invl_lfb_case(1, m);
  endtask

  // fw = 0: a debug read in w + 1; fw = 1: B's fill write, w + 1 at m cycles after B's last beat
  task invl_lfb_case(bit fw, int m);
    fl_t         a;
    fl_t         b;
    data_t       old_d;
    int unsigned r;
    int unsigned w;
    int unsigned n0;
    int unsigned dset;
    bit          newb;
    string       c;
    c    = fw ? $sformatf("fill write, w + 1 at %0d cycles after its last beat", m) :
           "debug read in w + 1";
    a    = fl(2 * m + 1, set0 + 2, 1);
    b    = fl(2 * m, set0 + 1, 0);
    dset = set0 + 3;
    env.takes.delete();
    env.bus.hold_line[a[31:5]] = 1'b1;
    if (fw) begin
      // B missed and answered, its other beats held; then A's miss takes the second buffer
      env.bus.hold_line[b[31:5]] = 1'b1;
      env.issue(b, 1'b0);
      env.drain();
      env.issue(a, 1'b0);
      env.idle(4);
      // B's three beats in r .. r + 2, A's critical beat in r + 3; debug reads of another set in
      // every cycle from r to w keep B's fill write from the slot
      env.bus.hold_line.delete(b[31:5]);
      r = env.cyc + 1;
      n0 = env.sb.n_rsp;
      while (env.cyc + 1 < r + 2 + m - 1) begin
        env.n_dbg      = 1'b1;
        env.n_dbg_way  = 1'b0;
        env.n_dbg_set  = 12'(dset);
        env.n_dbg_line = 2'(env.cyc % 4);
        env.tick();
        if (env.sb.n_rsp == n0 + 1 && env.mem.version(a[31:5]) == 0) begin
          old_d = env.mem.read(a);
          env.mem.write_line(a[31:5]);
        end
      end
      if (env.mem.version(a[31:5]) == 0) begin
        err($sformatf("%s: A %h not answered from its critical beat before w", c, {a, 3'b0}));
        old_d = env.mem.read(a);
        env.mem.write_line(a[31:5]);
      end
      // w: odicinvl of A with a debug read in the same cycle
      env.n_dbg      = 1'b1;
      env.n_dbg_way  = 1'b1;
      env.n_dbg_set  = 12'(dset);
      env.n_dbg_line = 2'd0;
      env.csr_write(CSR_ICINVL, {a, 3'b0} + 32'd2);
      w = env.cyc;
      if (w != r + 2 + m - 1)
        err($sformatf("%s: odicinvl in cycle %0d, the seed meant %0d", c, w, r + 2 + m - 1));
    end else begin
      env.issue(a, 1'b0);
      env.drain();
      old_d = env.mem.read(a);
      env.mem.write_line(a[31:5]);
      env.csr_write(CSR_ICINVL, {a, 3'b0} + 32'd2);
      w = env.cyc;
      env.n_dbg      = 1'b1;
      env.n_dbg_way  = 1'b0;
      env.n_dbg_set  = 12'(dset);
      env.n_dbg_line = 2'd2;
    end
    // w + 1: the refetch kill and a new request of A
    n0 = env.sb.n_rsp;
    env.issue(a, 1'b0, 1'b1);
    if (env.cyc != w + 1) err($sformatf("%s: A requested in w + %0d", c, env.cyc - w));
    for (int i = 0; i < 12; i++) begin
      env.tick();
      if (env.sb.n_rsp != n0) begin
        err($sformatf({"%s: A %h requested in w + 1 of odicinvl of A answered in w + %0d while ",
                       "A's new burst is held behind the old beats: from the old copy (data ",
                       "%h, old code %h, new code %h)"}, c, {a, 3'b0},
                      env.sb.last_rsp_cycle - w, env.vif.rsp_data, old_d, env.mem.read(a)));
        break;
      end
    end
    env.bus.hold_line.delete(a[31:5]);
    env.drain();
    env.quiesce();
    newb = 1'b0;
    foreach (env.takes[i])
      if (env.takes[i].burst && env.takes[i].addr[31:5] == a[31:5] && env.takes[i].take > w)
        newb = 1'b1;
    if (!newb) err($sformatf("%s: no burst for A %h after odicinvl of A (a miss)", c, {a, 3'b0}));
    expect_fetch(a, 1, {c, ": A with the new code cached"});
    if (fw) expect_fetch(b, 1, {c, ": B written by its fill"});
  endtask
endclass
