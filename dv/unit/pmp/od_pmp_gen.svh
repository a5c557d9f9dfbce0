// od_pmp_gen: stimulus of the PMP testbench. Configurations: per entry a mode drawn from the
// profile's weights, with addresses in a window shared by all entries of an episode (so entries
// overlap and the priority rule matters): TOR chains with steps from one word to 16 MB, empty
// (inverted) TOR ranges and tops above 4 GB, NA4 words, NAPOT regions of every size (0 to 32
// trailing ones, including bases above 4 GB), random permissions (R = 0, W = 1 included),
// locks and random reserved bits. Accesses: boundary addresses of the entries (lo, hi and the
// words next to them), addresses inside a region and random ones; CSR numbers for reads and
// extra writes inside and outside the PMP range.
class od_pmp_gen;
  typedef struct {
    logic [11:0] a;
    logic [31:0] d;
  } wr_t;

  od_pmp_rng          rng;
  od_pmp_cfg          prof;
  int unsigned        n_impl;
  local logic  [31:0] win_base;  // byte address of this episode's window

  function new(od_pmp_rng r, od_pmp_cfg p, int unsigned n);
    rng    = r;
    prof   = p;
    n_impl = n;
  endfunction

  function void new_window();
    int unsigned sel;
    sel = rng.below(5);
    case (sel)
      0:       win_base = 32'h0000_0000;
      1:       win_base = 32'h0002_0000;
      2:       win_base = 32'hFFFF_0000;
      default: win_base = rng.word() & 32'hFFFF_0000;
    endcase
  endfunction

  // A word address (byte address >> 2, 32-bit pmpaddr space) in the window, rarely anywhere
  function logic [31:0] window_word();
    longint unsigned b;
    if (rng.chance(8)) return rng.word();
    b = longint'(win_base) + longint'(rng.below(32'h0002_0000));
    return 32'(b >> 2);
  endfunction

  // NAPOT encoding of a region around word address w with t trailing ones (t = 32: all ones)
  function logic [31:0] napot(logic [31:0] w, int unsigned t);
    longint unsigned m;
    if (t >= 32) return 32'hFFFF_FFFF;
    m = (longint'(1) << (t + 1)) - 1;
    return 32'((longint'(w) & ~m) | ((longint'(1) << t) - 1));
  endfunction

  // TOR top after the lower bound lo (word addresses)
  function logic [31:0] tor_top(logic [31:0] lo);
    longint unsigned top;
    int unsigned     sel;
    sel = rng.below(10);
    case (sel)
      0:       top = lo;  // empty
      1:       top = (lo > 16) ? lo - 1 - rng.below(16) : 0;  // inverted: empty
      2:       top = 32'h4000_0000 + rng.below(32'h1000);  // above 4 GB
      3:       top = longint'(lo) + 1;  // one word
      4, 5:    top = longint'(lo) + 1 + rng.below(16);
      6, 7:    top = longint'(lo) + 1 + rng.below(4096);
      default: top = longint'(lo) + 1 + rng.below(32'h0040_0000);
    endcase
    return 32'(top);
  endfunction

  function int unsigned pick_mode();
    int unsigned r;
    r = rng.below(prof.w_off + prof.w_tor + prof.w_na4 + prof.w_napot);
    if (r < prof.w_off) return 0;
    r -= prof.w_off;
    if (r < prof.w_tor) return 1;
    r -= prof.w_tor;
    if (r < prof.w_na4) return 2;
    return 3;
  endfunction

  // CSR writes that program one configuration of every implemented entry
  function void config_writes(ref wr_t q[$]);
    logic [31:0] pa   [16];
    logic [ 7:0] cb   [16];
    wr_t         addrs[ $];
    wr_t         cfgs [ $];
    new_window();
    for (int i = 0; i < 16; i++) begin
      int unsigned m;
      m = pick_mode();
      if (m == 1 && i > 0 && rng.chance(80)) begin
        pa[i] = tor_top(pa[i-1]);
      end else if (m == 1) begin
        pa[i] = tor_top(window_word());
      end else if (m == 3) begin
        pa[i] = napot(window_word(), rng.below(33));
      end else begin
        pa[i] = window_word();
      end
      cb[i]      = 8'(rng.below(256));
      cb[i][4:3] = 2'(m);
      cb[i][7]   = rng.chance(prof.p_lock);
    end
    for (int i = 0; i < n_impl; i++) begin
      addrs.push_back('{a: 12'h3B0 + 12'(i), d: pa[i]});
    end
    for (int k = 0; k < (n_impl + 3) / 4; k++) begin
      cfgs.push_back('{a: 12'h3A0 + 12'(k), d: {cb[4*k+3], cb[4*k+2], cb[4*k+1], cb[4*k]}});
    end
    if (rng.chance(prof.p_cfg_first)) begin
      q = {cfgs, addrs};
    end else begin
      q = {addrs, cfgs};
    end
    // a few rewrites in random order (some hit entries locked by now)
    repeat (rng.below(3)) q.push_back(q[rng.below(q.size())]);
  endfunction

  // An extra CSR write during checking
  function wr_t random_write(od_pmp_model m);
    wr_t         w;
    int          i;
    int unsigned sel;
    i   = int'(rng.below(n_impl));
    sel = rng.below(10);
    case (sel)
      0, 1: w = '{a: 12'h3B0 + 12'(i), d: window_word()};
      2:    w = '{a: 12'h3B0 + 12'(i), d: napot(window_word(), rng.below(33))};
      3, 4: w = '{a: 12'h3A0 + 12'(rng.below(4)), d: rng.word()};
      5:    w = '{a: 12'h3A0 + 12'(4 + rng.below(12)), d: rng.word()};  // pmpcfg4..15
      6:    w = '{a: 12'h3B0 + 12'(16 + rng.below(48)), d: rng.word()};  // pmpaddr16..63
      7:    w = '{a: other_csr(), d: rng.word()};
      default: begin
        // the lower bound of a locked TOR entry, or a locked entry itself, when there is one
        w = '{a: 12'h3B0 + 12'(i), d: rng.word()};
        for (int j = 1; j < n_impl; j++) begin
          if (m.locked(j) && m.mode(j) == 1 && rng.chance(50)) w.a = 12'h3B0 + 12'(j - 1);
        end
      end
    endcase
    return w;
  endfunction

  // A CSR number next to or away from the PMP range
  function logic [11:0] other_csr();
    int unsigned sel;
    sel = rng.below(6);
    case (sel)
      0:       return 12'h39F;
      1:       return 12'h3F0;
      2:       return 12'h3FF;
      3:       return 12'h7A0;
      4:       return 12'h3A0 ^ 12'h100;
      default: return 12'(rng.below(4096)) & ~12'h200;  // never 0x3A0..0x3EF by this path
    endcase
  endfunction

  function logic [11:0] read_addr();
    int unsigned sel;
    sel = rng.below(10);
    case (sel)
      0, 1, 2: return 12'h3A0 + 12'(rng.below(4));
      3, 4, 5: return 12'h3B0 + 12'(rng.below(16));
      6:       return 12'h3A0 + 12'(rng.below(16));
      7:       return 12'h3B0 + 12'(rng.below(64));
      default: return other_csr();
    endcase
  endfunction

  // Byte address of an access: near a boundary of an entry, inside one, or random
  function logic [31:0] pick_addr(od_pmp_model m);
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned a;
    int              i;
    int unsigned     r;
    int unsigned     sel;
    i = int'(rng.below(n_impl));
    m.entry_range(i, lo, hi);
    r = rng.below(100);
    if (r < 45) begin
      sel = rng.below(8);
      case (sel)
        0:       a = lo;
        1:       a = lo - 4;
        2:       a = lo + 4;
        3:       a = hi;
        4:       a = hi - 4;
        5:       a = hi + 4;
        6:       a = lo - 8;
        default: a = hi - 8;
      endcase
    end else if (r < 75 && hi > lo) begin
      a = lo + (((longint'(rng.next() >> 8)) % (hi - lo)));
    end else if (r < 85) begin
      a = longint'(window_word()) << 2;
    end else begin
      a = longint'(rng.word());
    end
    if (a >= 64'h1_0000_0000) a = longint'(rng.word());
    return 32'(a);
  endfunction
endclass
