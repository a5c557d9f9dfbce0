// od_ic_seq: base of the instruction-cache unit bench's sequences: the footprint (lines
// {tag, set} of AXI space at 0x8000_0000, ntags tags over nsets consecutive sets from a random
// first set), control writes, a checked hit-or-miss fetch (hand expectation: a hit answers in
// one cycle, a miss in four or more), and the end-of-test checks (events against the model's
// ranges, parity pulses, registers, inspection of every footprint set).
class od_ic_seq;
  od_ic_env          env;
  od_ic_cfg          cfg;
  od_ic_rng          rng;
  int unsigned       set0;
  string             notes[$];

  function new(od_ic_env env, od_ic_cfg cfg, od_ic_rng rng);
    this.env = env;
    this.cfg = cfg;
    this.rng = rng;
    // 32 consecutive sets from set0 stay inside one 4 KB page of lines
    set0     = rng.below(((Sets < 128) ? Sets : 128) - 33) + 1;
  endfunction

  function void err(string s);
    env.err(s);
  endfunction

  function void note(string s);
    notes.push_back(s);
  endfunction

  // fetch line j of the line with tag index t in set s (AXI space)
  static function fl_t fl(int unsigned t, int unsigned s, int unsigned j);
    ln_t l;
    l = ln_t'(27'h400_0000) + ln_t'(t * Sets) + ln_t'(s);
    return {l, 2'(j)};
  endfunction

  function fl_t pick();
    return fl(rng.below(cfg.ntags), set0 + rng.below(cfg.nsets), rng.below(4));
  endfunction

  task ctl(bit en, bit pfen, bit pchk, bit [1:0] alloc, bit [1:0] lock);
    bit [31:0] v;
    v = '0;
    v[CTL_EN]       = en;
    v[CTL_PFEN]     = pfen;
    v[CTL_PCHK]     = pchk;
    v[CTL_ALLOC+:2] = alloc;
    v[CTL_LOCK+:2]  = lock;
    env.csr_write(CSR_ICCTL, v);
    env.idle(1);
  endtask

  task bus(int unsigned lmin, int unsigned lmax, int unsigned ready, int unsigned gap);
    env.bus.lat_min = lmin;
    env.bus.lat_max = lmax;
    env.bus.p_ready = ready;
    env.bus.p_gap   = gap;
    env.bus.gap_max = 3;
  endtask

  // serial fetch with the hand expectation hit (1) or miss (0)
  task expect_fetch(fl_t a, bit hit, string what, bit pair = 1'b0);
    int lat;
    env.fetch(a, pair, lat);
    if (hit && lat != 1) err($sformatf("%s: %h should hit (1 cycle), answered after %0d", what,
                                       {a, 3'b0}, lat));
    if (!hit && lat < 4) err($sformatf("%s: %h should miss, answered after %0d", what,
                                       {a, 3'b0}, lat));
  endtask

  // every way and fetch line of the footprint's sets through the inspection port
  task inspect_footprint();
    for (int s = 0; s < cfg.nsets; s++) env.dbg_set(set0 + s);
  endtask

  task check_end();
    bit [31:0] v;
    bit        e;
    env.quiesce();
    inspect_footprint();
    if (env.serial) begin
      if (env.evt_cnt[EVT_HIT] < env.model.n_hit_lo || env.evt_cnt[EVT_HIT] > env.model.n_hit_hi)
        err($sformatf("hit events %0d, the model gives %0d..%0d", env.evt_cnt[EVT_HIT],
                      env.model.n_hit_lo, env.model.n_hit_hi));
      if (env.evt_cnt[EVT_MISS] < env.model.n_miss_lo ||
          env.evt_cnt[EVT_MISS] > env.model.n_miss_hi)
        err($sformatf("miss events %0d, the model gives %0d..%0d", env.evt_cnt[EVT_MISS],
                      env.model.n_miss_lo, env.model.n_miss_hi));
      if (env.evt_cnt[EVT_PF] < env.model.n_pf_lo || env.evt_cnt[EVT_PF] > env.model.n_pf_hi)
        err($sformatf("prefetch events %0d, the model gives %0d..%0d", env.evt_cnt[EVT_PF],
                      env.model.n_pf_lo, env.model.n_pf_hi));
      if (env.perr_cnt != env.model.n_perr)
        err($sformatf("perr_o pulses %0d, the model gives %0d", env.perr_cnt, env.model.n_perr));
      if (env.model.n_miss_hi != 0 && env.evt_cnt[EVT_MCYC] == 0)
        err("misses without a miss-cycle event");
      env.reg_read(REG_ICPERRCNT, v, e);
      env.reg_read(REG_ICPREC, v, e);
      env.reg_read(REG_ICPRECADDR, v, e);
      env.reg_read(REG_ICINJ, v, e);
    end
    env.reg_read(REG_ICINFO, v, e);
    env.csr_read(CSR_ICNCB, v);
    if (v != env.model.ncb) err($sformatf("odicncb %h, expected %h", v, env.model.ncb));
    env.csr_read(CSR_ICNCM, v);
    if (v != env.model.ncm) err($sformatf("odicncm %h, expected %h", v, env.model.ncm));
    env.csr_read(CSR_ICCTL, v);
    if (v != env.model.ctl_value(1'b0, 1'b0))
      err($sformatf("odicctl %h, expected %h", v, env.model.ctl_value(1'b0, 1'b0)));
  endtask
endclass
