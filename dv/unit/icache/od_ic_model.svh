// od_ic_model: reference model of od_icache written from doc/icache.rst: tags with parity,
// valid and LRU bits, data with parity per 32-bit word, the control register (enable, prefetch,
// parity check, allocation and lock masks), the non-cacheable window, the line-fill buffers
// (created when the BIU takes a burst, written into the arrays when complete unless noalloc or
// a fault; a buffer with noalloc answers no lookup), maintenance (invalidate all, invalidate
// line, prefetch probe, FENCE.I, debug-write invalidation), parity events with counter and
// record (a probe clears every line of its set whose tag parity fails), injection, and the
// replacement rule (candidates ALLOC & ~LOCK; one: that way; both: an invalid way, way 0 first,
// else lru). predict() gives, for a request looked up with no other request in flight (serial
// mode; fill buffers may be busy), where each part comes from and the fill requests that must
// follow (the next-line prefetch only with all six conditions of the page), and applies the
// lookup's effects (LRU of hitting parts, parity-event invalidations); a kill makes the single
// reads of the requests before it optional (withdrawn or taken). Event counts are kept as ranges
// where the page leaves the count open (a pair with one part from the arrays).
class od_ic_model;
  // Arrays
  tag_t    tag[Ways][Sets];
  bit      tpar[Ways][Sets];
  bit      val[Ways][Sets];
  bit      known[Ways][Sets];  // written since reset (tag and data defined)
  data_t   dat[Ways][Sets][4];
  bit[1:0] dpar[Ways][Sets][4];
  bit      lru[Sets];
  // Registers
  bit          en;
  bit          pfen;
  bit          pchk;
  bit [1:0]    alloc;
  bit [1:0]    lock;
  bit [31:0]   ncb;
  bit [31:0]   ncm;
  bit [15:0]   perrcnt;
  bit          prec_v;
  bit          prec_tag;
  bit          prec_way;
  bit [31:0]   precaddr;
  bit          inj_arm;
  bit          inj_tag;
  bit          inj_word;
  bit [1:0]    inj_line;
  // Line-fill buffers (bursts the BIU took and whose line is not yet written or dropped)
  typedef struct {
    int unsigned id;
    ln_t         line;
    bit [3:0]    bv;
    bit [3:0]    fault;
    data_t       d[4];
    bit          noalloc;
  } lfb_t;
  lfb_t        lfb[$];
  // Expected fill requests (serial mode) and event ranges
  xfill_t      xfill[$];
  int unsigned n_pred;     // predictions made (the number of the latest request predicted)
  int unsigned n_hit_lo;
  int unsigned n_hit_hi;
  int unsigned n_miss_lo;
  int unsigned n_miss_hi;
  int unsigned n_pf_lo;
  int unsigned n_pf_hi;
  int unsigned n_perr;
  int unsigned n_writes;   // lines written into the arrays
  int unsigned n_victim[Ways];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (val[w, s]) begin
      val[w][s]   = 1'b0;
      known[w][s] = 1'b0;
    end
    foreach (lru[s]) lru[s] = 1'b0;
    en       = 1'b0;
    pfen     = 1'b0;
    pchk     = 1'b1;
    alloc    = 2'b11;
    lock     = 2'b00;
    ncb      = '0;
    ncm      = '0;
    perrcnt  = '0;
    prec_v   = 1'b0;
    prec_tag = 1'b0;
    prec_way = 1'b0;
    precaddr = '0;
    inj_arm  = 1'b0;
    inj_tag  = 1'b0;
    inj_word = 1'b0;
    inj_line = '0;
    lfb.delete();
    xfill.delete();
    n_pred    = 0;
    n_hit_lo  = 0;
    n_hit_hi  = 0;
    n_miss_lo = 0;
    n_miss_hi = 0;
    n_pf_lo   = 0;
    n_pf_hi   = 0;
    n_perr    = 0;
    n_writes  = 0;
    n_victim  = '{0, 0};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Address helpers
  // ---------------------------------------------------------------------------------------------
  static function set_t set_of(ln_t l);
    return l[5+:IdxW];
  endfunction

  static function tag_t tag_of(ln_t l);
    return l[31-:TagW];
  endfunction

  static function ln_t line_at(int w_tag, int unsigned s);
    ln_t l;
    l = ln_t'(s);
    l[31-:TagW] = tag_t'(w_tag);
    return l;
  endfunction

  function bit nc(bit [31:0] a);
    return ncb[0] && (((a ^ ncb) & ncm & 32'hFFFF_FFE0) == 32'd0);
  endfunction

  function bit bypass(fl_t a);
    return !en || nc({a, 3'b000});
  endfunction

  function bit [1:0] cand();
    return alloc & ~lock;
  endfunction

  function bit [31:0] ctl_value(bit pfbusy, bit fillbusy);
    bit [31:0] v;
    v = '0;
    v[CTL_EN]         = en;
    v[CTL_PFEN]       = pfen;
    v[CTL_PCHK]       = pchk;
    v[CTL_ALLOC+:2]   = alloc;
    v[CTL_LOCK+:2]    = lock;
    v[CTL_PFBUSY]     = pfbusy;
    v[CTL_FILLBUSY]   = fillbusy;
    return v;
  endfunction

  // The live buffer that answers lookups of line l (a buffer with noalloc answers none), or -1
  function int find_lfb(ln_t l);
    foreach (lfb[i]) if (lfb[i].line == l && !lfb[i].noalloc) return i;
    return -1;
  endfunction

  // Fill buffers busy: the bursts the BIU took whose line is not yet complete, and the bursts
  // expected and not yet taken (the design allocates a buffer at the miss decision, before the
  // BIU takes the burst; an odicpf waiting for a buffer is counted too, which changes no
  // decision: it waits only while every buffer is busy)
  function int unsigned lfb_busy();
    int unsigned n;
    n = lfb.size();
    foreach (xfill[i]) if (xfill[i].burst && !xfill[i].opt) n++;
    return n;
  endfunction

  // A fill buffer holds line l: a live buffer, or a burst for l expected and not yet taken
  function bit lfb_holds(ln_t l);
    if (find_lfb(l) >= 0) return 1'b1;
    foreach (xfill[i]) begin
      if (xfill[i].burst && !xfill[i].opt && xfill[i].addr[31:5] == l) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The way that holds line l valid, or -1 (no parity check)
  function int holds(ln_t l);
    set_t s;
    s = set_of(l);
    for (int w = 0; w < Ways; w++) if (val[w][s] && tag[w][s] == tag_of(l)) return w;
    return -1;
  endfunction

  // The probes (odicpf, next-line prefetch) of line l: the tag compare of a lookup. With PCHK set
  // a valid way whose tag parity fails is absent. Returns 1 when l is present; no side effect.
  function bit probe_hit(ln_t l);
    set_t s;
    bit   hit;
    s   = set_of(l);
    hit = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      if (!val[w][s] || tag[w][s] != tag_of(l)) continue;
      if (!(pchk && ((^tag[w][s]) != tpar[w][s]))) hit = 1'b1;
    end
    return hit;
  endfunction

  // The clear of a probe (doc/icache.rst, Parity errors): with PCHK set every valid line of l's
  // set whose tag parity fails, whatever its tag, is cleared with its parity event (way 0 before
  // way 1), so that the probe's fill leaves one copy of the line whatever PCHK is later
  function void probe_clear(ln_t l);
    set_t s;
    s = set_of(l);
    if (!pchk) return;
    for (int w = 0; w < Ways; w++) begin
      if (val[w][s] && ((^tag[w][s]) != tpar[w][s])) perr_event(l, w, 1'b1);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected fill requests
  // ---------------------------------------------------------------------------------------------
  function void xpush(fl_t a, bit burst, fkind_e k);
    xfill_t x;
    x.addr  = a;
    x.burst = burst;
    x.kind  = k;
    x.req   = n_pred;
    x.opt   = 1'b0;
    xfill.push_back(x);
  endfunction

  // A kill: the single reads expected for requests before it (every prediction but keep, the
  // request of the kill cycle, 0 when there is none) are no longer required: a single read not
  // yet taken is withdrawn in the kill cycle or, shown in it, taken (doc/icache.rst, Interfaces)
  function void kill(int unsigned keep);
    foreach (xfill[i]) if (xfill[i].kind == FK_SINGLE && xfill[i].req != keep) xfill[i].opt = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Parity events
  // ---------------------------------------------------------------------------------------------
  local function void perr_event(ln_t l, int w, bit is_tag);
    set_t s;
    s = set_of(l);
    val[w][s] = 1'b0;
    n_perr++;
    if (perrcnt != 16'hFFFF) perrcnt++;
    if (!prec_v) begin
      prec_v   = 1'b1;
      prec_tag = is_tag;
      prec_way = w[0];
      precaddr = {line_at(int'(tag[w][s]), 32'(s)), 5'b0};
    end
  endfunction

  // Lookup of one fetch line in the arrays with the page's parity rule: the hitting way, or -1
  function int lookup(fl_t a);
    ln_t  l;
    set_t s;
    int   hit;
    l   = a[31:5];
    s   = set_of(l);
    hit = -1;
    for (int w = 0; w < Ways; w++) begin
      if (!val[w][s]) continue;
      if (pchk && ((^tag[w][s]) != tpar[w][s])) begin
        perr_event(l, w, 1'b1);
        continue;
      end
      if (tag[w][s] != tag_of(l)) continue;
      if (pchk && (((^dat[w][s][a[4:3]][31:0]) != dpar[w][s][a[4:3]][0]) ||
                   ((^dat[w][s][a[4:3]][63:32]) != dpar[w][s][a[4:3]][1]))) begin
        perr_event(l, w, 1'b0);
        continue;
      end
      hit = w;
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Serial-mode prediction of one request (queue empty, no burst in flight for its lines unless
  // a live buffer holds them). Returns the parts; pushes the expected fill requests.
  // ---------------------------------------------------------------------------------------------
  function void predict(fl_t a, bit pair, output part_t p[2]);
    fl_t   fa[2];
    int    np;
    int    nhit;
    bit    miss_x;
    ln_t   x;
    ln_t   demand[$];
    bit    free2;
    n_pred++;
    // a second buffer free for the next-line prefetch: every buffer but the demand miss's is
    // free before this request's lookup
    free2 = lfb_busy() + 2 <= NumLfb;
    fa[0] = a;
    fa[1] = a + 1;
    np    = pair ? 2 : 1;
    nhit  = 0;
    p[1]  = '{SRC_ANY, -1};
    if (bypass(a)) begin
      for (int k = 0; k < np; k++) begin
        p[k] = '{SRC_BYP, -1};
        xpush(fa[k], 1'b0, FK_SINGLE);
      end
      return;
    end
    miss_x = 1'b0;
    for (int k = 0; k < np; k++) begin
      ln_t l;
      int  w;
      l = fa[k][31:5];
      if (find_lfb(l) >= 0) begin
        p[k] = '{SRC_FILL, -1};
        continue;
      end
      if (k == 1 && l == fa[0][31:5] && p[0].src == SRC_FILL) begin
        p[k] = '{SRC_FILL, -1};  // same line as part 0: its buffer
        continue;
      end
      w = lookup(fa[k]);
      if (w >= 0) begin
        p[k] = '{SRC_HIT, w};
        nhit++;
        continue;
      end
      p[k] = '{SRC_FILL, -1};
      xpush(fa[k], 1'b1, (k == 1 && pfen && miss_x) ? FK_EITHER : FK_DEMAND);
      if (k == 1 && pfen && miss_x) begin
        n_miss_hi++;
        n_pf_hi++;
        continue;
      end
      n_miss_lo++;
      n_miss_hi++;
      if (!miss_x) begin
        miss_x = 1'b1;
        x      = l;
        // next-line prefetch of x + 1 (doc/icache.rst, Next-line prefetch)
        // only a miss of part A's line has the tags of x + 1 in its lookup (the other set
        // bank's); all six conditions of the page: x + 1 missed, no fill buffer holds it, a
        // second buffer is free, the same 4 KB page, not non-cacheable, a candidate way; a
        // prefetch not decided here is never issued later; decided, the lines of that set whose
        // tag parity fails are cleared
        if (pfen && x == fa[0][31:5] && !(np == 2 && fa[1][31:5] == x + 1) && !probe_hit(x + 1) &&
            !lfb_holds(x + 1) && free2 && (cand() != 0) && ((x + 1) >> 7 == x >> 7) &&
            !nc({x + 27'd1, 5'b0})) begin
          probe_clear(x + 1);
          xpush({x + 27'd1, 2'b00}, 1'b1, FK_PF);
          n_pf_lo++;
          n_pf_hi++;
        end
      end
    end
    // a part found in the arrays whose line a parity event of a later part invalidated comes
    // from that line's fill buffer
    for (int k = 0; k < np; k++) begin
      if (p[k].src == SRC_HIT && !val[p[k].way][set_of(fa[k][31:5])]) begin
        p[k] = '{SRC_FILL, -1};
        nhit--;
      end
    end
    // LRU of every part answered from the arrays
    for (int k = 0; k < np; k++) begin
      if (p[k].src == SRC_HIT) lru[set_of(fa[k][31:5])] = ~p[k].way[0];
    end
    if (nhit == np) begin
      n_hit_lo++;
      n_hit_hi++;
    end else if (nhit > 0) begin
      n_hit_hi++;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Bus side
  // ---------------------------------------------------------------------------------------------
  function void burst_taken(int unsigned id, fl_t a);
    lfb_t b;
    b.id      = id;
    b.line    = a[31:5];
    b.bv      = '0;
    b.fault   = '0;
    b.noalloc = 1'b0;
    foreach (b.d[j]) b.d[j] = '0;
    lfb.push_back(b);
  endfunction

  function void burst_beat(int unsigned id, fl_t a, data_t d, bit e);
    int i;
    i = -1;
    foreach (lfb[k]) if (lfb[k].id == id) i = k;
    if (i < 0) return;
    lfb[i].bv[a[4:3]]    = 1'b1;
    lfb[i].fault[a[4:3]] = e;
    lfb[i].d[a[4:3]]     = d;
    if (lfb[i].bv == 4'hF) begin
      if (!lfb[i].noalloc && lfb[i].fault == 4'h0) write_line(lfb[i]);
      lfb.delete(i);
    end
  endfunction

  // Fill write of a complete buffer: victim, tag, data, parity (with injection), valid, LRU
  local function void write_line(lfb_t b);
    set_t s;
    int   w;
    s = set_of(b.line);
    case (cand())
      2'b00: return;
      2'b01: w = 0;
      2'b10: w = 1;
      default: w = !val[0][s] ? 0 : (!val[1][s] ? 1 : int'(lru[s]));
    endcase
    tag[w][s]   = tag_of(b.line);
    tpar[w][s]  = ^tag_of(b.line);
    for (int j = 0; j < 4; j++) begin
      dat[w][s][j]  = b.d[j];
      dpar[w][s][j] = {^b.d[j][63:32], ^b.d[j][31:0]};
    end
    if (inj_arm) begin
      if (inj_tag) tpar[w][s] = ~tpar[w][s];
      else dpar[w][s][inj_line][inj_word] = ~dpar[w][s][inj_line][inj_word];
      inj_arm = 1'b0;
    end
    val[w][s]   = 1'b1;
    known[w][s] = 1'b1;
    lru[s]      = ~w[0];
    n_writes++;
    n_victim[w]++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------------------------
  function void inval_all();
    foreach (val[w, s]) if (!lock[w]) val[w][s] = 1'b0;
    foreach (lfb[i]) lfb[i].noalloc = 1'b1;
  endfunction

  function void inval_line(bit [31:0] a);
    ln_t l;
    int  i;
    l = a[31:5];
    for (int w = 0; w < Ways; w++) begin
      if (val[w][set_of(l)] && tag[w][set_of(l)] == tag_of(l)) val[w][set_of(l)] = 1'b0;
    end
    foreach (lfb[k]) if (lfb[k].line == l) lfb[k].noalloc = 1'b1;
  endfunction

  // odicpf probe: 1 when a burst is expected
  function bit prefetch(bit [31:0] a);
    ln_t l;
    l = a[31:5];
    // the clear of the compare cycle (w + 2), whatever the probe decides
    probe_clear(l);
    if (probe_hit(l) || find_lfb(l) >= 0 || cand() == 0) return 1'b0;
    xpush(a[31:3], 1'b1, FK_PF);
    n_pf_lo++;
    n_pf_hi++;
    return 1'b1;
  endfunction

  function void csr_write(bit [11:0] n, bit [31:0] v);
    case (n)
      CSR_ICCTL: begin
        en    = v[CTL_EN];
        pfen  = v[CTL_PFEN];
        pchk  = v[CTL_PCHK];
        alloc = v[CTL_ALLOC+:2];
        lock  = v[CTL_LOCK+:2];
      end
      CSR_ICINVA: inval_all();
      CSR_ICINVL: inval_line(v);
      CSR_ICPF:   void'(prefetch(v));
      CSR_ICNCB:  ncb = v & 32'hFFFF_FFE1;
      CSR_ICNCM:  ncm = v & 32'hFFFF_FFE0;
      default: ;
    endcase
  endfunction

  function bit csr_owned(bit [11:0] n);
    return n >= CSR_ICCTL && n <= CSR_ICNCM;
  endfunction

  function bit [31:0] csr_read(bit [11:0] n, bit pfbusy, bit fillbusy);
    case (n)
      CSR_ICCTL: return ctl_value(pfbusy, fillbusy);
      CSR_ICNCB: return ncb;
      CSR_ICNCM: return ncm;
      default:   return '0;
    endcase
  endfunction

  // Core-local registers: 1 when the offset is mapped
  function bit reg_read(bit [31:0] off, output bit [31:0] v);
    v = '0;
    case (off)
      REG_ICINFO:     v = {4'd0, 4'd5, 4'd0, 4'(Ways), 16'(Sets)};
      REG_ICPERRCNT:  v = {16'd0, perrcnt};
      REG_ICPREC:     v = {29'd0, prec_way, prec_tag, prec_v};
      REG_ICPRECADDR: v = {precaddr[31:5], 5'd0};
      REG_ICINJ:      v = {27'd0, inj_line, inj_word, inj_tag, inj_arm};
      default:        return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function bit reg_write(bit [31:0] off, bit [31:0] v);
    case (off)
      REG_ICINFO:     ;
      REG_ICPERRCNT:  perrcnt = '0;
      REG_ICPREC:     if (v[0]) prec_v = 1'b0;
      REG_ICPRECADDR: ;
      REG_ICINJ: begin
        inj_arm  = v[0];
        inj_tag  = v[1];
        inj_word = v[2];
        inj_line = v[4:3];
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Debug inspection words (IC_TAG, IC_DLO, IC_DHI, IC_DPAR) and which bits are defined
  function void inspect(int w, int unsigned s, int j, output bit [31:0] t, output bit [31:0] tm,
                        output data_t d, output bit [3:0] dp, output bit dk);
    t      = '0;
    t[0]   = val[w][s];
    t[1]   = lru[s];
    t[2]   = lock[w];
    tm     = 32'h7;
    dk     = known[w][s];
    d      = dat[w][s][j];
    dp     = '0;
    if (known[w][s]) begin
      t[31:5] = line_at(int'(tag[w][s]), s);
      t[4]    = tpar[w][s];
      t[3]    = (^tag[w][s]) != tpar[w][s];
      tm      = 32'hFFFF_FFFF;
      dp[1:0] = dpar[w][s][j];
      dp[2]   = (^dat[w][s][j][31:0]) != dpar[w][s][j][0];
      dp[3]   = (^dat[w][s][j][63:32]) != dpar[w][s][j][1];
    end
  endfunction
endclass
