// od_lb_prog: builder of fetch programs for program mode. A program is the sequence of lines
// fetch delivers (od_lb_item_t), each with the hardware-loop inputs that hold while it is in F2
// and the control write applied before it is fetched. Segments: straight code (in or outside
// the ITCM); one hardware loop; two nested loops (pre lines, inner body, post lines); a locked
// while-loop (invalidate and lock mode on, one pass, lock mode off, other code, reruns).
// hwl_arm_i of a loop is 1 in every pass but its last ("the next arrival at the end takes the
// back edge"); the start and last-parcel registers keep their values between loops. Loop starts
// and last parcels lie at random halfwords of their lines.
class od_lb_prog;
  local od_lb_cfg    cfg;
  local od_lb_rng    rng;
  local int unsigned seg_n;
  local int unsigned sweep_len;
  local parcel_t     reg_start[2];
  local parcel_t     reg_last[2];
  local od_lb_ctl_t  pend_ctl;  // control write for the next segment's first line
  local od_lb_ctl_t  plan[$];   // control writes for the first lines of the segments after it
  // Per segment: the while body fits in the buffer (every line allocated in the locked pass)
  bit                wfit[int unsigned];
  // Per nest: one loop only (the per-pass count of bodies longer than the buffer applies)
  bit                single[int unsigned];
  int unsigned       body_len[int unsigned];

  function new(od_lb_cfg cfg, od_lb_rng rng);
    this.cfg  = cfg;
    this.rng  = rng;
    seg_n     = 0;
    sweep_len = 0;
    pend_ctl  = CTL_NONE;
    plan      = {};
    for (int i = 0; i < 2; i++) begin
      reg_start[i] = parcel_t'(rng.next());
      reg_last[i]  = parcel_t'(rng.next());
    end
  endfunction

  local function od_lb_item_t item(line_t a, bit [1:0] arm, od_lb_kind_e k, int unsigned seg,
                                   int unsigned pass, int unsigned npass);
    od_lb_item_t it;
    it.line  = a;
    it.arm   = arm;
    it.start = {reg_start[1], reg_start[0]};
    it.last  = {reg_last[1], reg_last[0]};
    it.kind  = k;
    it.ctl   = pend_ctl;
    it.seg   = seg;
    it.pass  = 16'(pass);
    it.npass = 16'(npass);
    pend_ctl = CTL_NONE;
    return it;
  endfunction

  // Line a + n (fetch lines are consecutive line addresses)
  local static function line_t ladd(line_t a, int unsigned n);
    return line_t'(32'(a) + n);
  endfunction

  // A random ITCM line such that n lines from it stay in the ITCM
  local function line_t itcm_base_line(int unsigned n);
    return line_t'((Cfg.itcm_base >> 3) + rng.below(ItcmLines - n));
  endfunction

  // A line outside the ITCM (AXI space 0x0001_0000 .. 0x0001_FFFF in both configurations)
  local function line_t axi_base_line(int unsigned n);
    return line_t'((32'h0001_0000 >> 3) + rng.below(8192 - n));
  endfunction

  local function void set_loop(int unsigned i, line_t first, line_t lastl);
    bit [1:0] so;
    bit [1:0] lo;
    so = 2'(rng.below(4));
    lo = 2'(rng.below(4));
    if (first == lastl && lo < so) lo = so;
    reg_start[i] = {first, so};
    reg_last[i]  = {lastl, lo};
  endfunction

  local function void straight(ref od_lb_item_t q[$], input int unsigned n, input bit axi,
                               input od_lb_kind_e k, input int unsigned seg);
    line_t b;
    b = axi ? axi_base_line(n) : itcm_base_line(n);
    for (int j = 0; j < n; j++) q.push_back(item(ladd(b, j), 2'b00, k, seg, 1, 1));
  endfunction

  // One hardware loop of b lines, c passes
  local function void single_loop(ref od_lb_item_t q[$], input int unsigned b,
                                  input int unsigned c, input od_lb_kind_e k);
    line_t       s;
    int unsigned li;
    int unsigned seg;
    seg           = ++seg_n;
    single[seg]   = 1'b1;
    body_len[seg] = b;
    s             = itcm_base_line(b);
    li            = rng.below(2);
    set_loop(li, s, ladd(s, b - 1));
    for (int p = 1; p <= c; p++) begin
      for (int j = 0; j < b; j++) begin
        q.push_back(item(ladd(s, j), (p < c) ? (2'b01 << li) : 2'b00, k, seg, p, c));
      end
    end
  endfunction

  // Outer loop over pre lines, an inner loop and post lines
  local function void nested_loop(ref od_lb_item_t q[$], input int unsigned pre,
                                  input int unsigned b, input int unsigned post,
                                  input int unsigned co, input int unsigned ci);
    line_t       s;
    int unsigned lo;
    int unsigned li;
    int unsigned seg;
    int unsigned tot;
    bit [1:0]    ao;
    bit [1:0]    ai;
    seg           = ++seg_n;
    single[seg]   = 1'b0;
    tot           = pre + b + post;
    body_len[seg] = tot;
    s             = itcm_base_line(tot);
    lo            = rng.below(2);
    li            = 1 - lo;
    set_loop(lo, s, ladd(s, tot - 1));
    set_loop(li, ladd(s, pre), ladd(s, pre + b - 1));
    for (int po = 1; po <= co; po++) begin
      ao = (po < co) ? (2'b01 << lo) : 2'b00;
      for (int j = 0; j < pre; j++) q.push_back(item(ladd(s, j), ao, K_NEST, seg, po, co));
      for (int pi = 1; pi <= ci; pi++) begin
        ai = (pi < ci) ? (2'b01 << li) : 2'b00;
        for (int j = 0; j < b; j++) begin
          q.push_back(item(ladd(s, pre + j), ao | ai, K_NEST, seg, po, co));
        end
      end
      for (int j = 0; j < post; j++) begin
        q.push_back(item(ladd(s, pre + b + j), ao, K_NEST, seg, po, co));
      end
    end
  endfunction

  // Invalidate and lock on, one pass of the body, lock off, other code, reruns
  local function void while_loop(ref od_lb_item_t q[$]);
    line_t       s;
    int unsigned b;
    int unsigned seg;
    int unsigned other;
    int unsigned reruns;
    b         = rng.range(cfg.body_min, cfg.body_max);
    seg       = ++seg_n;
    wfit[seg] = (b <= Lines);
    s         = itcm_base_line(b);
    // one odlbctl write: invalidate (perhaps unlock) and lock mode on
    pend_ctl  = CTL_INVAL | CTL_LOCK_ON | (rng.chance(300) ? CTL_UNLOCK : CTL_NONE);
    for (int j = 0; j < b; j++) q.push_back(item(ladd(s, j), 2'b00, K_WLOCK, seg, 1, 1));
    pend_ctl = CTL_LOCK_OFF;
    other    = rng.range(2 * Lines, 4 * Lines + 8);
    while (other > 0) begin
      int unsigned n;
      if (rng.chance(700)) begin
        n = rng.range(1, (other < 24) ? other : 24);
        straight(q, n, rng.chance(150), K_WOTHER, seg);
      end else begin
        n = rng.range(1, 8);
        single_loop(q, n, rng.range(1, 4), K_NEST);
        n = (n > other) ? other : n;
      end
      other -= n;
    end
    reruns = rng.range(1, 4);
    for (int p = 2; p <= reruns + 1; p++) begin
      for (int j = 0; j < b; j++) begin
        q.push_back(item(ladd(s, j), 2'b00, K_WRERUN, seg, p, reruns + 1));
      end
    end
  endfunction

  // Segments issued so far (nests and while-loops are numbered from 1)
  function int unsigned seg_count();
    return seg_n;
  endfunction

  // Append one segment (and perhaps a control write before the next)
  function void extend(ref od_lb_item_t q[$]);
    int unsigned tot;
    int unsigned r;
    int unsigned b;
    if (cfg.sweep) begin
      sweep_len = (sweep_len % cfg.body_max) + 1;
      straight(q, rng.range(1, 6), 1'b0, K_PLAIN, 0);
      single_loop(q, sweep_len, rng.range(3, cfg.count_max), K_NEST);
      return;
    end
    if (cfg.fir) begin
      fir_nest(q);
      return;
    end
    tot = cfg.w_straight + cfg.w_axi + cfg.w_single + cfg.w_nested + cfg.w_while;
    r   = rng.below(tot);
    if (r < cfg.w_straight) begin
      straight(q, rng.range(1, 3 * Lines), 1'b0, K_PLAIN, 0);
    end else if (r < cfg.w_straight + cfg.w_axi) begin
      straight(q, rng.range(1, 24), 1'b1, K_PLAIN, 0);
    end else if (r < cfg.w_straight + cfg.w_axi + cfg.w_single) begin
      // short bodies, bodies that fit, any length
      case (rng.below(3))
        0: b = rng.range(1, 3);
        1: b = rng.range(1, Lines);
        default: b = rng.range(cfg.body_min, cfg.body_max);
      endcase
      single_loop(q, b, rng.range(1, cfg.count_max), K_NEST);
    end else if (r < tot - cfg.w_while) begin
      nested_loop(q, rng.range(0, 4), rng.range(1, 32), rng.range(0, 4),
                  rng.range(1, cfg.count_max), rng.range(1, cfg.count_max));
    end else begin
      while_loop(q);
      // later code must not meet locked lines forever: unlock some time after
      if (rng.chance(500)) pend_ctl = CTL_UNLOCK;
      return;
    end
    if (plan.size() > 0) begin
      pend_ctl = plan.pop_front();
    end else if (rng.chance(cfg.p_ctl)) begin
      case (rng.below(4))
        0: pend_ctl = CTL_INVAL;
        1: pend_ctl = CTL_UNLOCK;
        2: pend_ctl = CTL_INVAL | CTL_UNLOCK;
        default: begin
          // lock mode for the next segment only; unlock all some segments later
          pend_ctl = CTL_LOCK_ON;
          plan     = {CTL_LOCK_OFF, CTL_NONE, rng.chance(700) ? CTL_UNLOCK : CTL_INVAL};
        end
      endcase
    end
  endfunction

  // The shape of the FIR of the acceptance test: an outer loop over samples whose body loads,
  // runs the tap loop and stores; the tap loop body is one to a few lines
  local function void fir_nest(ref od_lb_item_t q[$]);
    straight(q, rng.range(2, 8), 1'b0, K_PLAIN, 0);
    case (rng.below(4))
      0: single_loop(q, rng.range(1, 4), rng.range(16, 64), K_NEST);
      1: single_loop(q, rng.range(1, Lines), rng.range(2, 12), K_NEST);
      default: begin
        nested_loop(q, rng.range(1, 3), rng.range(1, 4), rng.range(1, 3), rng.range(4, 16),
                    rng.range(8, 32));
      end
    endcase
  endfunction
endclass
