// od_lb_dir: the directed sequence of the loop-buffer unit testbench. Every scenario works in
// one set S; its expected hits, F2 hits and debug responses are worked out by hand from the
// loop-buffer page (listed with each scenario) and checked in addition to the model:
//   1 one-line loop: second fetch hits through the bypass, E stays 0 while armed, 1 after release
//   2 fill order: invalid ways first from the fill pointer, then the oldest executed line
//   3 held lines are not replaced: a miss in a set full of held lines passes through
//   4 locked lines are not replaced until unlock all (each line of the locked pass commits in
//     the cycle it is allocated, so it is locked in the next cycle)
//   5 a hit in the cycle of invalidate all still delivers its data; the line misses after
//   6 the way the F2 allocation overwrites does not hit in that cycle
//   7 a non-ITCM line with the set and tag of a held line misses
//   8 reset empties the buffer
//   9 a debug read in the allocation cycle shows the line before the allocation
//  10 unlock all and invalidate all also act on the line allocated in their cycle (it is
//     left unlocked: both end the lock-pending state)
class od_lb_dir;
  local od_lb_rng    rng;
  local int unsigned sidx;
  local int unsigned cidx;
  local bit [1:0]    arm;
  local parcel_t     start[2];
  local parcel_t     last[2];
  local bit          lock;
  local bit [7:0]    scen;

  function new(od_lb_rng rng);
    this.rng = rng;
    sidx     = 1 % Sets;
    cidx     = 0;
    arm      = 2'b00;
    lock     = 1'b0;
    scen     = 0;
    for (int i = 0; i < 2; i++) begin
      start[i] = '0;
      last[i]  = '0;
    end
  endfunction

  // Line k of set S (tag k)
  function line_t ln(int unsigned k);
    return line_t'((Cfg.itcm_base >> 3) | (k << IdxW) | sidx);
  endfunction

  local function od_lb_step_t blank();
    od_lb_step_t st;
    st               = '0;
    st.in.rst_n      = 1'b1;
    st.in.arm        = arm;
    st.in.start      = {start[1], start[0]};
    st.in.last       = {last[1], last[0]};
    st.in.lock_mode  = lock;
    st.in.line       = ln(1000);
    for (int c = 0; c < NumLookup; c++) begin
      // other candidates lie in another set and are never selected
      st.in.cand[c] = line_t'((Cfg.itcm_base >> 3) | (rng.below(64) << IdxW) |
                              ((sidx + 1) % Sets));
    end
    st.in.cand[0] = st.in.line;
    st.in.sel     = '0;
    st.in.dbg_set = IdxPW'(rng.below(Sets));
    st.in.dbg_way = WayPW'(rng.below(Ways));
    st.scen       = scen;
    return st;
  endfunction

  local function void idle(ref od_lb_step_t q[$], input int unsigned n = 1);
    for (int i = 0; i < n; i++) q.push_back(blank());
  endfunction

  local function od_lb_step_t fetch_step(line_t a, bit chk, bit exp);
    od_lb_step_t st;
    st               = blank();
    cidx             = (cidx + 1) % NumLookup;
    st.in.fire       = 1'b1;
    st.in.line       = a;
    st.in.cand[0]    = line_t'((Cfg.itcm_base >> 3) | ((sidx + 1) % Sets));
    st.in.cand[cidx] = a;
    st.in.sel        = NumLookup'(1) << cidx;
    st.chk_hit       = chk;
    st.exp_hit       = exp;
    return st;
  endfunction

  local function void fetch(ref od_lb_step_t q[$], input line_t a, input bit exp);
    q.push_back(fetch_step(a, 1'b1, exp));
  endfunction

  // Debug read of (S, w) now; its response, checked in the next cycle, shows the line as it is
  // in this cycle
  local function void read(ref od_lb_step_t q[$], input int unsigned w, input bit v,
                           input bit e, input bit l, input line_t a, input bit chk_line);
    od_lb_step_t st;
    st            = blank();
    st.in.dbg_req = 1'b1;
    st.in.dbg_set = IdxPW'(sidx);
    st.in.dbg_way = WayPW'(w);
    q.push_back(st);
    st          = blank();
    st.chk_rsp  = 1'b1;
    st.exp_v    = v;
    st.exp_e    = e;
    st.exp_l    = l;
    // exp_line of 0 means "not checked" (line 0 is never used here: tags start at 1)
    st.exp_line = chk_line ? a : '0;
    q.push_back(st);
  endfunction

  local function void ctl(ref od_lb_step_t q[$], input bit inval, input bit unlock);
    od_lb_step_t st;
    st               = blank();
    st.in.inval_all  = inval;
    st.in.unlock_all = unlock;
    q.push_back(st);
  endfunction

  function void build(ref od_lb_step_t q[$]);
    od_lb_step_t st;
    // 1: one-line loop, loop 0 over line ln(1), start and last parcel inside the line
    scen     = 1;
    arm      = 2'b01;
    start[0] = {ln(1), 2'b10};
    last[0]  = {ln(1), 2'b11};
    fetch(q, ln(1), 1'b0);
    fetch(q, ln(1), 1'b1);  // bypass: allocated at the end of this cycle
    st        = fetch_step(ln(1), 1'b1, 1'b1);
    st.chk_f2 = 1'b1;
    st.exp_f2 = 1'b1;
    q.push_back(st);
    // set S was empty with its pointer at 0: the line is in way 0, held
    read(q, 0, 1'b1, 1'b0, 1'b0, ln(1), 1'b1);
    arm = 2'b00;  // last pass
    fetch(q, ln(1), 1'b1);
    idle(q);
    read(q, 0, 1'b1, 1'b1, 1'b0, ln(1), 1'b1);
    // 2: fill order. The pointer of S is 1 after the allocation into way 0.
    scen = 2;
    ctl(q, 1'b1, 1'b0);
    for (int k = 0; k <= Ways; k++) fetch(q, ln(10 + k), 1'b0);
    idle(q, 2);
    // line k < Ways went to way (1 + k) mod Ways; line Ways replaced line 0 in way 1
    read(q, 1, 1'b1, 1'b1, 1'b0, ln(10 + Ways), 1'b1);
    for (int k = 1; k < Ways; k++) read(q, (1 + k) % Ways, 1'b1, 1'b1, 1'b0, ln(10 + k), 1'b1);
    fetch(q, ln(10), 1'b0);
    idle(q, 2);
    fetch(q, ln(10 + Ways), 1'b1);
    fetch(q, ln(10), 1'b1);
    // 3: held lines: loop 1 over lines ln(20) .. ln(20 + Ways - 1) (same set, so the range also
    // covers lines of other sets, which are never fetched)
    scen = 3;
    ctl(q, 1'b1, 1'b0);
    arm      = 2'b10;
    start[1] = {ln(20), 2'b01};
    last[1]  = {ln(20 + Ways - 1), 2'b00};
    for (int k = 0; k < Ways; k++) fetch(q, ln(20 + k), 1'b0);
    idle(q, 2);
    fetch(q, ln(40), 1'b0);
    idle(q);
    fetch(q, ln(40), 1'b0);  // passed through: still not in the buffer
    idle(q);
    for (int k = 0; k < Ways; k++) fetch(q, ln(20 + k), 1'b1);
    idle(q);
    arm = 2'b00;  // release
    idle(q);
    fetch(q, ln(40), 1'b0);
    idle(q);
    fetch(q, ln(40), 1'b1);
    // 4: locked lines
    scen = 4;
    lock = 1'b1;
    ctl(q, 1'b1, 1'b0);
    for (int k = 0; k < Ways; k++) fetch(q, ln(50 + k), 1'b0);
    idle(q);
    lock = 1'b0;
    idle(q);
    fetch(q, ln(60), 1'b0);
    idle(q);
    fetch(q, ln(60), 1'b0);
    idle(q);
    fetch(q, ln(50), 1'b1);
    idle(q);
    for (int w = 0; w < Ways; w++) read(q, w, 1'b1, 1'b1, 1'b1, '0, 1'b0);
    ctl(q, 1'b0, 1'b1);
    for (int w = 0; w < Ways; w++) read(q, w, 1'b1, 1'b1, 1'b0, '0, 1'b0);
    fetch(q, ln(60), 1'b0);
    idle(q);
    fetch(q, ln(60), 1'b1);
    // 5: hit in the cycle of invalidate all
    scen = 5;
    idle(q);
    st              = fetch_step(ln(60), 1'b1, 1'b1);
    st.in.inval_all = 1'b1;
    q.push_back(st);
    st        = fetch_step(ln(60), 1'b1, 1'b0);
    st.chk_f2 = 1'b1;
    st.exp_f2 = 1'b1;
    q.push_back(st);
    idle(q);
    fetch(q, ln(60), 1'b1);
    // 6: the victim does not hit. After invalidate all, Ways lines fill the set from the pointer
    // p0 and leave it at p0; the next miss replaces ln(70) in way p0.
    scen = 6;
    ctl(q, 1'b1, 1'b0);
    for (int k = 0; k < Ways; k++) fetch(q, ln(70 + k), 1'b0);
    idle(q, 2);
    fetch(q, ln(80), 1'b0);
    fetch(q, ln(70), 1'b0);  // its way is the victim of this cycle's allocation
    idle(q);
    fetch(q, ln(70), 1'b1);  // allocated again, into way p0 + 1 (replacing ln(71))
    fetch(q, ln(80), 1'b1);
    fetch(q, ln(71), 1'b0);
    // 7: non-ITCM alias of a resident line
    scen = 7;
    idle(q, 2);
    fetch(q, ln(70) + line_t'(ItcmLines), 1'b0);
    idle(q);
    fetch(q, ln(70), 1'b1);
    // 8: reset; ln(70) then goes to way 0 (pointer 0) and leaves the pointer at 1
    scen        = 8;
    st          = blank();
    st.in.rst_n = 1'b0;
    q.push_back(st);
    fetch(q, ln(70), 1'b0);
    idle(q);
    // 9: debug read in the allocation cycle of ln(85), which goes to way 1
    scen = 9;
    fetch(q, ln(85), 1'b0);
    // during F2 of ln(85): still invalid; E is 1 (reset clears it, but every cycle without an
    // armed loop sets it)
    read(q, 1, 1'b0, 1'b1, 1'b0, '0, 1'b0);
    read(q, 1, 1'b1, 1'b1, 1'b0, ln(85), 1'b1);
    // 10: unlock all and invalidate all in the allocation cycle. 4 ways: ln(90) goes to the
    // invalid way 2, ln(91) to way 3; 2 ways: every way is valid and executed, ln(90) replaces
    // way 0 (pointer 0), ln(91) way 1.
    scen = 10;
    lock = 1'b1;
    fetch(q, ln(90), 1'b0);
    ctl(q, 1'b0, 1'b1);
    read(q, (Ways == 2) ? 0 : 2, 1'b1, 1'b1, 1'b0, ln(90), 1'b1);
    fetch(q, ln(91), 1'b0);
    ctl(q, 1'b1, 1'b0);
    // the invalidate also ends the pending state of ln(91), allocated in lock mode in its cycle:
    // never locked
    read(q, (Ways == 2) ? 1 : 3, 1'b0, 1'b1, 1'b0, ln(91), 1'b1);
    lock = 1'b0;
    fetch(q, ln(91), 1'b0);
    idle(q, 3);
  endfunction
endclass
