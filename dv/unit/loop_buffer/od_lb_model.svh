// od_lb_model: the cycle model of the loop-buffer page, written from the page only.
// State: per line tag, V, E, L and data, per set the fill pointer, the F2 register and the debug
// response register. eval() gives the outputs of a cycle from the state at its start and its
// inputs; step() applies the updates at the end of the cycle in the page's order (F2 register,
// use, allocation, release, unlock all, invalidate all, debug response). Tags and data are not
// reset; 'known' marks a line allocated since the last reset, whose tag and data are defined.
// 'err' records stimulus the page does not allow (a line held twice); that is a testbench fault,
// never a design result.
class od_lb_model;
  bit [TagW-1:0] tag[Sets][Ways];
  bit            v[Sets][Ways];
  bit            e[Sets][Ways];
  bit            l[Sets][Ways];
  bit            p[Sets][Ways];  // lock pending
  // commit register of the design (the commits of the previous cycle)
  bit            cm_valid_q;
  line_t         cm_line_q;
  bit            known[Sets][Ways];
  data_t         data[Sets][Ways];
  int unsigned   ptr[Sets];
  // F2 register
  bit            f2_valid;
  bit            f2_hit;
  int unsigned   f2_way;
  line_t         f2_line;
  // Debug response register
  bit            rsp_valid;
  bit            rsp_have;
  bit            rsp_known;
  line_t         rsp_line;
  bit            rsp_v;
  bit            rsp_e;
  bit            rsp_l;
  data_t         rsp_data;
  string         err;

  function new();
    err = "";
    reset();
    // tags and data start unknown; give them a fixed value so that nothing in the testbench
    // depends on an uninitialised variable
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        tag[s][w]  = '0;
        data[s][w] = '0;
      end
    end
    f2_line  = '0;
    f2_way   = 0;
    f2_hit   = 1'b0;
    rsp_line = '0;
    rsp_data = '0;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Address functions of the page
  // -----------------------------------------------------------------------------------------
  static function int unsigned set_of(line_t a);
    return int'(32'(a) & (Sets - 1));
  endfunction

  static function bit [TagW-1:0] tag_of(line_t a);
    return TagW'(32'(a) >> IdxW);
  endfunction

  static function bit in_itcm(line_t a);
    bit [31:0] addr;
    addr = {a, 3'b000};
    return (addr & ~(Cfg.itcm_bytes - 1)) == Cfg.itcm_base;
  endfunction

  // {itcm_base[31:ItcmW], tag, set}
  function line_t line_at(int unsigned s, int unsigned w);
    bit [31:0] a;
    a = (Cfg.itcm_base >> 3) | (32'(tag[s][w]) << IdxW) | 32'(s);
    return line_t'(a);
  endfunction

  // OR over the loops of arm and start[31:3] <= line <= last[31:3]
  static function bit hold_of(od_lb_in_t in, line_t a);
    bit h;
    h = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (in.arm[i] && (a >= in.start[i][31:3]) && (a <= in.last[i][31:3])) h = 1'b1;
    end
    return h;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Combinational decisions
  // -----------------------------------------------------------------------------------------
  function od_lb_f2_t f2_decide(od_lb_in_t in);
    od_lb_f2_t   d;
    bit          found;
    int unsigned w;
    d       = '0;
    d.s2    = set_of(f2_line);
    d.in2   = in_itcm(f2_line);
    d.hold  = hold_of(in, f2_line);
    d.use_  = f2_valid && f2_hit && !in.kill && !in.fault;
    d.miss  = f2_valid && !f2_hit && d.in2 && !in.kill && !in.fault;
    for (int k = 0; k < Ways; k++) begin
      d.inv[k]  = !v[d.s2][k];
      d.repl[k] = !v[d.s2][k] || (e[d.s2][k] && !l[d.s2][k] && !p[d.s2][k]);
    end
    found = 1'b0;
    for (int k = 0; k < Ways; k++) begin
      w = (ptr[d.s2] + k) % Ways;
      if (!found && d.inv[w]) begin
        d.victim = w;
        found    = 1'b1;
      end
    end
    for (int k = 0; k < Ways; k++) begin
      w = (ptr[d.s2] + k) % Ways;
      if (!found && d.repl[w]) begin
        d.victim = w;
        found    = 1'b1;
      end
    end
    d.alloc = d.miss && (d.repl != 0);
    return d;
  endfunction

  function od_lb_look_t lookup(od_lb_f2_t d, line_t a);
    od_lb_look_t r;
    int unsigned s;
    bit          itcm;
    r    = '0;
    s    = set_of(a);
    itcm = in_itcm(a);
    for (int w = 0; w < Ways; w++) begin
      if (v[s][w] && tag[s][w] == tag_of(a)) begin
        if (d.alloc && s == d.s2 && w == d.victim) begin
          r.masked = 1'b1;
        end else begin
          r.nmatch++;
          r.way = w;
        end
      end
    end
    r.bypass = d.alloc && (a == f2_line);
    if (r.bypass && r.nmatch == 0) r.way = d.victim;
    r.hit       = itcm && (r.nmatch > 0 || r.bypass);
    r.alias_tag = !itcm && (r.nmatch > 0);
    if (r.nmatch > 1 || (r.bypass && r.nmatch > 0)) begin
      err = $sformatf("line %07h would be held twice (%0d matches, bypass %0b)", a, r.nmatch,
                      r.bypass);
    end
    return r;
  endfunction

  // The selected candidate's lookup (hit and way of lk_hit_o)
  function od_lb_look_t selected(od_lb_in_t in, od_lb_f2_t d);
    od_lb_look_t r;
    od_lb_look_t c;
    r = '0;
    for (int k = 0; k < NumLookup; k++) begin
      c = lookup(d, in.cand[k]);
      if (in.sel[k]) r = c;
    end
    return r;
  endfunction

  function od_lb_exp_t eval(od_lb_in_t in);
    od_lb_exp_t  x;
    od_lb_f2_t   d;
    od_lb_look_t r;
    x           = '0;
    d           = f2_decide(in);
    r           = selected(in, d);
    x.lk_hit    = r.hit;
    x.evt_hit   = in.fire && r.hit;
    x.f2_hit    = f2_valid && f2_hit;
    x.f2_rdata  = data[d.s2][f2_way];
    if (x.f2_hit && !known[d.s2][f2_way]) begin
      err = $sformatf("F2 hit on set %0d way %0d, never allocated", d.s2, f2_way);
    end
    x.dbg_valid = rsp_valid;
    x.dbg_have  = rsp_have;
    x.dbg_known = rsp_known;
    x.dbg_line  = rsp_line;
    x.dbg_v     = rsp_v;
    x.dbg_e     = rsp_e;
    x.dbg_l     = rsp_l;
    x.dbg_data  = rsp_data;
    return x;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Updates at the end of a cycle
  // -----------------------------------------------------------------------------------------
  function void reset();
    for (int s = 0; s < Sets; s++) begin
      ptr[s] = 0;
      for (int w = 0; w < Ways; w++) begin
        v[s][w]     = 1'b0;
        e[s][w]     = 1'b0;
        l[s][w]     = 1'b0;
        p[s][w]     = 1'b0;
        known[s][w] = 1'b0;
      end
    end
    f2_valid  = 1'b0;
    cm_valid_q = 1'b0;
    cm_line_q  = '0;
    rsp_valid = 1'b0;
    rsp_have  = 1'b0;
    rsp_known = 1'b0;
  endfunction

  static function int unsigned dbg_set_of(od_lb_in_t in);
    return (IdxW > 0) ? int'(in.dbg_set) : 0;
  endfunction

  static function int unsigned dbg_way_of(od_lb_in_t in);
    return (WayW > 0) ? int'(in.dbg_way) : 0;
  endfunction

  function void step(od_lb_in_t in);
    od_lb_f2_t   d;
    od_lb_look_t r;
    int unsigned ds;
    int unsigned dw;
    bit          c_known;
    line_t       c_line;
    bit          c_v;
    bit          c_e;
    bit          c_l;
    data_t       c_data;
    int unsigned cm_s;
    int          cm_w;
    if (!in.rst_n) begin
      reset();
      return;
    end
    d = f2_decide(in);
    r = selected(in, d);
    // 7 (captured first): the debug line as it is during this cycle
    ds      = dbg_set_of(in);
    dw      = dbg_way_of(in);
    c_known = known[ds][dw];
    c_line  = line_at(ds, dw);
    c_v     = v[ds][dw];
    c_e     = e[ds][dw];
    c_l     = l[ds][dw];
    c_data  = data[ds][dw];
    // 4 (found first, on the state at the start of the cycle): the pending way of the commit,
    // not the way this cycle's allocation overwrites
    cm_s = set_of(cm_line_q);
    cm_w = -1;
    if (cm_valid_q && in_itcm(cm_line_q)) begin
      for (int w = 0; w < Ways; w++) begin
        if (v[cm_s][w] && p[cm_s][w] && (tag[cm_s][w] == tag_of(cm_line_q)) &&
            !(d.alloc && (cm_s == d.s2) && (w == int'(d.victim)))) cm_w = w;
      end
    end
    // 2: use
    if (d.use_) e[d.s2][f2_way] = !d.hold;
    // 3: allocation
    if (d.alloc) begin
      tag[d.s2][d.victim]   = tag_of(f2_line);
      v[d.s2][d.victim]     = 1'b1;
      e[d.s2][d.victim]     = !d.hold;
      l[d.s2][d.victim]     = 1'b0;
      p[d.s2][d.victim]     = in.lock_mode;
      data[d.s2][d.victim]  = in.wdata;
      known[d.s2][d.victim] = 1'b1;
      ptr[d.s2]             = (d.victim + 1) % Ways;
    end
    // 4: lock at commit
    if (cm_w >= 0) begin
      l[cm_s][cm_w] = 1'b1;
      p[cm_s][cm_w] = 1'b0;
    end
    // 5: release
    if (in.arm == 2'b00) begin
      for (int s = 0; s < Sets; s++) for (int w = 0; w < Ways; w++) e[s][w] = 1'b1;
    end
    // 6: pending end
    if (!in.lock_mode || in.unlock_all || in.inval_all) begin
      for (int s = 0; s < Sets; s++) for (int w = 0; w < Ways; w++) p[s][w] = 1'b0;
    end
    // 9: commit register
    cm_valid_q = in.cm_valid;
    cm_line_q  = in.cm_line;
    // 7, 8: unlock all, invalidate all
    if (in.unlock_all) begin
      for (int s = 0; s < Sets; s++) for (int w = 0; w < Ways; w++) l[s][w] = 1'b0;
    end
    if (in.inval_all) begin
      for (int s = 0; s < Sets; s++) for (int w = 0; w < Ways; w++) v[s][w] = 1'b0;
    end
    // 7: debug response register
    rsp_valid = in.dbg_req;
    if (in.dbg_req) begin
      rsp_have  = 1'b1;
      rsp_known = c_known;
      rsp_line  = c_line;
      rsp_v     = c_v;
      rsp_e     = c_e;
      rsp_l     = c_l;
      rsp_data  = c_data;
    end
    // 1: F2 register (read above by items 2 and 3, so written last here)
    f2_valid = in.fire;
    if (in.fire) begin
      f2_line = in.line;
      f2_hit  = r.hit;
      f2_way  = r.hit ? r.way : 0;
    end
  endfunction

  // -----------------------------------------------------------------------------------------
  // Queries for the stimulus and the measurements (no effect on the state)
  // -----------------------------------------------------------------------------------------
  function int unsigned num_valid();
    int unsigned n;
    n = 0;
    for (int s = 0; s < Sets; s++) for (int w = 0; w < Ways; w++) n += v[s][w];
    return n;
  endfunction

  // Valid ways of set s that no allocation can take: locked, or held (E = 0)
  function int unsigned num_protected(int unsigned s);
    int unsigned n;
    n = 0;
    for (int w = 0; w < Ways; w++) n += (v[s][w] && (l[s][w] || !e[s][w]));
    return n;
  endfunction

  function bit all_locked(int unsigned s);
    bit a;
    a = 1'b1;
    for (int w = 0; w < Ways; w++) a &= v[s][w] && l[s][w];
    return a;
  endfunction
endclass
