// od_axi_traffic: a traffic profile of the AXI master agent and its burst generator. next()
// returns one random burst by the profile (a plain $urandom draw per field, fast enough to be
// called every cycle; the seed is the simulation's fixed one):
//   * writes only inside the regions the program reserved for the agent (wr_regions), reads
//     inside any region of rd_regions (the reserved ones and program regions alike);
//   * INCR (1..len_max_incr+1 beats, kept inside the region and its 4 KB page), WRAP (2, 4, 8,
//     16 beats, aligned start anywhere in the wrap block), FIXED (1..len_max_fixed+1 beats);
//     sizes 1 to 8 bytes; unaligned INCR and FIXED starts; strobes full, none, random, or
//     random also outside the beat's byte lanes; IDs random, one ID or two IDs; exclusives;
//   * with pct_illegal, an illegal or out-of-range burst of a random kind (illegal()).
// Timing: idle cycles before AW/AR and before each W beat up to a_delay_max / w_delay_max, W
// ahead of AW for pct_w_early of the bursts; the B and R back-pressure is applied to the driver
// by the agent when the profile starts.
class od_axi_traffic;

  typedef struct {
    bit [31:0] base;
    bit [31:0] size;
  } region_t;

  od_pkg::od_cfg_t c;
  region_t         wr_regions[$];
  region_t         rd_regions[$];
  bit [31:0]       cross_pts[$];    // 4 KB boundaries for crossing bursts (illegal kind 5)
  bit [31:0]       holes[$];        // addresses outside every TCM (illegal kind 6)
  int unsigned     pct_write;
  int unsigned     w_incr;
  int unsigned     w_wrap;
  int unsigned     w_fixed;
  int unsigned     size_min;
  int unsigned     size_max;
  int unsigned     len_max_incr;
  int unsigned     len_max_fixed;
  int unsigned     pct_unaligned;
  int unsigned     pct_full_strb;
  int unsigned     pct_no_strb;
  int unsigned     pct_strb_outside;
  int unsigned     id_mode;         // 0 random, 1 one ID, 2 two IDs
  bit [7:0]        id_a;
  bit [7:0]        id_b;
  int unsigned     pct_lock;
  int unsigned     pct_illegal;
  int unsigned     a_delay_max;
  int unsigned     w_delay_max;
  int unsigned     pct_w_early;
  int unsigned     b_ready_pct;
  int unsigned     r_ready_pct;
  int unsigned     max_inflight;
  longint unsigned count;           // bursts to issue, 0: until stopped
  bit              alternate;       // writes and reads alternate (pct_write ignored)
  bit              last_was_write;
  string           name;

  function new(od_pkg::od_cfg_t cfg, string n);
    c = cfg;
    name = n;
    pct_write = 50;
    w_incr = 60;
    w_wrap = 20;
    w_fixed = 20;
    size_min = 0;
    size_max = 3;
    len_max_incr = 15;
    len_max_fixed = 15;
    pct_unaligned = 20;
    pct_full_strb = 50;
    pct_no_strb = 3;
    pct_strb_outside = 20;
    id_mode = 0;
    id_a = 8'h3;
    id_b = 8'hc;
    pct_lock = 5;
    pct_illegal = 0;
    a_delay_max = 3;
    w_delay_max = 2;
    pct_w_early = 30;
    b_ready_pct = 70;
    r_ready_pct = 70;
    max_inflight = 8;
    count = 0;
    alternate = 1'b0;
    last_was_write = 1'b0;
  endfunction

  // Back-to-back 64-bit INCR bursts of 16 beats, full strobes, no idle cycle, B and R always
  // ready: the throughput profile of the performance figures
  function void set_stream(bit wr, bit rd);
    pct_write = wr ? (rd ? 50 : 100) : 0;
    alternate = wr && rd;
    w_incr = 100;
    w_wrap = 0;
    w_fixed = 0;
    size_min = 3;
    size_max = 3;
    len_max_incr = 15;
    pct_unaligned = 0;
    pct_full_strb = 100;
    pct_no_strb = 0;
    pct_strb_outside = 0;
    pct_lock = 0;
    pct_illegal = 0;
    a_delay_max = 0;
    w_delay_max = 0;
    pct_w_early = 100;
    b_ready_pct = 100;
    r_ready_pct = 100;
  endfunction

  function void add_wr(bit [31:0] base, bit [31:0] size);
    region_t r;
    r.base = base;
    r.size = size;
    wr_regions.push_back(r);
  endfunction

  function void add_rd(bit [31:0] base, bit [31:0] size);
    region_t r;
    r.base = base;
    r.size = size;
    rd_regions.push_back(r);
  endfunction

  static function int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return $urandom_range(hi, lo);
  endfunction

  local function bit pct(int unsigned p);
    return $urandom_range(99) < p;
  endfunction

  local function bit [7:0] pick_id();
    case (id_mode)
      1: return id_a;
      2: return pct(50) ? id_a : id_b;
      default: return 8'($urandom_range((1 << od_axi_pkg::SLV_ID_W) - 1));
    endcase
  endfunction

  // Data, strobes and timing of every beat
  function void fill(od_axi_txn t);
    t.data.delete();
    t.strb.delete();
    t.w_delay.delete();
    for (int unsigned n = 0; n < t.beats(); n++) begin
      int unsigned lo;
      int unsigned hi;
      bit [7:0]    lanes_m;
      bit [7:0]    s;
      t.data.push_back({$urandom(), $urandom()});
      if (t.size <= 3) t.lanes(n, lo, hi);
      else begin
        lo = 0;
        hi = 7;
      end
      lanes_m = 8'(((16'd1 << (hi - lo + 1)) - 16'd1) << lo);
      if (pct(pct_full_strb)) s = lanes_m;
      else if (pct(pct_no_strb)) s = 8'h00;
      else if (pct(pct_strb_outside)) s = 8'($urandom());
      else s = 8'($urandom()) & lanes_m;
      t.strb.push_back(s);
      t.w_delay.push_back(urange(0, w_delay_max));
    end
    t.a_delay = urange(0, a_delay_max);
    t.w_early = pct(pct_w_early);
  endfunction

  local function void common(od_axi_txn t, bit wr);
    t.write = wr;
    t.id = pick_id();
    t.lock = pct(pct_lock);
    t.cache = 4'($urandom());
    t.prot = 3'($urandom());
    t.qos = 4'($urandom());
  endfunction

  // A legal burst inside region r
  function od_axi_txn legal(bit wr, region_t r);
    od_axi_txn   t;
    int unsigned wsum;
    int unsigned k;
    int unsigned nb;
    t = new();
    common(t, wr);
    wsum = w_incr + w_wrap + w_fixed;
    k = urange(0, wsum - 1);
    t.size = 3'(urange(size_min, size_max));
    nb = 1 << t.size;
    if (k < w_incr) t.burst = od_axi_pkg::BURST_INCR;
    else if (k < w_incr + w_wrap) t.burst = od_axi_pkg::BURST_WRAP;
    else t.burst = od_axi_pkg::BURST_FIXED;
    case (t.burst)
      od_axi_pkg::BURST_WRAP: begin
        int unsigned blk;
        bit [31:0]   first;
        int unsigned nblk;
        t.len = 8'((2 << urange(0, 3)) - 1);
        blk = nb * t.beats();
        while (blk > r.size) begin
          t.len = 8'((t.beats() / 2) - 1);
          blk = nb * t.beats();
        end
        if (t.len == 0) begin
          t.burst = od_axi_pkg::BURST_INCR;
          t.addr = r.base;
        end else begin
          first = ((r.base + blk - 1) / blk) * blk;
          nblk = (r.base + r.size - first) / blk;
          t.addr = first + blk * urange(0, nblk - 1) + nb * urange(0, 32'(t.len));
        end
      end
      od_axi_pkg::BURST_FIXED: begin
        t.len = 8'(urange(0, len_max_fixed));
        t.addr = r.base + nb * urange(0, r.size / nb - 1);
        if (nb > 1 && pct(pct_unaligned)) t.addr += urange(1, nb - 1);
      end
      default: begin
        int unsigned span_b;
        bit [31:0]   a0;
        t.len = 8'(urange(0, len_max_incr));
        span_b = nb * t.beats();
        while (span_b > r.size || span_b > od_axi_txn::PAGE_BYTES) begin
          t.len = 8'(t.len / 2);
          span_b = nb * t.beats();
        end
        a0 = r.base + nb * urange(0, (r.size - span_b) / nb);
        // keep the burst inside its 4 KB page: move it to the start of the next page, or
        // back to end at the page boundary when that leaves the region
        if (a0 / od_axi_txn::PAGE_BYTES != (a0 + span_b - 1) / od_axi_txn::PAGE_BYTES) begin
          bit [31:0] pg;
          pg = ((a0 + span_b - 1) / od_axi_txn::PAGE_BYTES) * od_axi_txn::PAGE_BYTES;
          if (pg + span_b <= r.base + r.size) a0 = pg;
          else a0 = pg - span_b;
        end
        t.addr = a0;
        if (nb > 1 && pct(pct_unaligned)) t.addr += urange(1, nb - 1);
      end
    endcase
    fill(t);
    return t;
  endfunction

  // An illegal or out-of-range burst of kind k (0..7, -1 random) near region r
  function od_axi_txn illegal(bit wr, region_t r, int k = -1);
    od_axi_txn t;
    t = new();
    common(t, wr);
    t.lock = 1'b0;
    if (k < 0) k = urange(0, 7);
    if (k == 5 && cross_pts.size() == 0) k = 4;
    if (k == 6 && holes.size() == 0) k = 7;
    t.size = 3;
    t.burst = od_axi_pkg::BURST_INCR;
    t.addr = r.base + 8 * urange(0, r.size / 8 - 1);
    t.len = 0;
    case (k)
      0: begin
        t.size = 3'(urange(4, 7));
        t.len = 8'(urange(0, 3));
        t.addr = r.base;
      end
      1: begin
        t.burst = 2'd3;
        t.len = 8'(urange(0, 7));
      end
      2: begin
        t.burst = od_axi_pkg::BURST_WRAP;
        do t.len = 8'(urange(0, 20)); while (t.len inside {8'd1, 8'd3, 8'd7, 8'd15});
        t.addr = r.base;
      end
      3: begin
        t.burst = od_axi_pkg::BURST_WRAP;
        t.size = 3'(urange(1, 3));
        t.len = 8'((2 << urange(0, 3)) - 1);
        t.addr = r.base + 64 + urange(1, (1 << t.size) - 1);
      end
      4: begin
        t.burst = od_axi_pkg::BURST_FIXED;
        t.len = 8'(urange(16, 255));
      end
      5: begin
        bit [31:0] p;
        p = cross_pts[urange(0, cross_pts.size() - 1)];
        t.size = 3'(urange(0, 3));
        t.len = 8'(urange(1, 15));
        // start inside the page below p, end inside the page at p
        t.addr = p - (1 << t.size) * urange(1, 32'(t.len));
      end
      6: begin
        t.addr = holes[urange(0, holes.size() - 1)] + 8 * urange(0, 15);
        t.len = 8'(urange(0, 7));
      end
      default: begin
        t.addr = c.periph_base + 8 * urange(0, c.periph_bytes / 8 - 16);
        t.len = 8'(urange(0, 7));
      end
    endcase
    fill(t);
    return t;
  endfunction

  function od_axi_txn next();
    bit wr;
    if (alternate) begin
      wr = !last_was_write;
    end else begin
      wr = pct(pct_write);
    end
    if (wr && wr_regions.size() == 0) wr = 1'b0;
    if (!wr && rd_regions.size() == 0) wr = 1'b1;
    last_was_write = wr;
    if (pct(pct_illegal)) begin
      if (wr) return illegal(1'b1, wr_regions[urange(0, wr_regions.size() - 1)]);
      return illegal(1'b0, rd_regions[urange(0, rd_regions.size() - 1)]);
    end
    if (wr) return legal(1'b1, wr_regions[urange(0, wr_regions.size() - 1)]);
    return legal(1'b0, rd_regions[urange(0, rd_regions.size() - 1)]);
  endfunction

endclass
