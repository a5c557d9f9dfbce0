// od_axi_slv_mem: the memory model behind the AXI slave agent on the design's master port: a
// sparse byte memory over the whole 32-bit space (bytes never written read as a pattern of
// their address, so that every address has a known, distinct value), error regions (every
// burst touching one gets its response code), beat error regions (only the read beats whose
// 64-bit word lies in one get its code, the other beats of the burst are OKAY), random error
// injection (pct_err percent of the
// bursts get SLVERR), and an AXI4 exclusive monitor per ID (an exclusive read arms it; an
// exclusive write with the same ID, address and size while armed and not overwritten is
// performed and answered EXOKAY, otherwise it is not performed and answered OKAY).
class od_axi_slv_mem;

  typedef struct {
    bit [31:0] base;
    bit [31:0] size;
    bit [1:0]  resp;
  } err_region_t;

  typedef struct {
    bit        armed;
    bit [31:0] addr;
    bit [2:0]  size;
    bit [7:0]  len;
  } excl_t;

  bit [7:0]        mem[bit [31:0]];
  err_region_t     err_regions[$];
  err_region_t     beat_regions[$];
  int unsigned     pct_err;
  excl_t           excl[bit [7:0]];
  longint unsigned n_err_injected;

  function new();
    pct_err = 0;
    n_err_injected = 0;
  endfunction

  static function bit [7:0] pattern(bit [31:0] a);
    return a[7:0] ^ a[15:8] ^ a[23:16] ^ a[31:24] ^ 8'h5a;
  endfunction

  function bit [7:0] rd(bit [31:0] a);
    if (mem.exists(a)) return mem[a];
    return pattern(a);
  endfunction

  function void wr(bit [31:0] a, bit [7:0] v);
    mem[a] = v;
    // a write to an armed exclusive address disarms it
    foreach (excl[id]) begin
      if (excl[id].armed && a >= excl[id].addr &&
          a - excl[id].addr < (32'(excl[id].len) + 1) * (1 << excl[id].size)) begin
        excl[id].armed = 1'b0;
      end
    end
  endfunction

  function void add_err_region(bit [31:0] base, bit [31:0] size, bit [1:0] resp);
    err_region_t e;
    e.base = base;
    e.size = size;
    e.resp = resp;
    err_regions.push_back(e);
  endfunction

  function void add_beat_err_region(bit [31:0] base, bit [31:0] size, bit [1:0] resp);
    err_region_t e;
    e.base = base;
    e.size = size;
    e.resp = resp;
    beat_regions.push_back(e);
  endfunction

  // Response of one read beat at the 64-bit word of addr: the code of a beat error region
  // holding it, else burst_resp (the response of the whole burst)
  function bit [1:0] beat_resp(bit [31:0] addr, bit [1:0] burst_resp);
    bit [31:0] w;
    w = {addr[31:3], 3'd0};
    foreach (beat_regions[i]) begin
      if (w + 32'd7 >= beat_regions[i].base && w < beat_regions[i].base + beat_regions[i].size)
        return beat_regions[i].resp;
    end
    return burst_resp;
  endfunction

  // Response of a whole burst (decided at its address phase)
  function bit [1:0] resp_for(od_axi_txn t);
    bit [31:0] lo_b;
    bit [31:0] hi_b;
    t.span(lo_b, hi_b);
    foreach (err_regions[i]) begin
      if (!(hi_b < err_regions[i].base || lo_b >= err_regions[i].base + err_regions[i].size))
        return err_regions[i].resp;
    end
    if (pct_err != 0 && $urandom_range(99) < pct_err) begin
      n_err_injected++;
      return od_axi_pkg::RESP_SLVERR;
    end
    return od_axi_pkg::RESP_OKAY;
  endfunction

  function void excl_read(od_axi_txn t);
    excl_t e;
    e.armed = 1'b1;
    e.addr = t.addr;
    e.size = t.size;
    e.len = t.len;
    excl[t.id] = e;
  endfunction

  // 1 when an exclusive write may be performed (EXOKAY); disarms the monitor of its ID
  function bit excl_write(od_axi_txn t);
    bit ok;
    ok = excl.exists(t.id) && excl[t.id].armed && excl[t.id].addr == t.addr &&
         excl[t.id].size == t.size && excl[t.id].len == t.len;
    if (excl.exists(t.id)) excl[t.id].armed = 1'b0;
    return ok;
  endfunction

endclass
