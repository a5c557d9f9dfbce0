// od_ic_cfg: the named seeds of the instruction-cache unit bench. A seed is a name (it also
// seeds the random source), a mode and stimulus knobs (probabilities in 1/1000). Directed seeds
// run one scenario of od_ic_dir; serial seeds run random operations one at a time against the
// exact model; stress seeds run concurrent requests, kills and operations with back-pressure
// and checks that need no prediction of the hit/miss decisions.
class od_ic_cfg;
  typedef enum int {
    MODE_DIR,
    MODE_SERIAL,
    MODE_STRESS
  } mode_e;

  string       name;
  mode_e       mode;
  int unsigned ops;        // operations (serial) or cycles (stress)
  int unsigned ntags;      // footprint: tags per set
  int unsigned nsets;      // footprint: sets
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned p_ready;
  int unsigned p_gap;
  int unsigned p_pair;
  int unsigned p_req;      // stress: a request per cycle
  int unsigned p_kill;     // stress: a kill per cycle; serial: a refetch kill with a request
  int unsigned p_op;       // maintenance or control operation
  int unsigned p_dbg;      // debug inspection
  int unsigned p_err;      // fetch lines of the footprint answering with an error
  int unsigned p_inj;      // serial: an injection armed
  int unsigned p_memw;     // serial: a line of code rewritten
  bit          pfen;       // next-line prefetch on at the start
  bit          locks;      // lock-mask changes allowed
  bit          byp_pairs;  // line pairs of bypass class (two single reads) requested

  function new(string name, mode_e mode, int unsigned ops);
    this.name = name;
    this.mode = mode;
    this.ops  = ops;
    ntags     = 4;
    nsets     = 4;
    lat_min   = 1;  // AXI: R after the AR handshake
    lat_max   = 8;
    p_ready   = 700;
    p_gap     = 100;
    p_pair    = 250;
    p_req     = 600;
    p_kill    = 40;
    p_op      = 60;
    p_dbg     = 30;
    p_err     = 0;
    p_inj     = 0;
    p_memw    = 0;
    pfen      = 1'b0;
    locks     = 1'b0;
    byp_pairs = 1'b1;
  endfunction

  static function void all(ref od_ic_cfg l[$]);
    od_ic_cfg c;
    string    d[$];
    d = '{"regs", "timing", "replace", "lock", "maint", "redirect", "ncwin", "parity",
          "referr", "prefetch", "dbg"};
    foreach (d[i]) begin
      c = new(d[i], MODE_DIR, 0);
      l.push_back(c);
    end
    c = new("serial_basic", MODE_SERIAL, 1500);
    l.push_back(c);
    c = new("serial_pf", MODE_SERIAL, 1500);
    c.pfen = 1'b1;
    l.push_back(c);
    c = new("serial_lock", MODE_SERIAL, 1500);
    c.locks = 1'b1;
    c.ntags = 5;
    l.push_back(c);
    c = new("serial_err", MODE_SERIAL, 1500);
    c.p_err = 60;
    c.p_memw = 20;
    l.push_back(c);
    c = new("serial_inj", MODE_SERIAL, 1500);
    c.p_inj = 30;
    c.nsets = 2;
    l.push_back(c);
    c = new("serial_slow", MODE_SERIAL, 800);
    c.lat_min = 10;
    c.lat_max = 40;
    c.p_ready = 300;
    c.p_gap = 300;
    c.pfen = 1'b1;
    c.locks = 1'b1;
    c.p_memw = 20;
    l.push_back(c);
    c = new("stress_basic", MODE_STRESS, 20000);
    l.push_back(c);
    // the same mixes without bypass pairs (every other check of a stress seed still runs)
    c = new("serial_nbp", MODE_SERIAL, 1500);
    c.pfen = 1'b1;
    c.locks = 1'b1;
    c.p_err = 40;
    c.p_inj = 20;
    c.p_memw = 20;
    c.byp_pairs = 1'b0;
    l.push_back(c);
    c = new("stress_nbp", MODE_STRESS, 20000);
    c.p_kill = 100;
    c.p_err = 40;
    c.pfen = 1'b1;
    c.locks = 1'b1;
    c.byp_pairs = 1'b0;
    l.push_back(c);
    c = new("stress_nbp_slow", MODE_STRESS, 20000);
    c.lat_min = 5;
    c.lat_max = 40;
    c.p_ready = 300;
    c.p_gap = 300;
    c.byp_pairs = 1'b0;
    l.push_back(c);
    c = new("stress_kill", MODE_STRESS, 20000);
    c.p_kill = 150;
    c.pfen = 1'b1;
    l.push_back(c);
    c = new("stress_fast", MODE_STRESS, 20000);
    c.lat_max = 1;
    c.p_ready = 1000;
    c.p_gap = 0;
    c.p_req = 900;
    l.push_back(c);
    c = new("stress_slow", MODE_STRESS, 20000);
    c.lat_min = 5;
    c.lat_max = 60;
    c.p_ready = 250;
    c.p_gap = 400;
    c.pfen = 1'b1;
    c.locks = 1'b1;
    l.push_back(c);
    c = new("stress_err", MODE_STRESS, 20000);
    c.p_err = 80;
    c.p_op = 120;
    c.locks = 1'b1;
    l.push_back(c);
    c = new("stress_wide", MODE_STRESS, 20000);
    c.ntags = 6;
    c.nsets = 24;
    c.pfen = 1'b1;
    l.push_back(c);
    // cycle-exact directed scenarios (od_ic_cyc), after the others so that the per-seed
    // simulator seeds of run.sh (the position in this list) stay as they were
    d = '{"invl_order", "dbg_timing", "pf_timing", "pf_busy", "byp_kill", "dbg_b2b",
          "perr_two", "pchk_probe", "byp_kill_burst", "pchk_pf_dup", "pchk_nl_dup", "nlpf_busy",
          "nlpf_held", "nlpf_free", "invl_lfb"};
    foreach (d[i]) begin
      c = new(d[i], MODE_DIR, 0);
      l.push_back(c);
    end
  endfunction

  static function od_ic_cfg by_name(string n);
    od_ic_cfg l[$];
    all(l);
    foreach (l[i]) if (l[i].name == n) return l[i];
    return null;
  endfunction

  static function void names(ref string n[$]);
    od_ic_cfg l[$];
    all(l);
    foreach (l[i]) n.push_back(l[i].name);
  endfunction
endclass
