// od_lb_meas: checks of the loop-buffer page's stated properties that do not go through the
// cycle model of od_lb_model.
// E-bit property (both modes): a debug read of a valid line X must show E = 0 exactly when X's
// last use was held (its loop had remaining iterations) and no cycle since had every arm bit at
// 0. Only the inputs are used: the use cycle of a line, its hold, the release cycles.
// Program mode targets:
// * nest fit (the FIR acceptance target "no ITCM reads after the first iteration"): in a
//   hardware-loop nest whose lines fit in the ways the nest can take (per set, the nest's lines
//   at most the ways not locked or held by other lines when the nest starts), every F1 fetch of
//   a line already used in this nest must hit;
// * per-pass count: in the middle passes (neither first nor last) of one loop, the hits per pass
//   are, summed over sets, min(body lines of the set, ways free when the loop started);
// * locked while-loop: after invalidate, lock mode on, one pass and lock mode off, every later
//   fetch of a body that fits in the buffer hits, whatever code ran in between.
// A reset voids the measurements of every segment issued so far.
class od_lb_meas;
  local od_lb_cfg     cfg;
  local od_lb_gen     gen;
  local od_lb_model   model;
  // E-bit property
  local int unsigned  use_cyc[line_t];
  local bit           use_hold[line_t];
  local int unsigned  prv_cyc[line_t];
  local bit           prv_hold[line_t];
  local bit           prv_ok[line_t];
  local int           rel_last;
  local int           rel_prev;
  local bit           m_f2_valid;
  local line_t        m_f2_line;
  // Targets
  local bit           snap_done[int unsigned];
  local bit           fit[int unsigned];
  local int unsigned  exp_hits[int unsigned];
  local int unsigned  nlines[int unsigned];
  local int unsigned  done_seg[line_t];
  local int unsigned  void_upto;
  local bit           ps_open;
  local int unsigned  ps_seg;
  local int unsigned  ps_pass;
  local int unsigned  ps_hits;
  local int unsigned  ps_cnt;
  // Results
  int unsigned        repeat_n;
  int unsigned        repeat_hit;
  int unsigned        rerun_n;
  int unsigned        rerun_hit;
  int unsigned        pass_n;
  int unsigned        e_checks;
  int unsigned        counts[string];
  string              errs[$];

  function new(od_lb_cfg cfg, od_lb_gen gen, od_lb_model model);
    this.cfg   = cfg;
    this.gen   = gen;
    this.model = model;
    void_upto  = 0;
    repeat_n   = 0;
    repeat_hit = 0;
    rerun_n    = 0;
    rerun_hit  = 0;
    pass_n     = 0;
    e_checks   = 0;
    clear();
  endfunction

  local function void count(string ev);
    if (counts.exists(ev)) counts[ev]++;
    else counts[ev] = 1;
  endfunction

  local function void clear();
    use_cyc.delete();
    use_hold.delete();
    prv_cyc.delete();
    prv_hold.delete();
    prv_ok.delete();
    done_seg.delete();
    rel_last   = -1;
    rel_prev   = -1;
    m_f2_valid = 1'b0;
    ps_open    = 1'b0;
  endfunction

  local static function bit held(od_lb_in_t in, line_t a);
    for (int i = 0; i < 2; i++) begin
      if (in.arm[i] && in.start[i][31:3] <= a && a <= in.last[i][31:3]) return 1'b1;
    end
    return 1'b0;
  endfunction

  local function void error(int unsigned t, string m);
    errs.push_back($sformatf("cycle %0d: %s", t, m));
  endfunction

  // The nest starting at item idx: its lines, the ways it can take, fit and per-pass hits
  local function void snapshot(int unsigned seg, int unsigned idx);
    bit          lines[line_t];
    int unsigned n_s[Sets];
    int unsigned u_s[Sets];
    int unsigned e;
    int unsigned s;
    bit          ok;
    for (int k = 0; k < Sets; k++) begin
      n_s[k] = 0;
      u_s[k] = 0;
    end
    ok = 1'b1;
    for (int i = idx; i < gen.q.size() && gen.q[i].seg == seg && gen.q[i].kind == K_NEST; i++) begin
      if (!lines.exists(gen.q[i].line)) begin
        lines[gen.q[i].line] = 1'b1;
        n_s[od_lb_model::set_of(gen.q[i].line)]++;
        ok &= od_lb_model::in_itcm(gen.q[i].line);
      end
    end
    for (int k = 0; k < Sets; k++) begin
      for (int w = 0; w < Ways; w++) begin
        if (model.v[k][w] && (model.l[k][w] || !model.e[k][w]) &&
            !lines.exists(model.line_at(k, w))) begin
          u_s[k]++;
        end
      end
    end
    e = 0;
    for (int k = 0; k < Sets; k++) begin
      ok &= n_s[k] + u_s[k] <= Ways;
      e += (n_s[k] < Ways - u_s[k]) ? n_s[k] : Ways - u_s[k];
    end
    snap_done[seg] = 1'b1;
    fit[seg]       = ok;
    exp_hits[seg]  = e;
    nlines[seg]    = lines.num();
  endfunction

  local function void close_pass(int unsigned t);
    int unsigned b;
    ps_open = 1'b0;
    b       = gen.prog.body_len[ps_seg];
    pass_n++;
    count("single");
    if (exp_hits[ps_seg] < b) count("body_over_buffer");
    if (ps_cnt != b) begin
      error(t, $sformatf("testbench: pass %0d of loop %0d completed %0d lines of %0d", ps_pass,
                         ps_seg, ps_cnt, b));
    end else if (ps_hits != exp_hits[ps_seg]) begin
      error(t, $sformatf("pass %0d of the %0d-line loop %0d: %0d lines hit, %0d expected",
                         ps_pass, b, ps_seg, ps_hits, exp_hits[ps_seg]));
    end
  endfunction

  // One cycle: in are its inputs, the rest the design's outputs of the cycle
  function void cycle(int unsigned t, od_lb_in_t in, bit lk_hit, bit f2_hit, bit dbg_valid,
                      line_t dbg_line, bit dbg_v, bit dbg_e);
    od_lb_item_t it;
    int unsigned u;
    bit          h;
    bit          have;
    int          r;
    bit          e_exp;
    // The response of this cycle shows the line as it was in cycle t-1, after the updates of
    // cycle t-2 and before; what cycle t-1 changed is set aside in prv_* and rel_prev.
    if (in.rst_n && dbg_valid && dbg_v && use_cyc.exists(dbg_line)) begin
      have = 1'b1;
      u    = use_cyc[dbg_line];
      h    = use_hold[dbg_line];
      if (u == t - 1) begin
        have = prv_ok[dbg_line];
        u    = prv_cyc[dbg_line];
        h    = prv_hold[dbg_line];
      end
      r = (rel_last == int'(t) - 1) ? rel_prev : rel_last;
      if (have) begin
        e_exp = !(h && r < int'(u));
        e_checks++;
        if (!h) count("e_free_seen");
        else if (!e_exp) count("e_held_seen");
        else count("e_released_seen");
        if (dbg_e != e_exp) begin
          error(t, $sformatf({"debug read of line %07h: E=%0b, expected %0b (last use in cycle ",
                              "%0d %s, last release %s)"}, dbg_line, dbg_e, e_exp, u,
                             h ? "held" : "not held",
                             (r < 0) ? "none since reset" : $sformatf("in cycle %0d", r)));
        end
      end
    end
    if (!in.rst_n) begin
      clear();
      void_upto = gen.prog.seg_count();
      return;
    end
    if (in.arm == 2'b00) begin
      rel_prev = rel_last;
      rel_last = t;
    end
    if (m_f2_valid && !in.kill && !in.fault && od_lb_model::in_itcm(m_f2_line)) begin
      prv_ok[m_f2_line] = use_cyc.exists(m_f2_line);
      if (prv_ok[m_f2_line]) begin
        prv_cyc[m_f2_line]  = use_cyc[m_f2_line];
        prv_hold[m_f2_line] = use_hold[m_f2_line];
      end
      use_cyc[m_f2_line]  = t;
      use_hold[m_f2_line] = held(in, m_f2_line);
    end
    m_f2_valid = in.fire;
    m_f2_line  = in.line;
    if (cfg.mode != od_lb_cfg::MODE_PROG) return;
    // F2 completion
    if (gen.cur_f2_done) begin
      it = gen.q[gen.cur_f2_idx];
      if (ps_open && (it.seg != ps_seg || 32'(it.pass) != ps_pass)) close_pass(t);
      if (it.kind == K_NEST && it.seg > void_upto) begin
        if (!snap_done.exists(it.seg)) snapshot(it.seg, gen.cur_f2_idx);
        done_seg[it.line] = it.seg;
        if (gen.prog.single[it.seg] && it.pass >= 16'd2 && it.pass < it.npass) begin
          if (!ps_open) begin
            ps_open = 1'b1;
            ps_seg  = it.seg;
            ps_pass = 32'(it.pass);
            ps_hits = 0;
            ps_cnt  = 0;
          end
          ps_cnt++;
          ps_hits += f2_hit;
        end
      end
    end
    // F1 fetch
    if (gen.cur_fire) begin
      it = gen.q[gen.cur_fire_idx];
      if (it.kind == K_NEST && it.seg > void_upto && snap_done.exists(it.seg) && fit[it.seg] &&
          done_seg.exists(it.line) && done_seg[it.line] == it.seg) begin
        repeat_n++;
        count("nest");
        if (nlines[it.seg] == 1) count("one_line_body");
        if (!gen.prog.single[it.seg]) count("nested");
        if (lk_hit) begin
          repeat_hit++;
        end else begin
          error(t, $sformatf({"ITCM read: line %07h of the %0d-line loop nest %0d, pass %0d ",
                              "of %0d, was used in this nest before and must hit"}, it.line,
                             nlines[it.seg], it.seg, it.pass, it.npass));
        end
      end
      if (it.kind == K_WRERUN && it.seg > void_upto && gen.prog.wfit[it.seg]) begin
        rerun_n++;
        count("while_locked");
        if (lk_hit) begin
          rerun_hit++;
        end else begin
          error(t, $sformatf("ITCM read: line %07h of the locked while-loop %0d, pass %0d",
                             it.line, it.seg, it.pass));
        end
      end
    end
  endfunction
endclass
