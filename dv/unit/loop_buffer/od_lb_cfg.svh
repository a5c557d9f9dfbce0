// od_lb_cfg: the named seeds of the loop-buffer unit testbench. A seed is a name (it also seeds
// the random source) and a set of stimulus knobs; probabilities are in 1/1000. Random seeds
// draw every input each cycle from line pools; program seeds run fetch programs (straight code,
// hardware-loop nests, locked while-loops) line by line. The events a seed must produce follow
// from its knobs (required()), so a stimulus change that stops producing an event fails the
// seed instead of silently checking less.
class od_lb_cfg;
  typedef enum int {
    MODE_RANDOM,  // every input drawn each cycle
    MODE_PROG,    // fetch programs
    MODE_DIRECTED // the scenarios of od_lb_dir with expectations worked out by hand
  } mode_e;

  string       name;
  mode_e       mode;
  int unsigned cycles;
  // F1 and F2
  int unsigned p_fire;      // F1 fires
  int unsigned p_kill;      // F2 line discarded (redirect or refetch)
  int unsigned p_fault;     // F2 line is a fault line (random mode)
  int unsigned p_sel0;      // the F1 address is none of the candidates (when legal)
  // Random mode: where the F1 line comes from
  int unsigned pool_lines;  // distinct ITCM lines of the pool
  int unsigned pool_sets;   // sets the pool is drawn from (0: all)
  int unsigned p_same;      // the F2 line again (bypass when it allocates)
  int unsigned p_victim;    // the line the F2 allocation is about to overwrite
  int unsigned p_resident;  // a valid line of the buffer
  int unsigned p_repeat;    // one of the last lines fetched
  int unsigned p_alias;     // a non-ITCM line with the set and tag of a valid line
  int unsigned p_far;       // any address
  // Random mode: loops and control
  int unsigned p_hwl;       // per cycle: new loop ranges and arm bits
  int unsigned p_arm;       // an arm bit is set at such a change
  int unsigned p_lock_tgl;  // lock mode changes
  int unsigned p_lock_on;   // share of cycles with lock mode on
  int unsigned p_unlock;
  int unsigned p_inval;
  // Both modes
  int unsigned p_dbg;       // debug read
  int unsigned p_dbg_f2;    // a debug read targets the F2 line's set
  int unsigned p_reset;     // start of a reset pulse
  int unsigned test_en;     // 0 off, 1 on, 2 random per cycle
  // Program mode: segment weights and sizes
  int unsigned w_straight;
  int unsigned w_axi;       // straight code outside the ITCM
  int unsigned w_single;    // one hardware loop
  int unsigned w_nested;    // two nested hardware loops
  int unsigned w_while;     // locked while-loop, other code, reruns
  int unsigned body_min;    // loop body lines
  int unsigned body_max;
  int unsigned count_max;   // loop count
  int unsigned p_ctl;       // a control write (lock, unlock, invalidate) between segments
  bit          sweep;       // single loops of every body length 1..body_max in turn
  bit          fir;         // FIR-shaped nests only (long inner loop, short outer body)
  // Targets
  int unsigned min_repeat;  // body fetches after first use that must be measured
  int unsigned min_rerun;   // fetches of locked while bodies that must be measured
  int unsigned min_pass;    // passes of loops longer than the buffer that must be measured

  function new(string name);
    this.name  = name;
    mode       = MODE_RANDOM;
    cycles     = 200000;
    p_fire     = 800;
    p_kill     = 40;
    p_fault    = 20;
    p_sel0     = 40;
    pool_lines = 3 * Lines;
    pool_sets  = 0;
    p_same     = 60;
    p_victim   = 60;
    p_resident = 300;
    p_repeat   = 200;
    p_alias    = 30;
    p_far      = 20;
    p_hwl      = 20;
    p_arm      = 600;
    p_lock_tgl = 5;
    p_lock_on  = 300;
    p_unlock   = 4;
    p_inval    = 3;
    p_dbg      = 300;
    p_dbg_f2   = 300;
    p_reset    = 0;
    test_en    = 0;
    w_straight = 30;
    w_axi      = 5;
    w_single   = 30;
    w_nested   = 25;
    w_while    = 10;
    body_min   = 1;
    body_max   = 40;
    count_max  = 6;
    p_ctl      = 100;
    sweep      = 1'b0;
    fir        = 1'b0;
    min_repeat = 0;
    min_rerun  = 0;
    min_pass   = 0;
  endfunction

  static function void names(ref string n[$]);
    n = {"directed", "rand_mix", "rand_conflict", "rand_lock", "rand_ctl", "rand_reset", "rand_dbg",
         "rand_alias", "rand_scan", "prog_loops", "prog_while", "prog_mix", "prog_sweep",
         "prog_reset", "fir", "fir_stall"};
  endfunction

  local function void prog_defaults();
    mode     = MODE_PROG;
    p_fault  = 0;
    p_kill   = 20;
    p_fire   = 850;
    p_sel0   = 30;
  endfunction

  static function od_lb_cfg by_name(string n);
    od_lb_cfg c;
    c = new(n);
    case (n)
      "directed": begin
        c.mode    = MODE_DIRECTED;
        c.p_dbg   = 0;
        c.p_reset = 0;
      end
      "rand_mix": ;
      "rand_conflict": begin
        // few sets, many lines per set: evictions, victim order, masked lookups
        c.pool_sets  = 2;
        c.pool_lines = 6 * Ways;
        c.p_victim   = 150;
        c.p_same     = 100;
      end
      "rand_lock": begin
        // long lock-mode phases and rare unlocks: sets fill with locked lines, pass-through
        c.p_lock_tgl = 2;
        c.p_lock_on  = 700;
        c.p_unlock   = 1;
        c.p_inval    = 1;
        c.pool_sets  = (Sets > 2) ? Sets / 2 : 1;
      end
      "rand_ctl": begin
        c.p_kill   = 150;
        c.p_fault  = 100;
        c.p_unlock = 40;
        c.p_inval  = 30;
        c.p_hwl    = 100;
      end
      "rand_reset": begin
        c.p_reset = 4;
        c.test_en = 2;
      end
      "rand_dbg": begin
        c.p_dbg    = 1000;
        c.p_dbg_f2 = 500;
      end
      "rand_alias": begin
        c.p_alias = 200;
        c.p_far   = 100;
        c.p_sel0  = 200;
      end
      "rand_scan": begin
        c.test_en = 1;
        c.p_fire  = 1000;
      end
      "prog_loops": begin
        c.prog_defaults();
        c.w_while    = 0;
        c.p_ctl      = 30;
        c.min_repeat = 2000;
        c.min_pass   = 2;
      end
      "prog_while": begin
        c.prog_defaults();
        c.w_while    = 60;
        c.w_single   = 10;
        c.w_nested   = 10;
        c.body_max   = Lines + 4;
        c.min_rerun  = 300;
        c.min_repeat = 200;
      end
      "prog_mix": begin
        c.prog_defaults();
        c.p_kill     = 60;
        c.p_ctl      = 250;
        c.min_repeat = 1000;
        c.min_rerun  = 50;
      end
      "prog_sweep": begin
        // single loops of 1 .. 40 lines in turn, no kills: the fit boundary at lb_lines
        c.prog_defaults();
        c.sweep      = 1'b1;
        c.p_kill     = 0;
        c.p_sel0     = 0;
        c.count_max  = 4;
        c.min_repeat = 1000;
        c.min_pass   = 20;
      end
      "prog_reset": begin
        c.prog_defaults();
        c.p_reset = 2;
        c.test_en = 2;
      end
      "fir": begin
        // FIR-shaped nests, fetch firing every cycle, no redirects: after the first iteration
        // no fetch of the body may read the ITCM
        c.prog_defaults();
        c.fir        = 1'b1;
        c.p_fire     = 1000;
        c.p_kill     = 0;
        c.p_sel0     = 0;
        c.p_ctl      = 0;
        c.min_repeat = 20000;
      end
      "fir_stall": begin
        c.prog_defaults();
        c.fir        = 1'b1;
        c.p_fire     = 700;
        c.p_kill     = 30;
        c.p_ctl      = 0;
        c.min_repeat = 10000;
      end
      default: c = null;
    endcase
    return c;
  endfunction

  // Events this seed must produce
  function void required(ref string ev[$]);
    ev = {"fire", "hit", "alloc_invalid", "dbg_read"};
    if (mode == MODE_DIRECTED) begin
      ev = {ev, "alloc_evict", "pass_through", "bypass_hit", "victim_masked", "use_held",
            "release", "lock_alloc", "unlock", "inval", "hit_then_inval", "not_itcm",
            "held_full_pass", "locked_full_pass", "alloc_inval_same", "dir_complete"};
    end else if (mode == MODE_RANDOM) begin
      ev = {ev, "alloc_evict", "pass_through", "bypass_hit", "victim_masked", "use_held",
            "use_free", "release", "kill_hit", "kill_miss", "fault", "lock_alloc", "unlock",
            "inval", "hit_then_inval", "not_itcm", "held_full_pass", "dbg_valid_line"};
      if (p_lock_on >= 300) ev = {ev, "locked_full_pass", "alloc_inval_same"};
      if (p_sel0 >= 100) ev = {ev, "sel_zero"};
      if (p_alias >= 100) ev = {ev, "alias_tag"};
      if (p_reset > 0) ev = {ev, "reset_traffic"};
      if (test_en != 0) ev = {ev, "test_en_alloc"};
    end else begin
      ev = {ev, "use_held", "release", "nest", "dbg_valid_line"};
      if (!fir) ev = {ev, "single", "pass_through"};
      if (!fir && !sweep && w_nested > 0) ev = {ev, "nested"};
      if (w_while > 0 && !fir && !sweep) ev = {ev, "while_locked", "locked_full_pass"};
      if (p_kill > 0) ev = {ev, "kill_hit", "kill_miss"};
      if (p_ctl > 0 && !fir && !sweep) ev = {ev, "inval", "unlock"};
      if (p_reset > 0) ev = {ev, "reset_traffic"};
      if (fir) ev = {ev, "one_line_body"};
      if (sweep) ev = {ev, "one_line_body", "body_over_buffer"};
    end
  endfunction
endclass
