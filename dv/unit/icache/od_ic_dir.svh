// od_ic_dir: the directed scenarios of the instruction-cache unit bench. Each runs against the
// model (every response, fill request and inspection is checked by the environment) and adds
// hand-worked expectations from doc/icache.rst: hit or miss of each step, the timing figures
// (hit in one cycle, miss cost L + 3, bypass L + 3, prefetch request in the cycle after the
// demand's), the replacement and lock rules, maintenance order, the redirect rule, parity and
// refill errors, debug inspection. The figures are printed as "FIGURE name value".
class od_ic_dir extends od_ic_seq;
  function new(od_ic_env env, od_ic_cfg cfg, od_ic_rng rng);
    super.new(env, cfg, rng);
  endfunction

  task run();
    case (cfg.name)
      "regs":     regs();
      "timing":   timing();
      "replace":  replace();
      "lock":     lock();
      "maint":    maint();
      "redirect": redirect();
      "ncwin":    ncwin();
      "parity":   parity();
      "referr":   referr();
      "prefetch": prefetch();
      "dbg":      dbg();
      default:    err($sformatf("no directed scenario %s", cfg.name));
    endcase
    check_end();
  endtask

  // -----------------------------------------------------------------------------------------------
  task regs();
    bit [31:0] v;
    bit        e;
    env.csr_read(CSR_ICCTL, v);
    if (v != ICCTL_RESET) err($sformatf("odicctl reset %h, the page gives %h", v, ICCTL_RESET));
    for (int n = 'h7C8; n <= 'h7CF; n++) begin
      env.csr_read(12'(n), v);
      if (n >= 'h7C9 && n <= 'h7CD && env.csr_hit && v != 0)
        err($sformatf("CSR %h reads %h, expected 0", n, v));
    end
    env.csr_read(12'h7C7, v);
    env.csr_read(12'h300, v);
    env.reg_read(REG_ICINFO, v, e);
    if (v != {4'd0, 4'd5, 4'd0, 4'd2, 16'(Sets)}) err($sformatf("ICINFO %h", v));
    // writable fields, read-only bits ignored
    env.csr_write(CSR_ICCTL, 32'hFFFF_FFFF);
    env.csr_read(CSR_ICCTL, v);
    env.csr_write(CSR_ICNCB, 32'hFFFF_FFFF);
    env.csr_read(CSR_ICNCB, v);
    if (v != 32'hFFFF_FFE1) err($sformatf("odicncb %h after writing all ones", v));
    env.csr_write(CSR_ICNCM, 32'hFFFF_FFFF);
    env.csr_read(CSR_ICNCM, v);
    if (v != 32'hFFFF_FFE0) err($sformatf("odicncm %h after writing all ones", v));
    env.csr_write(CSR_ICNCB, 0);
    env.csr_write(CSR_ICNCM, 0);
    env.csr_write(CSR_ICCTL, ICCTL_RESET);
    // core-local registers: every mapped offset, unmapped offsets answer err
    for (int o = 'h3200; o < 'h3300; o += 4) env.reg_read(32'(o), v, e);
    env.reg_write(REG_ICINJ, 32'h1F);
    env.reg_read(REG_ICINJ, v, e);
    if (v != 32'h1F) err($sformatf("ICINJ %h after writing 1F", v));
    env.reg_write(REG_ICINJ, 32'h0);
    env.reg_write(REG_ICINFO, 32'hFFFF_FFFF);
    env.reg_write(REG_ICPRECADDR, 32'hFFFF_FFFF);
    env.reg_read(REG_ICINFO, v, e);
    env.reg_read(REG_ICPRECADDR, v, e);
    env.reg_write(32'h3280, 32'h1);
  endtask

  // -----------------------------------------------------------------------------------------------
  task timing();
    int   lat;
    fl_t  a;
    fl_t  b;
    fl_t  seq[$];
    bus(0, 0, 1000, 0);
    ctl(1, 0, 1, 2'b11, 2'b00);
    a = fl(0, set0, 1);
    env.fetch(a, 1'b0, lat);
    $display("FIGURE miss_cost_L0 %0d", lat - 1);
    if (lat - 1 != 3) err($sformatf("miss cost at L = 0: %0d cycles, the page gives 3", lat - 1));
    env.fetch(a, 1'b0, lat);
    $display("FIGURE hit_latency %0d", lat);
    if (lat != 1) err($sformatf("hit latency %0d, the page gives 1 (the ITCM's)", lat));
    // the other fetch lines of the line and the next line: then a stream of hits
    for (int j = 0; j < 4; j++) expect_fetch(fl(0, set0, j), 1'b1, "the rest of the line");
    for (int j = 0; j < 4; j++) expect_fetch(fl(0, set0 + 1, j), j != 0, "fill the next line");
    for (int k = 0; k < 16; k++) seq.push_back(fl(0, set0 + (k / 4) % 2, k % 4));
    hit_stream(seq, 1'b0);
    // line pairs: within a line and across the line (tags of set and set + 1 in one lookup)
    seq.delete();
    for (int k = 0; k < 8; k++) seq.push_back(fl(0, set0, k % 4));
    hit_stream(seq, 1'b1);
    // miss cost at L = 7
    bus(7, 7, 1000, 0);
    b = fl(1, set0 + 3, 2);
    env.fetch(b, 1'b0, lat);
    $display("FIGURE miss_cost_L7 %0d", lat - 1);
    if (lat - 1 != 10) err($sformatf("miss cost at L = 7: %0d cycles, the page gives 10", lat - 1));
    // miss of a pair in one line: answered with the second beat
    bus(0, 0, 1000, 0);
    b = fl(2, set0 + 5, 0);
    env.fetch(b, 1'b1, lat);
    if (lat != 5)
      err($sformatf("pair miss in one line answered after %0d cycles, expected 5 (second beat)",
                    lat));
    // bypass (disabled cache, then the non-cacheable window): request to line write L + 3
    ctl(0, 0, 1, 2'b11, 2'b00);
    env.fetch(fl(3, set0, 0), 1'b0, lat);
    $display("FIGURE bypass_L0 %0d", lat);
    if (lat != 3)
      err($sformatf("bypass read at L = 0 answered after %0d cycles, the page gives 3", lat));
    env.fetch(a, 1'b0, lat);
    if (lat != 3)
      err($sformatf("disabled cache: a valid line is read from the bus (%0d cycles, expected 3)",
                    lat));
    ctl(1, 0, 1, 2'b11, 2'b00);
    env.csr_write(CSR_ICNCB, {fl(3, set0, 0), 3'b001});
    env.csr_write(CSR_ICNCM, 32'hFFFF_FFE0);
    env.idle(1);
    bus(4, 4, 1000, 0);
    env.fetch(fl(3, set0, 1), 1'b0, lat);
    if (lat != 7)
      err($sformatf("non-cacheable read at L = 4 answered after %0d cycles, the page gives 7",
                    lat));
    env.csr_write(CSR_ICNCB, 0);
    env.idle(1);
    expect_fetch(a, 1'b1, "after the window is closed");
    // prefetch request: in the cycle after the demand request
    bus(0, 0, 1000, 0);
    ctl(1, 1, 1, 2'b11, 2'b00);
    env.fetch(fl(4, set0 + 8, 2), 1'b0, lat);
    if (env.takes.size() != 2) begin
      err($sformatf("a demand miss, next line absent: %0d fill requests, expected 2 (prefetch)",
                    env.takes.size()));
    end else if (env.takes[1].fv != env.takes[0].fv + 1) begin
      err($sformatf("prefetch request valid %0d cycles after the demand's, the page gives 1",
                    env.takes[1].fv - env.takes[0].fv));
    end
    expect_fetch(fl(4, set0 + 9, 3), 1'b1, "prefetched line");
  endtask

  // consecutive requests that the model says hit: one line per cycle
  task hit_stream(fl_t s[$], bit pair);
    part_t p[2];
    int unsigned t0;
    int unsigned n0;
    t0 = env.cyc;
    n0 = env.sb.n_timed;
    foreach (s[i]) begin
      env.model.predict(s[i], pair, p);
      if (p[0].src != SRC_HIT || (pair && p[1].src != SRC_HIT)) begin
        err($sformatf("hit stream: the model says %h misses", {s[i], 3'b0}));
      end
      env.n_entry.part  = p;
      env.n_entry.timed = 1'b1;
      env.n_entry.lat   = 1;
      env.n_req  = 1'b1;
      env.n_addr = s[i];
      env.n_pair = pair;
      env.tick();
    end
    env.tick();
    if (env.sb.n_timed - n0 != s.size()) err("hit stream: responses missing");
    if (env.sb.q.size() != 0) err("hit stream: requests left");
    $display("FIGURE hit_stream_%s %0d requests in %0d cycles", pair ? "pairs" : "lines",
             s.size(), env.cyc - t0 - 1);
    env.quiesce();
  endtask

  // -----------------------------------------------------------------------------------------------
  task replace();
    int unsigned s;
    s = set0 + 2;
    bus(1, 6, 800, 200);
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(fl(0, s, 0), 0, "T0 into way 0 (both invalid)");
    expect_fetch(fl(1, s, 0), 0, "T1 into way 1 (the invalid way)");
    expect_fetch(fl(0, s, 1), 1, "T0 hit: lru -> way 1");
    expect_fetch(fl(2, s, 2), 0, "T2 replaces way 1 (T1)");
    expect_fetch(fl(1, s, 3), 0, "T1 gone; replaces way 0 (T0)");
    expect_fetch(fl(2, s, 0), 1, "T2 still in way 1");
    expect_fetch(fl(1, s, 1), 1, "T1 in way 0");
    expect_fetch(fl(0, s, 2), 0, "T0 gone; replaces lru way 1 (T2)");
    env.dbg_set(s);
    if (env.model.val[0][s] != 1 ||
        env.model.tag[0][s] != od_ic_model::tag_of(27'(fl(1, s, 0) >> 2)) ||
        env.model.tag[1][s] != od_ic_model::tag_of(27'(fl(0, s, 0) >> 2)))
      err("model: the replacement sequence does not end with T1 in way 0 and T0 in way 1");
    // allocation mask: way 0 only, way 1 only, none
    ctl(1, 0, 1, 2'b01, 2'b00);
    expect_fetch(fl(3, s, 0), 0, "ALLOC 01: T3 into way 0 (evicts T1)");
    expect_fetch(fl(0, s, 0), 1, "T0 kept in way 1");
    expect_fetch(fl(2, s, 0), 0, "ALLOC 01: T2 into way 0 (evicts T3)");
    expect_fetch(fl(0, s, 3), 1, "T0 still kept");
    ctl(1, 0, 1, 2'b10, 2'b00);
    expect_fetch(fl(3, s, 0), 0, "ALLOC 10: T3 into way 1 (evicts T0)");
    expect_fetch(fl(2, s, 1), 1, "T2 kept in way 0");
    ctl(1, 0, 1, 2'b00, 2'b00);
    expect_fetch(fl(1, s, 0), 0, "ALLOC 00: T1 not allocated");
    expect_fetch(fl(1, s, 0), 0, "ALLOC 00: T1 misses again");
    expect_fetch(fl(2, s, 0), 1, "ALLOC 00: T2 still hits");
    expect_fetch(fl(3, s, 0), 1, "ALLOC 00: T3 still hits");
    env.dbg_set(s);
    // LRU over several sets with pairs across set boundaries
    ctl(1, 0, 1, 2'b11, 2'b00);
    for (int k = 0; k < 40; k++) begin
      fl_t a;
      int  lat;
      a = fl(rng.below(3), s + 4 + rng.below(2), rng.below(4));
      env.fetch(a, rng.chance(300), lat);
    end
    env.dbg_set(s + 4);
    env.dbg_set(s + 5);
  endtask

  // -----------------------------------------------------------------------------------------------
  task lock();
    int unsigned s;
    int unsigned s2;
    fl_t         x;
    s  = set0 + 1;
    s2 = set0 + 6;
    bus(2, 10, 700, 200);
    // locking procedure: ALLOC to way 0, run the code, wait for FILLBUSY/PFBUSY, lock way 0
    ctl(1, 0, 1, 2'b01, 2'b00);
    expect_fetch(fl(0, s, 0), 0, "L0 into way 0");
    env.quiesce();
    ctl(1, 0, 1, 2'b10, 2'b01);
    for (int t = 1; t <= 4; t++) begin
      expect_fetch(fl(t, s, 0), 0, "thrash way 1");
      expect_fetch(fl(0, s, t % 4), 1, "locked L0 hits");
    end
    // a candidate mask that includes the locked way still never chooses it
    ctl(1, 0, 1, 2'b11, 2'b01);
    for (int t = 1; t <= 4; t++) begin
      expect_fetch(fl(t, s, 1), 0, "ALLOC 11 LOCK 01: way 1 only");
      expect_fetch(fl(0, s, 1), 1, "locked L0 hits");
    end
    env.dbg_set(s);
    // invalidate-all and FENCE.I leave the locked line
    env.csr_write(CSR_ICINVA, 0);
    expect_fetch(fl(0, s, 2), 1, "locked L0 after odicinva");
    expect_fetch(fl(4, s, 2), 0, "unlocked line after odicinva");
    env.csr_gap();
    env.n_fencei = 1'b1;
    env.tick();
    expect_fetch(fl(0, s, 3), 1, "locked L0 after FENCE.I");
    expect_fetch(fl(4, s, 3), 0, "unlocked line after FENCE.I");
    // invalidate-line clears a locked line; it refills into a candidate way (way 1)
    env.csr_write(CSR_ICINVL, {fl(0, s, 0), 3'b0});
    expect_fetch(fl(0, s, 0), 0, "locked L0 after odicinvl");
    expect_fetch(fl(0, s, 0), 1, "L0 refilled in way 1");
    env.dbg_set(s);
    // a fill in flight when a way is locked goes to a candidate of the new masks
    ctl(1, 0, 1, 2'b11, 2'b00);
    bus(40, 40, 1000, 0);
    x = fl(2, s2, 0);
    env.issue(x, 1'b0);
    wait_take();
    ctl(1, 0, 1, 2'b10, 2'b01);
    env.drain();
    env.quiesce();
    env.dbg_set(s2);
    if (!env.model.val[1][s2] || env.model.val[0][s2])
      err("model: the fill in flight did not go to way 1");
    bus(2, 10, 700, 200);
    expect_fetch(x, 1, "the line filled under the new masks");
    ctl(1, 0, 1, 2'b11, 2'b00);
  endtask

  task wait_take();
    int unsigned n;
    n = env.takes.size();
    env.takes.delete();
    for (int i = 0; i < 200 && env.takes.size() == 0; i++) env.tick();
    if (env.takes.size() == 0) err("no fill request taken within 200 cycles");
  endtask

  // -----------------------------------------------------------------------------------------------
  task maint();
    fl_t       a;
    fl_t       b;
    bit [31:0] v;
    a = fl(0, set0, 1);
    b = fl(1, set0 + 1, 2);
    bus(0, 4, 900, 100);
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(a, 0, "A");
    expect_fetch(b, 0, "B");
    // odicinvl with the refetch in w + 1 (kill and request in the cycle after the write)
    env.csr_write(CSR_ICINVL, {a, 3'b0} + 32'd5);
    begin
      int lat;
      env.fetch(a, 1'b0, lat, 1'b1);
      if (lat < 4) err("request in w + 1 of odicinvl answered from the invalidated line");
    end
    expect_fetch(b, 1, "B untouched by odicinvl of A");
    // odicinva with the refetch in w + 1
    env.csr_write(CSR_ICINVA, 0);
    begin
      int lat;
      env.fetch(b, 1'b0, lat, 1'b1);
      if (lat < 4) err("request in w + 1 of odicinva answered from an invalidated line");
    end
    expect_fetch(a, 0, "A after odicinva");
    // FENCE.I pulse with the refetch in the next cycle
    env.csr_gap();
    env.n_fencei = 1'b1;
    env.tick();
    begin
      int lat;
      env.fetch(a, 1'b0, lat, 1'b1);
      if (lat < 4) err("request after FENCE.I answered from an invalidated line");
    end
    // debug-write invalidation
    env.n_dinv      = 1'b1;
    env.n_dinv_addr = {a, 3'b0} + 32'd2;
    env.tick();
    env.idle(3);
    expect_fetch(a, 0, "A after a debug write");
    // odicpf: absent line (PFBUSY while the BIU has not taken it), present line
    bus(0, 0, 0, 0);
    env.csr_write(CSR_ICPF, {fl(2, set0 + 2, 3), 3'b0});
    env.idle(3);
    env.csr_read(CSR_ICCTL, v);
    if (!v[CTL_PFBUSY]) err("PFBUSY reads 0 before the BIU has taken the prefetch");
    bus(0, 3, 1000, 0);
    env.takes.delete();
    env.quiesce();
    if (env.takes.size() != 1 || env.takes[0].addr != fl(2, set0 + 2, 3) || !env.takes[0].burst)
      err("odicpf: one burst with the address's critical fetch line expected");
    expect_fetch(fl(2, set0 + 2, 0), 1, "line prefetched by odicpf");
    env.takes.delete();
    env.csr_write(CSR_ICPF, {a, 3'b0});
    env.idle(4);
    env.quiesce();
    if (env.takes.size() != 0) err("odicpf of a present line issued a burst");
    env.csr_read(CSR_ICCTL, v);
    if (v[CTL_PFBUSY]) err("PFBUSY still set after a probe that found the line");
    // noalloc: each invalidation during a refill keeps the old line out of the arrays
    bus(30, 30, 1000, 0);
    noalloc_case(fl(3, set0 + 3, 0), 0);
    noalloc_case(fl(3, set0 + 4, 1), 1);
    noalloc_case(fl(3, set0 + 5, 2), 2);
    noalloc_case(fl(3, set0 + 6, 3), 3);
    // code rewritten through the master port: stale until invalidated
    bus(0, 4, 900, 100);
    expect_fetch(b, 0, "B after the invalidations");
    expect_fetch(b, 1, "B cached");
    env.mem.write_line(b[31:5]);
    expect_fetch(b, 1, "B rewritten, not invalidated: the old code hits");
    env.csr_write(CSR_ICINVL, {b, 3'b0});
    expect_fetch(b, 0, "B after odicinvl: the new code");
    expect_fetch(b, 1, "B new code cached");
  endtask

  // a miss, then (while its beats are pending) an invalidation of kind k: the line must miss
  task noalloc_case(fl_t x, int k);
    env.issue(x, 1'b0);
    wait_take();
    case (k)
      0: env.csr_write(CSR_ICINVL, {x, 3'b0});
      1: env.csr_write(CSR_ICINVA, 0);
      2: begin
        env.csr_gap();
        env.n_fencei = 1'b1;
        env.tick();
      end
      default: begin
        // no refetch after a debug write: the head that waited on the buffer looks up again,
        // misses and fills the line from a new burst
        env.n_dinv      = 1'b1;
        env.n_dinv_addr = {x, 3'b0};
        env.tick();
        env.model.xpush(x, 1'b1, FK_DEMAND);
        env.model.n_miss_lo++;
        env.model.n_miss_hi++;
      end
    endcase
    env.drain();
    env.quiesce();
    expect_fetch(x, k == 3, $sformatf("noalloc by invalidation kind %0d during the refill", k));
  endtask

  // -----------------------------------------------------------------------------------------------
  task redirect();
    fl_t a;
    fl_t b;
    fl_t c;
    int unsigned tb;
    bus(30, 30, 1000, 0);
    ctl(1, 0, 1, 2'b11, 2'b00);
    a = fl(0, set0, 0);
    b = fl(1, set0 + 3, 1);
    c = fl(2, set0 + 6, 2);
    // a miss, redirected away: the next miss issues at once, the old line still fills
    env.issue(a, 1'b0);
    wait_take();
    env.takes.delete();
    env.issue(b, 1'b0, 1'b1);
    tb = env.cyc;
    wait_take();
    if (env.takes.size() == 0 || env.takes[0].fv != tb + 2)
      err({"miss after a redirect away from a miss: its fill request is not valid two cycles ",
           "after the request"});
    env.drain();
    env.quiesce();
    expect_fetch(a, 1, "line of the abandoned miss filled");
    expect_fetch(b, 1, "line of the second miss filled");
    // both buffers busy: a third miss waits for one to be freed
    env.csr_write(CSR_ICINVA, 0);
    env.idle(1);
    env.bus.beat_cycle.delete();
    env.issue(a, 1'b0);
    wait_take();
    env.issue(b, 1'b0, 1'b1);
    wait_take();
    env.takes.delete();
    env.issue(c, 1'b0, 1'b1);
    tb = env.cyc;
    wait_take();
    if (env.takes.size() != 0 && (!env.bus.beat_cycle.exists({a[31:5], 2'd3}) ||
        env.takes[0].fv <= env.bus.beat_cycle[{a[31:5], 2'd3}]))
      err("a third miss issued while both line-fill buffers were busy");
    env.drain();
    env.quiesce();
    expect_fetch(a, 1, "A filled");
    expect_fetch(b, 1, "B filled");
    expect_fetch(c, 1, "C filled");
    // kills at every distance from a miss's response
    bus(3, 3, 1000, 0);
    for (int d = 2; d < 10; d++) begin
      fl_t x;
      x = fl(3 + d % 2, set0 + 9 + d, d % 4);
      env.issue(x, 1'b0);
      env.idle(d - 1);
      env.issue(fl(0, set0, 1), 1'b0, 1'b1);
      env.drain();
      env.quiesce();
      expect_fetch(x, 1, "line of a killed miss");
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  task ncwin();
    fl_t         a;
    int          lat;
    int unsigned n;
    int unsigned set0;
    set0 = this.set0 + (this.set0 & 1);
    a = fl(0, set0, 0);
    bus(0, 6, 900, 100);
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(a, 0, "A cached");
    // window over the lines of set0 .. set0 + 1 of tag 0 (mask 0xFFFF_FFC0)
    env.csr_write(CSR_ICNCB, {a, 3'b0} | 32'h1);
    env.csr_write(CSR_ICNCM, 32'hFFFF_FFC0);
    env.idle(1);
    for (int j = 0; j < 4; j++) begin
      env.fetch(fl(0, set0, j), 1'b0, lat);
      env.fetch(fl(0, set0 + 1, j), j < 3, lat);
    end
    for (int j = 0; j < 4; j++) begin
      env.fetch(fl(0, set0 + 1, j), 1'b0, lat);
      if (env.takes.size() != 1 || env.takes[0].burst) err("non-cacheable fetch not a single read");
    end
    expect_fetch(fl(0, set0 + 2, 0), 0, "outside the window");
    expect_fetch(fl(0, set0 + 2, 0), 1, "outside the window cached");
    // a stream of bypass reads keeps several in flight
    bus(12, 12, 1000, 0);
    env.takes.delete();
    n = (Outst < 3) ? Outst : 3;
    env.idle(4);
    for (int j = 0; j < n; j++) env.issue(fl(0, set0 + 1, j), 1'b0);
    env.drain();
    if (env.takes.size() != n) err("bypass stream: one single read per request expected");
    else for (int j = 1; j < n; j++) if (env.takes[j].take != env.takes[j-1].take + 1)
      err("bypass stream: the single reads are not issued one per cycle");
    env.quiesce();
    // a bypass beat error
    env.mem.set_err(fl(0, set0 + 1, 2), 1'b1);
    env.fetch(fl(0, set0 + 1, 2), 1'b0, lat);
    env.mem.set_err(fl(0, set0 + 1, 2), 1'b0);
    // disabled cache: everything single, lines stay valid for later
    bus(0, 3, 900, 0);
    env.csr_write(CSR_ICNCB, 0);
    ctl(0, 0, 1, 2'b11, 2'b00);
    for (int j = 0; j < 4; j++) env.fetch(fl(0, set0 + 2, j), j == 1, lat);
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(fl(0, set0 + 2, 0), 1, "enabled again: the line is still valid");
  endtask

  // -----------------------------------------------------------------------------------------------
  task parity();
    bit [31:0] v;
    bit        e;
    fl_t       x;
    int unsigned s;
    bus(0, 4, 900, 100);
    ctl(1, 0, 1, 2'b11, 2'b00);
    // tag parity
    s = set0 + 2;
    x = fl(0, s, 1);
    env.reg_write(REG_ICINJ, 32'h3);
    env.reg_read(REG_ICINJ, v, e);
    if (!v[0]) err("ICINJ.ARM reads 0 before use");
    expect_fetch(x, 0, "line written with an inverted tag parity");
    env.reg_read(REG_ICINJ, v, e);
    if (v[0]) err("ICINJ.ARM still set after a line was written");
    env.dbg_set(s);
    expect_fetch(x, 0, "tag parity error: a miss");
    expect_fetch(x, 1, "refetched line");
    env.reg_read(REG_ICPERRCNT, v, e);
    if (v != 1) err($sformatf("ICPERRCNT %0d after one event", v));
    env.reg_read(REG_ICPREC, v, e);
    if (v[1:0] != 2'b11) err($sformatf("ICPREC %h: valid tag record expected", v));
    env.reg_read(REG_ICPRECADDR, v, e);
    if (v[31:5] != x[31:5]) err($sformatf("ICPRECADDR %h, expected the line %h", v, {x, 3'b0}));
    env.reg_write(REG_ICPREC, 32'h1);
    env.reg_write(REG_ICPERRCNT, 32'h0);
    // data parity, every word of every fetch line: only that fetch line misses
    for (int l = 0; l < 4; l++) begin
      for (int w = 0; w < 2; w++) begin
        fl_t y;
        y = fl(1 + (l * 2 + w) % 3, s + 1 + l, 0);
        env.reg_write(REG_ICINJ, {27'd0, 2'(l), 1'(w), 1'b0, 1'b1});
        expect_fetch({y[31:5], 2'(l)}, 0, "line written with an inverted data parity");
        env.dbg_read(env.model.holds(y[31:5]) < 0 ? 0 : env.model.holds(y[31:5]), s + 1 + l, l);
        env.idle(2);
        expect_fetch({y[31:5], 2'(l + 1)}, 1, "another fetch line of the line");
        expect_fetch({y[31:5], 2'(l)}, 0, "data parity error: a miss");
        expect_fetch({y[31:5], 2'(l)}, 1, "refetched");
      end
    end
    // with PCHK clear the error is not seen
    ctl(1, 0, 0, 2'b11, 2'b00);
    env.reg_write(REG_ICINJ, {27'd0, 2'd2, 1'b1, 1'b0, 1'b1});
    expect_fetch(fl(5, s, 2), 0, "injected with PCHK 0");
    expect_fetch(fl(5, s, 2), 1, "PCHK 0: the bad parity is not checked");
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(fl(5, s, 2), 0, "PCHK 1 again: the error is seen");
    // a locked line with a parity error refills into the unlocked way
    ctl(1, 0, 1, 2'b01, 2'b00);
    env.reg_write(REG_ICINJ, 32'h3);
    expect_fetch(fl(6, s + 6, 0), 0, "line for way 0 with a tag parity error");
    ctl(1, 0, 1, 2'b10, 2'b01);
    expect_fetch(fl(6, s + 6, 0), 0, "locked line with a parity error");
    expect_fetch(fl(6, s + 6, 0), 1, "refilled in way 1");
    env.dbg_set(s + 6);
    // the counter saturates at 16 bits: not reachable here; it counts and clears
    env.reg_read(REG_ICPERRCNT, v, e);
    env.reg_write(REG_ICPERRCNT, 32'h0);
    env.reg_read(REG_ICPERRCNT, v, e);
    ctl(1, 0, 1, 2'b11, 2'b00);
  endtask

  // -----------------------------------------------------------------------------------------------
  task referr();
    fl_t x;
    int  lat;
    bus(0, 4, 900, 100);
    ctl(1, 0, 1, 2'b11, 2'b00);
    // error on a later beat: the critical line is answered, the line is not allocated
    x = fl(0, set0, 0);
    env.mem.set_err({x[31:5], 2'd2}, 1'b1);
    expect_fetch(x, 0, "critical beat good, beat 2 in error");
    expect_fetch(x, 0, "line with a fault beat not allocated");
    expect_fetch({x[31:5], 2'd2}, 0, "the fault fetch line (err)");
    env.fetch({x[31:5], 2'd1}, 1'b1, lat);
    // error on the critical beat
    x = fl(1, set0 + 1, 3);
    env.mem.set_err(x, 1'b1);
    expect_fetch(x, 0, "critical beat in error");
    expect_fetch({x[31:5], 2'd0}, 0, "not allocated");
    // pair across a line with the second line's first beat in error
    env.mem.set_err(fl(2, set0 + 3, 0), 1'b1);
    expect_fetch(fl(2, set0 + 2, 0), 0, "line before");
    env.fetch(fl(2, set0 + 2, 3), 1'b1, lat);
    // the error cleared: the line allocates again
    env.mem.clear_errs();
    expect_fetch(x, 0, "no error: allocated");
    expect_fetch(x, 1, "hit");
  endtask

  // -----------------------------------------------------------------------------------------------
  task prefetch();
    fl_t x;
    bus(0, 5, 900, 100);
    ctl(1, 1, 1, 2'b11, 2'b00);
    // next line absent: prefetched
    x = fl(0, set0, 1);
    expect_fetch(x, 0, "demand miss with the next line absent");
    if (env.takes.size() != 2) err("no next-line prefetch");
    expect_fetch(fl(0, set0 + 1, 2), 1, "prefetched next line");
    // next line present: no prefetch
    expect_fetch(fl(1, set0, 0), 0, "demand miss, next line");
    if (env.takes.size() != 2) err("no next-line prefetch (second)");
    env.csr_write(CSR_ICINVL, {fl(1, set0, 0), 3'b0});
    env.idle(1);
    expect_fetch(fl(1, set0, 0), 0, "next line present");
    if (env.takes.size() != 1) err("a prefetch of a present line");
    // 4 KB page end: no prefetch
    x = {ln_t'(27'h400_017F), 2'd0};
    expect_fetch(x, 0, "last line of a page");
    if (env.takes.size() != 1) err("a prefetch across a 4 KB page");
    // next line in the non-cacheable window: no prefetch
    x = fl(3, set0 + 4, 0);
    env.csr_write(CSR_ICNCB, {fl(3, set0 + 5, 0), 3'b001});
    env.csr_write(CSR_ICNCM, 32'hFFFF_FFE0);
    env.idle(1);
    expect_fetch(x, 0, "next line non-cacheable");
    if (env.takes.size() != 1) err("a prefetch into the non-cacheable window");
    env.csr_write(CSR_ICNCB, 0);
    // no candidate way: neither allocated nor prefetched
    ctl(1, 1, 1, 2'b00, 2'b00);
    expect_fetch(fl(4, set0 + 7, 0), 0, "no candidate way");
    if (env.takes.size() != 1) err("a prefetch with no candidate way");
    ctl(1, 1, 1, 2'b11, 2'b00);
    // prefetch off
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(fl(5, set0 + 9, 0), 0, "PFEN 0");
    if (env.takes.size() != 1) err("a prefetch with PFEN 0");
    ctl(1, 1, 1, 2'b11, 2'b00);
    // odicpf then the demand
    env.csr_write(CSR_ICPF, {fl(6, set0 + 12, 2), 3'b0});
    env.quiesce();
    expect_fetch(fl(6, set0 + 12, 0), 1, "odicpf line");
    // the victim of a next-line prefetch follows LRU: A (way 0) and B (way 1) in set s, A hit
    // last; the prefetch of C into s (demand miss in s - 1) replaces B
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(fl(0, set0 + 21, 0), 0, "A into way 0");
    expect_fetch(fl(1, set0 + 21, 0), 0, "B into way 1");
    expect_fetch(fl(0, set0 + 21, 1), 1, "A hit: lru -> way 1");
    env.dbg_set(set0 + 21);
    ctl(1, 1, 1, 2'b11, 2'b00);
    expect_fetch(fl(2, set0 + 20, 1), 0, "demand miss in the set before, C prefetched");
    env.dbg_set(set0 + 21);
    expect_fetch(fl(0, set0 + 21, 2), 1, "A kept");
    expect_fetch(fl(2, set0 + 21, 2), 1, "C prefetched");
    expect_fetch(fl(1, set0 + 21, 2), 0, "B replaced");
  endtask

  // -----------------------------------------------------------------------------------------------
  task dbg();
    int unsigned s;
    int          lat;
    part_t       p[2];
    s = set0 + 3;
    env.dbg_strict = 1'b1;
    bus(0, 3, 900, 100);
    ctl(1, 0, 1, 2'b11, 2'b00);
    expect_fetch(fl(0, s, 0), 0, "T0");
    expect_fetch(fl(1, s, 0), 0, "T1");
    expect_fetch(fl(0, s, 1), 1, "T0 hit (lru -> way 1)");
    // inspection does not change LRU or valid: T2 must replace T1 (way 1)
    for (int k = 0; k < 3; k++) env.dbg_set(s);
    expect_fetch(fl(2, s, 0), 0, "T2 replaces the LRU way");
    expect_fetch(fl(0, s, 2), 1, "T0 kept");
    expect_fetch(fl(1, s, 2), 0, "T1 gone");
    // a hit requested in the cycle of an inspection read answers one cycle later
    env.model.predict(fl(1, s, 2), 1'b0, p);
    env.n_entry.part  = p;
    env.n_entry.timed = 1'b1;
    env.n_entry.lat   = 2;
    env.n_req  = 1'b1;
    env.n_addr = fl(1, s, 2);
    env.n_dbg  = 1'b1;
    env.n_dbg_way = 1'b0;
    env.n_dbg_set = 12'(s);
    env.n_dbg_line = 2'd0;
    env.tick();
    env.idle(3);
    // back-to-back inspection reads (every way and line of the set in consecutive cycles)
    env.dbg_set(s, 1'b1);
    // every set of the footprint, and random sets
    inspect_footprint();
    for (int k = 0; k < 16; k++) begin
      env.dbg_read(rng.below(2), rng.below(Sets), rng.below(4));
      env.idle(2);
    end
  endtask
endclass
