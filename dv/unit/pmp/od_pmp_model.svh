// od_pmp_model: reference model of the PMP, written from the RISC-V privileged specification
// (Machine-Level ISA, section Physical Memory Protection) and the implementation choices of
// doc/pmp.rst: 64 CSR-visible entries of which the first n are implemented, 4-byte grain, all
// 32 bits of pmpaddr writable, reserved pmpNcfg bits read 0, R = 0 with W = 1 stored with W
// cleared. Matching works on byte ranges of the 34-bit physical address space: every entry
// describes [lo, hi), an access is the set of its bytes, and the lowest-numbered entry that
// holds any byte decides (all bytes, or the access fails).
class od_pmp_model;
  localparam int unsigned Entries = 64;

  typedef enum int {
    ACC_R = 0,
    ACC_W = 1,
    ACC_X = 2
  } acc_e;

  int unsigned n_impl;
  bit [7:0] cfg[Entries];
  bit [31:0] addr[Entries];

  // What the last write did (for the testbench's event counts)
  int unsigned last_ignored_lock;  // bytes or registers ignored because of a lock
  int unsigned last_ignored_tor;  // pmpaddr ignored only because the next entry is a locked TOR
  int unsigned last_rw01;  // bytes written with R = 0, W = 1
  int unsigned last_unimpl;  // bytes or registers of unimplemented entries written

  function new(int unsigned n);
    n_impl = n;
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < Entries; i++) begin
      cfg[i]  = '0;
      addr[i] = '0;
    end
  endfunction

  function bit locked(int i);
    return cfg[i][7];
  endfunction

  function int mode(int i);
    return int'(cfg[i][4:3]);
  endfunction

  // CSR numbers: pmpcfg0..15 at 0x3A0, pmpaddr0..63 at 0x3B0
  function bit csr_hit(logic [11:0] a);
    return (a >= 12'h3A0 && a <= 12'h3AF) || (a >= 12'h3B0 && a <= 12'h3EF);
  endfunction

  function logic [31:0] csr_read(logic [11:0] a);
    logic [31:0] v;
    v = '0;
    if (a >= 12'h3A0 && a <= 12'h3AF) begin
      for (int j = 0; j < 4; j++) v[8*j+:8] = cfg[4*int'(a-12'h3A0)+j];
    end else if (a >= 12'h3B0 && a <= 12'h3EF) begin
      v = addr[int'(a-12'h3B0)];
    end
    return v;
  endfunction

  function void csr_write(logic [11:0] a, logic [31:0] d);
    last_ignored_lock = 0;
    last_ignored_tor  = 0;
    last_rw01         = 0;
    last_unimpl       = 0;
    if (a >= 12'h3A0 && a <= 12'h3AF) begin
      for (int j = 0; j < 4; j++) begin
        int       i;
        bit [7:0] b;
        i = 4 * int'(a - 12'h3A0) + j;
        b = d[8*j+:8];
        if (i >= n_impl) begin
          last_unimpl++;
        end else if (locked(i)) begin
          last_ignored_lock++;
        end else begin
          b[6:5] = 2'b00;
          if (b[1] && !b[0]) begin
            b[1] = 1'b0;
            last_rw01++;
          end
          cfg[i] = b;
        end
      end
    end else if (a >= 12'h3B0 && a <= 12'h3EF) begin
      int i;
      i = int'(a - 12'h3B0);
      if (i >= n_impl) begin
        last_unimpl++;
      end else if (locked(i)) begin
        last_ignored_lock++;
      end else if (i + 1 < Entries && locked(i + 1) && mode(i + 1) == 1) begin
        last_ignored_tor++;
      end else begin
        addr[i] = d;
      end
    end
  endfunction

  // Byte range [lo, hi) of entry i in the 34-bit physical address space; empty when lo >= hi
  function void entry_range(int i, output longint unsigned lo, output longint unsigned hi);
    longint unsigned a;
    int              m;
    a = longint'(addr[i]) << 2;
    m = mode(i);
    case (m)
      1: begin  // TOR: pmpaddr[i-1] <= y < pmpaddr[i]
        lo = (i == 0) ? 0 : (longint'(addr[i-1]) << 2);
        hi = a;
      end
      2: begin  // NA4
        lo = a;
        hi = a + 4;
      end
      3: begin  // NAPOT: trailing ones t give 2^(t+3) bytes
        int unsigned     t;
        longint unsigned size;
        t = 0;
        while (t < 32 && addr[i][t]) t++;
        size = longint'(1) << (t + 3);
        lo   = a & ~(size - 1);
        hi   = lo + size;
      end
      default: begin
        lo = 0;
        hi = 0;
      end
    endcase
  endfunction

  // NAPOT size field: number of trailing ones of pmpaddr (0 for 8 bytes, 32 for all ones)
  function int unsigned napot_ones(int i);
    int unsigned t;
    t = 0;
    while (t < 32 && addr[i][t]) t++;
    return t;
  endfunction

  // Access check of nbytes bytes at byte address a (32-bit physical address) with privilege
  // machine (priv_m) or user. entry is the deciding entry, -1 when none matches.
  function bit check(bit priv_m, longint unsigned a, int unsigned nbytes, acc_e kind,
                     output int entry);
    for (int i = 0; i < Entries; i++) begin
      longint unsigned lo;
      longint unsigned hi;
      int unsigned     held;
      entry_range(i, lo, hi);
      held = 0;
      for (int unsigned b = 0; b < nbytes; b++) begin
        if (a + b >= lo && a + b < hi) held++;
      end
      if (held == 0) continue;
      entry = i;
      if (held != nbytes) return 1'b0;
      if (!locked(i) && priv_m) return 1'b1;
      return cfg[i][int'(kind)];
    end
    entry = -1;
    // no entry matches: machine mode succeeds; user mode fails (at least one entry exists)
    return priv_m || (n_impl == 0);
  endfunction

  // Decision that entry i alone would give for an access it holds completely
  function bit entry_decides(int i, bit priv_m, acc_e kind);
    if (!locked(i) && priv_m) return 1'b1;
    return cfg[i][int'(kind)];
  endfunction
endclass
