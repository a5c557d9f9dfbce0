// od_lb_gen: the stimulus of the loop-buffer unit testbench, one cycle at a time.
// Random mode draws every input: the F1 line from a pool, the recent history, the lines in the
// buffer, the line the F2 allocation overwrites, the F2 line itself, non-ITCM aliases and any
// address; candidates and select; kill, fault, loop ranges and arm bits, lock mode, unlock,
// invalidate, debug reads, reset pulses and scan enable.
// Program mode runs the fetch programs of od_lb_prog: one line per F1 fire, random stalls, F2
// kills with refetch of the killed line, control writes applied with the refetch that follows
// them (the line after the write is fetched only in the next cycle, and a younger line already
// in F2 is killed), the hardware-loop inputs of the line in F2.
// The generator reads the model to steer (which lines are resident, which way is the victim,
// whether a select of zero is legal); it never takes an expected value from it. ITCM data is a
// hash of the line address and an image generation that changes at every invalidation.
class od_lb_gen;
  local od_lb_cfg    cfg;
  local od_lb_rng    rng;
  local od_lb_model  model;
  od_lb_prog         prog;
  // Directed mode
  local od_lb_dir    dir;
  local od_lb_step_t steps[$];
  od_lb_step_t       cur_step;
  // ITCM image
  int unsigned       memgen;
  local bit [63:0]   salt;
  // Random mode state
  local line_t       pool[$];
  local line_t       hist[$];
  local bit [1:0]    arm;
  local parcel_t     start[2];
  local parcel_t     last[2];
  local bit          lock;
  local int unsigned rst_left;
  local int unsigned dbg_scan;
  // Program mode state
  od_lb_item_t       q[$];
  int unsigned       ptr;       // next item F1 fetches
  bit                pf2_valid;  // F2 holds item pf2_idx
  int unsigned       pf2_idx;
  local int          ctl_done;   // highest item whose control write was applied
  // What this cycle did (program mode), for the measurements
  bit                cur_f2_done;  // the F2 item completes (not killed, no fault)
  bit                cur_f2_kill;  // the F2 item is killed
  int unsigned       cur_f2_idx;
  bit                cur_fire;
  int unsigned       cur_fire_idx;
  bit                cur_ctl;      // a control write was applied
  // The ITCM data of the line F1 requests this cycle (for the model-free data check)
  data_t             truth_f1;

  function new(od_lb_cfg cfg, od_lb_rng rng, od_lb_model model);
    this.cfg   = cfg;
    this.rng   = rng;
    this.model = model;
    prog       = new(cfg, rng);
    memgen     = 0;
    salt       = rng.next64();
    arm        = 2'b00;
    lock       = 1'b0;
    rst_left   = 0;
    dbg_scan   = 0;
    ptr        = 0;
    pf2_valid  = 1'b0;
    pf2_idx    = 0;
    ctl_done   = -1;
    for (int i = 0; i < 2; i++) begin
      start[i] = parcel_t'(rng.next());
      last[i]  = parcel_t'(rng.next());
    end
    make_pool();
    cur_step = '0;
    if (cfg.mode == od_lb_cfg::MODE_DIRECTED) begin
      dir = new(rng);
      dir.build(steps);
    end
  endfunction

  // The directed sequence has been driven completely
  function bit done();
    return cfg.mode == od_lb_cfg::MODE_DIRECTED && steps.size() == 0;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Helpers
  // -----------------------------------------------------------------------------------------
  function data_t mem(line_t a);
    bit [63:0] x;
    x = {35'(a), 29'(memgen)} ^ salt;
    x = x ^ (x >> 31);
    x = x * 64'h7FB5_D329_728E_A185;
    x = x ^ (x >> 27);
    x = x * 64'h81DA_DEF4_BC2D_D44D;
    return x ^ (x >> 33);
  endfunction

  local function line_t itcm_line(int unsigned idx);
    return line_t'((Cfg.itcm_base >> 3) + (idx % ItcmLines));
  endfunction

  local function void make_pool();
    int unsigned sets_sel[$];
    int unsigned s;
    int unsigned n;
    line_t       b;
    if (cfg.pool_sets > 0) begin
      for (int i = 0; i < cfg.pool_sets; i++) sets_sel.push_back(rng.below(Sets));
      for (int i = 0; i < cfg.pool_lines; i++) begin
        s = sets_sel[rng.below(sets_sel.size())];
        pool.push_back(itcm_line((rng.below(ItcmLines / Sets) * Sets) + s));
      end
    end else begin
      // contiguous runs (loop bodies) and scattered lines
      while (pool.size() < cfg.pool_lines) begin
        if (rng.chance(500)) begin
          b = itcm_line(rng.below(ItcmLines));
          n = rng.range(2, Lines);
          for (int j = 0; j < n; j++) pool.push_back(itcm_line(32'(b) + j));
        end else begin
          pool.push_back(itcm_line(rng.below(ItcmLines)));
        end
      end
    end
  endfunction

  local function bit resident(output line_t a);
    int unsigned s;
    int unsigned w;
    for (int k = 0; k < 6; k++) begin
      s = rng.below(Sets);
      w = rng.below(Ways);
      if (model.v[s][w]) begin
        a = model.line_at(s, w);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A line outside the ITCM with the set and tag bits of a (ITCM at the bottom of its window)
  local function line_t alias_of(line_t a);
    if (rng.chance(500)) return a + line_t'(ItcmLines * rng.range(1, 3));
    return a | line_t'(32'h1 << (20 + rng.below(9)));
  endfunction

  local function line_t any_line();
    line_t a;
    case (rng.below(4))
      0: a = line_t'(rng.next());
      1: if (!resident(a)) a = pool[rng.below(pool.size())];
      2: a = (hist.size() > 0) ? hist[rng.below(hist.size())] : pool[0];
      default: a = pool[rng.below(pool.size())];
    endcase
    return a;
  endfunction

  local function void remember(line_t a);
    hist.push_back(a);
    if (hist.size() > 24) void'(hist.pop_front());
  endfunction

  // Reset pulses of 1 to 3 cycles
  local function bit reset_now();
    if (rst_left > 0) begin
      rst_left--;
      return 1'b0;
    end
    if (rng.chance(cfg.p_reset)) begin
      rst_left = rng.range(0, 2);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  local function bit test_en_now();
    case (cfg.test_en)
      0: return 1'b0;
      1: return 1'b1;
      default: return rng.chance(500);
    endcase
  endfunction

  local function void debug_inputs(ref od_lb_in_t in);
    in.dbg_req = rng.chance(cfg.p_dbg);
    if (rng.chance(cfg.p_dbg_f2)) begin
      in.dbg_set = IdxPW'(od_lb_model::set_of(model.f2_line));
      in.dbg_way = WayPW'(rng.below(Ways));
    end else if (rng.chance(500)) begin
      // scan every line in turn
      dbg_scan   = (dbg_scan + 1) % Lines;
      in.dbg_set = IdxPW'(dbg_scan / Ways);
      in.dbg_way = WayPW'(dbg_scan % Ways);
    end else begin
      in.dbg_set = IdxPW'(rng.below(Sets));
      in.dbg_way = WayPW'(rng.below(Ways));
    end
  endfunction

  // The ITCM data of F2: the image when the ITCM was read (F2 did not hit), else anything
  local function void f2_data(ref od_lb_in_t in);
    if (model.f2_valid && !model.f2_hit && !((in.kill || in.fault) && rng.chance(500))) begin
      in.wdata = mem(model.f2_line);
    end else begin
      in.wdata = rng.next64();
    end
  endfunction

  // Candidates: the F1 line at a random index, the others filled with other addresses; a
  // select of zero only when the F1 line cannot hit (then no candidate equals it)
  local function void f1_select(ref od_lb_in_t in, input od_lb_f2_t d, input line_t extra[$]);
    int unsigned idx;
    od_lb_look_t r;
    idx = rng.below(NumLookup);
    for (int c = 0; c < NumLookup; c++) begin
      if (extra.size() > 0 && rng.chance(600)) in.cand[c] = extra[rng.below(extra.size())];
      else in.cand[c] = any_line();
    end
    in.cand[idx] = in.line;
    in.sel       = NumLookup'(1) << idx;
    if (rng.chance(cfg.p_sel0)) begin
      r = model.lookup(d, in.line);
      if (!r.hit) begin
        for (int c = 0; c < NumLookup; c++) begin
          if (in.cand[c] == in.line) in.cand[c] = in.line + 1;
        end
        in.sel = '0;
      end
    end
    if (in.fire) remember(in.line);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Random mode
  // -----------------------------------------------------------------------------------------
  local function void new_loops();
    line_t       b;
    int unsigned n;
    for (int i = 0; i < 2; i++) begin
      arm[i] = rng.chance(cfg.p_arm);
      if (!resident(b)) b = pool[rng.below(pool.size())];
      n = rng.below(Lines + 1);
      case (rng.below(8))
        0: begin
          // empty range: last line below the start line
          start[i] = {b + line_t'(1), 2'(rng.below(4))};
          last[i]  = {b, 2'(rng.below(4))};
        end
        1: begin
          start[i] = '0;
          last[i]  = '1;
        end
        default: begin
          start[i] = {b - line_t'(rng.below(3)), 2'(rng.below(4))};
          last[i]  = {b + line_t'(n), 2'(rng.below(4))};
        end
      endcase
    end
  endfunction

  local function od_lb_in_t next_random();
    od_lb_in_t   in;
    od_lb_f2_t   d;
    line_t       extra[$];
    line_t       a;
    int unsigned r;
    int unsigned acc;
    bit          done;
    in         = '0;
    in.rst_n   = reset_now();
    in.test_en = test_en_now();
    in.kill    = rng.chance(model.f2_valid ? cfg.p_kill : cfg.p_kill / 4);
    in.fault   = rng.chance(cfg.p_fault);
    if (rng.chance(cfg.p_hwl)) new_loops();
    if (rng.chance(cfg.p_lock_tgl)) lock = rng.chance(cfg.p_lock_on);
    in.arm        = arm;
    in.start      = {start[1], start[0]};
    in.last       = {last[1], last[0]};
    in.lock_mode  = lock;
    in.unlock_all = rng.chance(cfg.p_unlock);
    in.inval_all  = rng.chance(cfg.p_inval);
    debug_inputs(in);
    f2_data(in);
    d = model.f2_decide(in);
    // F1 line
    in.fire = rng.chance(cfg.p_fire);
    r       = rng.below(1000);
    acc     = 0;
    done    = 1'b0;
    acc += cfg.p_same;
    if (!done && r < acc && model.f2_valid) begin
      in.line = model.f2_line;
      done    = 1'b1;
    end
    acc += cfg.p_victim;
    if (!done && r < acc && d.alloc && model.v[d.s2][d.victim]) begin
      in.line = model.line_at(d.s2, d.victim);
      done    = 1'b1;
    end
    acc += cfg.p_resident;
    if (!done && r < acc && resident(a)) begin
      in.line = a;
      done    = 1'b1;
    end
    acc += cfg.p_repeat;
    if (!done && r < acc && hist.size() > 0) begin
      in.line = hist[rng.below(hist.size())];
      done    = 1'b1;
    end
    acc += cfg.p_alias;
    if (!done && r < acc && resident(a)) begin
      in.line = alias_of(a);
      done    = 1'b1;
    end
    acc += cfg.p_far;
    if (!done && r < acc) begin
      in.line = line_t'(rng.next());
      done    = 1'b1;
    end
    if (!done) in.line = pool[rng.below(pool.size())];
    if (model.f2_valid) extra.push_back(model.f2_line);
    extra.push_back(in.line + 1);
    f1_select(in, d, extra);
    truth_f1 = mem(in.line);
    if (in.rst_n && in.inval_all) memgen++;
    return in;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Program mode
  // -----------------------------------------------------------------------------------------
  local function bit ctl_pending(int unsigned k);
    return (k < q.size()) && (int'(k) > ctl_done) && (q[k].ctl != CTL_NONE);
  endfunction

  local function od_lb_in_t next_prog();
    od_lb_in_t   in;
    od_lb_f2_t   d;
    od_lb_ctl_t  ctl;
    line_t       extra[$];
    int unsigned h;
    while (q.size() < ptr + 64) prog.extend(q);
    in           = '0;
    in.rst_n     = reset_now();
    in.test_en   = test_en_now();
    cur_f2_done  = 1'b0;
    cur_f2_kill  = 1'b0;
    cur_f2_idx   = pf2_idx;
    cur_fire     = 1'b0;
    cur_fire_idx = ptr;
    cur_ctl      = 1'b0;
    ctl          = CTL_NONE;
    if (!in.rst_n) begin
      // the F2 line is lost; fetch starts again from it
      if (pf2_valid) ptr = pf2_idx;
      pf2_valid = 1'b0;
    end else if (pf2_valid && ctl_pending(pf2_idx)) begin
      // the line after a control write was fetched before the write committed: the refetch
      // kills it
      ctl         = q[pf2_idx].ctl;
      cur_ctl     = 1'b1;
      ctl_done    = pf2_idx;
      in.kill     = 1'b1;
      cur_f2_kill = 1'b1;
      ptr         = pf2_idx;
    end else if (!pf2_valid && ctl_pending(ptr)) begin
      ctl      = q[ptr].ctl;
      cur_ctl  = 1'b1;
      ctl_done = ptr;
    end else if (pf2_valid && rng.chance(cfg.p_kill)) begin
      in.kill     = 1'b1;
      cur_f2_kill = 1'b1;
      ptr         = pf2_idx;
    end
    cur_f2_done = in.rst_n && pf2_valid && !in.kill;
    if (cur_ctl && ctl[CTL_B_LOCKSET]) lock = ctl[CTL_B_LOCKVAL];
    h             = pf2_valid ? pf2_idx : ptr;
    in.arm        = q[h].arm;
    in.start      = q[h].start;
    in.last       = q[h].last;
    in.lock_mode  = lock;
    in.inval_all  = cur_ctl && ctl[CTL_B_INVAL];
    in.unlock_all = cur_ctl && ctl[CTL_B_UNLOCK];
    debug_inputs(in);
    f2_data(in);
    d = model.f2_decide(in);
    // F1: the refetch after a control write reaches F1 in the next cycle
    in.line = q[ptr].line;
    in.fire = in.rst_n && !cur_ctl && rng.chance(cfg.p_fire);
    extra.push_back(q[ptr + 1].line);
    extra.push_back(in.line + 1);
    extra.push_back(q[ptr].start[0][31:3]);
    extra.push_back(q[ptr].start[1][31:3]);
    if (pf2_valid) extra.push_back(q[pf2_idx].line);
    f1_select(in, d, extra);
    truth_f1 = mem(in.line);
    if (in.fire) begin
      cur_fire     = 1'b1;
      cur_fire_idx = ptr;
      pf2_valid    = 1'b1;
      pf2_idx      = ptr;
      ptr++;
    end else begin
      pf2_valid = 1'b0;
    end
    if (in.rst_n && in.inval_all) memgen++;
    return in;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Directed mode
  // -----------------------------------------------------------------------------------------
  local function od_lb_in_t next_directed();
    od_lb_in_t in;
    cur_step = steps.pop_front();
    in       = cur_step.in;
    f2_data(in);
    truth_f1 = mem(in.line);
    if (in.rst_n && in.inval_all) memgen++;
    return in;
  endfunction

  function od_lb_in_t next();
    if (cfg.mode == od_lb_cfg::MODE_PROG) return next_prog();
    if (cfg.mode == od_lb_cfg::MODE_DIRECTED) return next_directed();
    return next_random();
  endfunction

  // Inputs of the reset cycles at the start
  function od_lb_in_t idle();
    od_lb_in_t in;
    in          = '0;
    in.rst_n    = 1'b0;
    in.cand     = '0;
    in.wdata    = rng.next64();
    truth_f1    = '0;
    cur_f2_done = 1'b0;
    cur_f2_kill = 1'b0;
    cur_fire    = 1'b0;
    cur_ctl     = 1'b0;
    return in;
  endfunction
endclass
