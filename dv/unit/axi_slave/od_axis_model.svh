// od_axis_model: reference of the AXI slave, written from the AXI4 rules and doc/axi_slave.rst.
// Beat addresses and byte lanes follow the AXI4 formulas (aligned address, wrap boundary, lower
// and upper byte lane); legality follows the slave page (size above 64 bits, reserved burst type,
// WRAP length not 2, 4, 8 or 16 or unaligned start, FIXED longer than 16, INCR crossing 4 KB,
// any byte outside the ITCM, X DTCM and Y DTCM or bytes in two TCMs: SLVERR, nothing written).
// The memory holds every TCM byte and whether it is known: a byte a reset may have cut off
// (a write in flight, or a partial write merged but not yet written in its bank) is unknown
// until written again; unknown bytes match anything.
class od_axis_model;
  byte unsigned mem[NumTcm][];
  bit           known[NumTcm][];

  function new();
    for (int t = 0; t < NumTcm; t++) begin
      mem[t]   = new[tcm_size(t)];
      known[t] = new[tcm_size(t)];
    end
  endfunction

  // TCM holding byte address a, or -1
  static function int tcm_of(bit [31:0] a);
    for (int t = 0; t < NumTcm; t++) begin
      if (a >= tcm_base(t) && (a - tcm_base(t)) < tcm_size(t)) return t;
    end
    return -1;
  endfunction

  // Response, beat addresses, byte lanes and footprint of a burst
  function void expect_burst(od_axis_txn x);
    int unsigned n;
    int unsigned nb;
    bit [31:0]   aligned;
    bit [31:0]   wrap_bound;
    bit [31:0]   a;
    bit [31:0]   first;
    bit [31:0]   last;
    int          t;
    int          t0;
    n        = x.beats();
    x.baddr  = new[n];
    x.lo     = new[n];
    x.hi     = new[n];
    x.err    = 1'b0;
    x.fp_lo  = '1;
    x.fp_hi  = '0;
    x.tcm    = 0;
    if (x.size > 3) begin
      // Wider than the bus: no address arithmetic, every lane nominally
      x.err = 1'b1;
      for (int k = 0; k < n; k++) begin
        x.baddr[k] = x.addr;
        x.lo[k]    = 0;
        x.hi[k]    = 7;
      end
      return;
    end
    nb         = 1 << x.size;
    aligned    = (x.addr / nb) * nb;
    wrap_bound = (x.addr / (nb * n)) * (nb * n);
    if (x.burst == 2'd3) x.err = 1'b1;
    if (x.burst == 2'd2 && !(n == 2 || n == 4 || n == 8 || n == 16)) x.err = 1'b1;
    if (x.burst == 2'd2 && (x.addr % nb) != 0) x.err = 1'b1;
    if (x.burst == 2'd0 && n > 16) x.err = 1'b1;
    if (x.burst == 2'd1 && ((aligned % 4096) + n * nb) > 4096) x.err = 1'b1;
    for (int k = 0; k < n; k++) begin
      case (x.burst)
        2'd0: a = x.addr;
        2'd2: begin
          a = x.addr + k * nb;
          if (a >= wrap_bound + nb * n) a = a - nb * n;
        end
        default: a = (k == 0) ? x.addr : aligned + k * nb;
      endcase
      x.baddr[k] = a;
      x.lo[k]    = a % 8;
      x.hi[k]    = ((a / nb) * nb) % 8 + nb - 1;
    end
    // Every byte in one TCM
    t0 = -2;
    for (int k = 0; k < n; k++) begin
      first = (x.baddr[k] / 8) * 8 + x.lo[k];
      last  = (x.baddr[k] / 8) * 8 + x.hi[k];
      for (int j = 0; j < 2; j++) begin
        t = tcm_of(j == 0 ? first : last);
        if (t < 0 || (t0 != -2 && t != t0)) x.err = 1'b1;
        t0 = t;
      end
      if (first < x.fp_lo) x.fp_lo = first;
      if (last > x.fp_hi) x.fp_hi = last;
    end
    if (!x.err) x.tcm = t0;
  endfunction

  function void write_byte(int unsigned t, bit [31:0] a, byte unsigned v);
    int unsigned off;
    off          = a - tcm_base(t);
    mem[t][off]   = v;
    known[t][off] = 1'b1;
  endfunction

  // The bytes a completed write changes: strobes inside each beat's byte lanes
  function void apply_write(od_axis_txn x);
    if (x.err) return;
    for (int k = 0; k < x.beats(); k++) begin
      for (int i = x.lo[k]; i <= x.hi[k]; i++) begin
        if (x.strb[k][i]) write_byte(x.tcm, (x.baddr[k] / 8) * 8 + i, x.data[k][8*i+:8]);
      end
    end
  endfunction

  // A write that reset may have cut off: its bytes become unknown
  function void forget_write(od_axis_txn x);
    if (x.err) return;
    for (int k = 0; k < x.beats(); k++) begin
      for (int i = x.lo[k]; i <= x.hi[k]; i++) begin
        if (x.strb[k][i]) known[x.tcm][(x.baddr[k] / 8) * 8 + i - tcm_base(x.tcm)] = 1'b0;
      end
    end
  endfunction

  // Compare the byte lanes of read beat k; returns a message on mismatch
  function string check_read(od_axis_txn x, int unsigned k, bit [63:0] data);
    int unsigned off;
    for (int i = x.lo[k]; i <= x.hi[k]; i++) begin
      off = (x.baddr[k] / 8) * 8 + i - tcm_base(x.tcm);
      if (known[x.tcm][off] && data[8*i+:8] != mem[x.tcm][off]) begin
        return $sformatf("byte lane %0d (address %08h) read %02h, expected %02h", i,
                         (x.baddr[k] / 8) * 8 + i, data[8*i+:8], mem[x.tcm][off]);
      end
    end
    return "";
  endfunction

  // Compare one bank word (bytes of TCM t at offset off) with the model
  function string check_word(int unsigned t, int unsigned off, bit [63:0] w, int unsigned nbytes);
    for (int j = 0; j < nbytes; j++) begin
      if (known[t][off+j] && w[8*j+:8] != mem[t][off+j]) begin
        return $sformatf("TCM %0d offset %05h holds %02h, expected %02h", t, off + j, w[8*j+:8],
                         mem[t][off+j]);
      end
    end
    return "";
  endfunction
endclass
