// od_ic_rand: the random sequences of the instruction-cache unit bench.
// Serial: cfg.ops operations one at a time against the exact model: fetches of the footprint
// (single lines and pairs), streams of hits back to back, control writes (enable, prefetch,
// parity check, allocation and lock masks), odicinva, odicinvl, odicpf, FENCE.I, debug-write
// invalidations, the non-cacheable window, inspections, code rewrites, parity injections,
// with the refetch kill in the cycle after each maintenance write half of the time.
// Stress: cfg.ops cycles of concurrent requests (never more outstanding than the queue depth),
// kills, the same operations at random cycles, inspections, with a static memory image: every
// response is checked against the image; the bus agent checks the fill-port rules.
class od_ic_rand extends od_ic_seq;
  local bit [1:0] lockm;

  function new(od_ic_env env, od_ic_cfg cfg, od_ic_rng rng);
    super.new(env, cfg, rng);
    lockm = 2'b00;
  endfunction

  task run();
    bus(cfg.lat_min, cfg.lat_max, cfg.p_ready, cfg.p_gap);
    // refill-error fetch lines of the footprint
    if (cfg.p_err != 0) begin
      for (int t = 0; t < cfg.ntags; t++) for (int s = 0; s < cfg.nsets; s++)
        for (int j = 0; j < 4; j++)
          if (rng.chance(cfg.p_err)) env.mem.set_err(fl(t, set0 + s, j), 1'b1);
    end
    ctl(1, cfg.pfen, 1, 2'b11, 2'b00);
    if (cfg.mode == od_ic_cfg::MODE_SERIAL) serial();
    else stress();
    check_end();
  endtask

  // a pair that the fetch unit may request here: both parts of one class; with prefetch on,
  // no pair across a line (the page leaves its prefetch decision open)
  function bit pair_ok(fl_t a);
    if (env.model.bypass(a) != env.model.bypass(a + 1)) return 1'b0;
    if (!cfg.byp_pairs && env.model.bypass(a)) return 1'b0;
    if (env.model.pfen && a[4:3] == 2'd3) return 1'b0;
    return 1'b1;
  endfunction

  task random_ctl();
    bit [1:0] alloc;
    alloc = rng.chance(700) ? 2'b11 : 2'(rng.below(4));
    if (cfg.locks && rng.chance(300)) begin
      // locking procedure: wait for the fills, then lock one way (or unlock)
      env.quiesce();
      lockm = rng.chance(300) ? 2'b00 : (rng.chance(500) ? 2'b01 : 2'b10);
    end
    ctl(rng.chance(900), env.model.pfen ^ rng.chance(100), rng.chance(900), alloc, lockm);
  endtask

  // one maintenance or control operation; returns 1 when the next request should be a refetch
  task op(output bit refetch);
    int unsigned k;
    fl_t         a;
    a       = pick();
    k       = rng.below(100);
    refetch = 1'b0;
    if (k < 20) begin
      random_ctl();
      refetch = 1'b1;
    end else if (k < 32) begin
      env.csr_write(CSR_ICINVA, 0);
      refetch = 1'b1;
    end else if (k < 52) begin
      env.csr_write(CSR_ICINVL, {a, 3'b0} + 32'(rng.below(8)));
      refetch = 1'b1;
    end else if (k < 64) begin
      env.csr_write(CSR_ICPF, {a, 3'b0});
      refetch = 1'b1;
      if (env.serial) env.quiesce();
    end else if (k < 72) begin
      env.csr_gap();
      env.n_fencei = 1'b1;
      env.tick();
      refetch = 1'b1;
    end else if (k < 80) begin
      env.n_dinv      = 1'b1;
      env.n_dinv_addr = {a, 3'b0};
      env.tick();
      env.idle(2);
    end else if (k < 88) begin
      if (rng.chance(500)) begin
        env.csr_write(CSR_ICNCB, 0);
      end else begin
        env.csr_write(CSR_ICNCB, {a, 3'b001});
        env.csr_write(CSR_ICNCM, rng.chance(500) ? 32'hFFFF_FFE0 : 32'hFFFF_FF80);
      end
      refetch = 1'b1;
    end else if (k < 94 && cfg.p_memw != 0 && env.serial) begin
      env.mem.write_line(a[31:5]);
    end else begin
      env.dbg_read(rng.below(2), set0 + rng.below(cfg.nsets), rng.below(4));
      env.idle(2);
    end
  endtask

  task serial();
    int lat;
    bit refetch;
    refetch = 1'b0;
    for (int n = 0; n < cfg.ops; n++) begin
      if (rng.chance(cfg.p_op)) begin
        op(refetch);
        if (!rng.chance(500)) begin
          refetch = 1'b0;
          env.idle(1);
        end
      end else if (rng.chance(cfg.p_inj)) begin
        env.reg_write(REG_ICINJ, {27'd0, 2'(rng.below(4)), 1'(rng.below(2)), rng.chance(400),
                                  1'b1});
      end else if (rng.chance(cfg.p_memw)) begin
        env.mem.write_line(27'(pick() >> 2));
      end else if (rng.chance(cfg.p_dbg)) begin
        env.dbg_read(rng.below(2), set0 + rng.below(cfg.nsets), rng.below(4));
        env.idle(2);
      end else if (rng.chance(150)) begin
        hits(rng.range(2, 12));
      end else begin
        fl_t a;
        bit  pair;
        a    = pick();
        pair = rng.chance(cfg.p_pair) && pair_ok(a);
        env.fetch(a, pair, lat, refetch);
        refetch = 1'b0;
      end
    end
  endtask

  // back-to-back requests of lines the model holds (each answered one cycle after it). A
  // request gets the lookup slot of its own cycle when the queue is empty or holds only a head
  // that answers in this cycle (doc/icache.rst, Request queue and lookup): it is timed when the
  // queue is empty, or when the one entry before it is a timed hit answering now; otherwise
  // (the entry before it moved by an operation's slot) only its data is checked
  task hits(int unsigned n);
    fl_t         l[$];
    part_t       p[2];
    bit          pair;
    bit          prev_t;
    int unsigned nrd;
    for (int t = 0; t < cfg.ntags; t++) for (int s = 0; s < cfg.nsets; s++) begin
      fl_t a;
      a = fl(t, set0 + s, rng.below(4));
      if (!env.model.bypass(a) && env.model.holds(a[31:5]) >= 0) l.push_back(a);
    end
    if (l.size() == 0) return;
    prev_t = 1'b0;
    nrd    = env.bus.n_burst + env.bus.n_single;
    for (int i = 0; i < n; i++) begin
      fl_t a;
      a    = l[rng.below(l.size())];
      pair = rng.chance(cfg.p_pair) && pair_ok(a) && a[4:3] != 2'd3;
      env.model.predict(a, pair, p);
      env.n_entry.part  = p;
      if (env.relax) while (env.op_cycle + 3 > env.cyc + 1) env.tick();
      env.n_entry.timed = (p[0].src == SRC_HIT) && (!pair || p[1].src == SRC_HIT) &&
                          (env.sb.q.size() == 0 || (env.sb.q.size() == 1 && prev_t)) &&
                          env.op_cycle + 1 < env.cyc + 1;
      env.n_entry.lat   = 1;
      prev_t            = env.n_entry.timed;
      env.n_req  = 1'b1;
      env.n_addr = a;
      env.n_pair = pair;
      env.tick();
      if (p[0].src != SRC_HIT || (pair && p[1].src != SRC_HIT)) break;
    end
    env.drain();
    // after a miss the fill write may still be waiting for its slot (FILLBUSY): quiesce
    if (env.model.xfill.size() != 0 || !env.bus.idle() ||
        env.bus.n_burst + env.bus.n_single != nrd)
      env.quiesce();
  endtask

  task stress();
    bit refetch;
    env.serial = 1'b0;
    for (int n = 0; n < cfg.ops; n++) begin
      if (rng.chance(cfg.p_op / 4)) begin
        // every write of the six CSRs and FENCE.I refetch: a kill in the next cycle
        op(refetch);
        if (refetch) begin
          if (rng.chance(500)) begin
            env.issue(pick(), 1'b0, 1'b1, 1'b0);
          end else begin
            env.n_kill = 1'b1;
            env.tick();
          end
          continue;
        end
      end
      if (rng.chance(cfg.p_inj / 4 + 2)) begin
        env.n_reg_v     = 1'b1;
        env.n_reg_we    = 1'b1;
        env.n_reg_addr  = REG_ICINJ;
        env.n_reg_wdata = {27'd0, 2'(rng.below(4)), 1'(rng.below(2)), rng.chance(400), 1'b1};
        env.reg_check   = 1'b0;
      end
      if (rng.chance(cfg.p_dbg / 4) && env.dbgq.size() == 0) begin
        env.n_dbg      = 1'b1;
        env.n_dbg_way  = 1'(rng.below(2));
        env.n_dbg_set  = 12'(set0 + rng.below(cfg.nsets));
        env.n_dbg_line = 2'(rng.below(4));
      end
      if (rng.chance(cfg.p_kill)) env.n_kill = 1'b1;
      if (env.sb.q.size() < Outst || env.n_kill) begin
        if (rng.chance(cfg.p_req)) begin
          fl_t a;
          a = pick();
          env.n_entry.part  = '{'{SRC_ANY, -1}, '{SRC_ANY, -1}};
          env.n_entry.timed = 1'b0;
          env.n_entry.lat   = -1;
          env.n_req  = 1'b1;
          env.n_addr = a;
          env.n_pair = rng.chance(cfg.p_pair) && (env.model.bypass(a) == env.model.bypass(a + 1))
                       && (cfg.byp_pairs || !env.model.bypass(a));
        end
      end
      env.tick();
    end
    env.drain();
  endtask
endclass
