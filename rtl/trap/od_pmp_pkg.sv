// od_pmp_pkg: types, encodings and functions of the physical memory protection unit od_pmp
// (doc/pmp.rst).
// Function: the pmpNcfg field layout and its WARL legalization, the per-entry match record that
// od_pmp precomputes whenever an entry's pmpcfg byte or pmpaddr register is written, the check
// request structs of the fetch and data ports, and the compare and priority-select functions
// of the per-access check. No logic, no state.
package od_pmp_pkg;

  import od_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Sizes and CSR numbering
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PMP_MAX_REGIONS = 16;  // entries with a byte in pmpcfg0..3
  localparam int unsigned PMP_CSR_ENTRIES = 64;  // pmpaddr0..63 exist; unimplemented read 0
  localparam int unsigned PMP_CFG_SHIFT = 2;  // entry number >> 2: its pmpcfg CSR
  localparam int unsigned PMP_CFG_BYTE_MASK = 3;  // entry number & 3: its byte in that CSR
  localparam int unsigned PMP_CFG_CSRS = PMP_CSR_ENTRIES >> PMP_CFG_SHIFT;  // pmpcfg0..15 (RV32)
  localparam int unsigned PMP_ADDR_W = 32;  // pmpaddr holds bits 33:2 of the physical address
  localparam logic [11:0] PMP_CFG_CSR0 = od_isa_pkg::CSR_PMPCFG0;  // 0x3A0
  localparam logic [11:0] PMP_ADDR_CSR0 = od_isa_pkg::CSR_PMPADDR0;  // 0x3B0

  typedef logic [PMP_ADDR_W-1:0] pmp_addr_t;  // a pmpaddr value or a word address (byte >> 2)

  // Permission bits, as in pmpNcfg[2:0]
  localparam int unsigned PMP_PERM_R = 0;
  localparam int unsigned PMP_PERM_W = 1;
  localparam int unsigned PMP_PERM_X = 2;

  // Address-matching mode, pmpNcfg.A
  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,  // disabled, matches nothing
    PMP_TOR   = 2'd1,  // pmpaddr[i-1] <= y < pmpaddr[i] (0 for entry 0)
    PMP_NA4   = 2'd2,  // naturally aligned four bytes
    PMP_NAPOT = 2'd3   // naturally aligned power of two, at least eight bytes
  } od_pmp_mode_e;

  // One pmpNcfg byte
  typedef struct packed {
    logic         l;     // locked: writes ignored, permissions enforced in machine mode too
    logic [1:0]   zero;  // reserved, read 0
    od_pmp_mode_e a;     // address-matching mode
    logic         x;
    logic         w;
    logic         r;
  } od_pmp_cfg_t;

  // Precomputed match record of one entry, registered when the entry is written. The per-access
  // check then needs one magnitude compare (TOR) or one masked equality (NA4/NAPOT) per entry.
  typedef struct packed {
    logic       tor;     // A = TOR: the range pmpaddr[i-1] .. pmpaddr[i] - 1
    logic       masked;  // A = NA4 or NAPOT: the word address equals pmpaddr on care
    pmp_addr_t  care;    // word-address bits that must equal pmpaddr (all for NA4)
    logic [2:0] perm_u;  // X, W, R granted to a user-mode access
    logic [2:0] perm_m;  // X, W, R granted to a machine-mode access (all unless locked)
  } od_pmp_match_t;

  // Fetch check request: one aligned 64-bit fetch line (two 4-byte grains)
  typedef struct packed {
    logic       valid;
    line_addr_t addr;
  } od_pmp_fetch_req_t;

  // Data check request: one naturally aligned load or store of 1, 2 or 4 bytes
  typedef struct packed {
    logic       valid;
    word_t      addr;
    logic [1:0] size;   // log2 bytes
    logic       store;  // 1: needs W, 0: needs R
  } od_pmp_data_req_t;

  // ---------------------------------------------------------------------------------------------
  // CSR numbers
  // ---------------------------------------------------------------------------------------------
  // pmpcfg0..15
  function automatic logic pmp_csr_is_cfg(logic [11:0] a);
    return (a >= PMP_CFG_CSR0) && (a < PMP_CFG_CSR0 + 12'(PMP_CFG_CSRS));
  endfunction

  // pmpaddr0..63
  function automatic logic pmp_csr_is_addr(logic [11:0] a);
    return (a >= PMP_ADDR_CSR0) && (a < PMP_ADDR_CSR0 + 12'(PMP_CSR_ENTRIES));
  endfunction

  // Any PMP CSR (also for the refetch after a committed PMP CSR write)
  function automatic logic pmp_csr_hit(logic [11:0] a);
    return pmp_csr_is_cfg(a) || pmp_csr_is_addr(a);
  endfunction

  // CSR number a is the pmpcfg CSR of entry i; pmp_cfg_lsb gives the lowest bit of its byte
  function automatic logic pmp_csr_is_cfg_of(logic [11:0] a, int unsigned i);
    return 32'(a) == 32'(PMP_CFG_CSR0) + (i >> PMP_CFG_SHIFT);
  endfunction

  function automatic int unsigned pmp_cfg_lsb(int unsigned i);
    return 8 * (i & PMP_CFG_BYTE_MASK);
  endfunction

  // CSR number a is the pmpaddr CSR of entry i
  function automatic logic pmp_csr_is_addr_of(logic [11:0] a, int unsigned i);
    return 32'(a) == 32'(PMP_ADDR_CSR0) + i;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Write side (WARL rules of doc/pmp.rst)
  // ---------------------------------------------------------------------------------------------
  // Legal value of a written pmpNcfg byte: the reserved bits read 0, and the reserved
  // combination R = 0, W = 1 is stored with W cleared (the other fields as written).
  function automatic od_pmp_cfg_t pmp_cfg_legalize(logic [7:0] wd);
    od_pmp_cfg_t c;
    c      = od_pmp_cfg_t'(wd);
    c.zero = 2'b00;
    c.w    = wd[PMP_PERM_W] & wd[PMP_PERM_R];
    return c;
  endfunction

  // NAPOT care mask of a pmpaddr value: the trailing ones and the zero above them are the size
  // field (a ^ (a + 1) marks exactly those bits); every bit above must match. An all-ones value
  // has no care bit and covers the whole address space.
  function automatic pmp_addr_t pmp_napot_care(pmp_addr_t a);
    return ~(a ^ (a + pmp_addr_t'(1)));
  endfunction

  // Match record of an entry from its configuration byte and address register. The reserved
  // bits of the byte are 0 by legalization and select nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic od_pmp_match_t pmp_decode(od_pmp_cfg_t c, pmp_addr_t a);
    /* verilator lint_on UNUSEDSIGNAL */
    od_pmp_match_t m;
    m.tor                = (c.a == PMP_TOR);
    m.masked             = (c.a == PMP_NA4) || (c.a == PMP_NAPOT);
    m.care               = (c.a == PMP_NA4) ? '1 : pmp_napot_care(a);
    m.perm_u[PMP_PERM_R] = c.r;
    m.perm_u[PMP_PERM_W] = c.w;
    m.perm_u[PMP_PERM_X] = c.x;
    m.perm_m             = c.l ? m.perm_u : 3'b111;
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Check side
  // ---------------------------------------------------------------------------------------------
  // Masked equality of a word address with pmpaddr on the care bits
  function automatic logic pmp_masked_eq(pmp_addr_t w, pmp_addr_t a, pmp_addr_t care);
    return ((w ^ a) & care) == '0;
  endfunction

  // One-hot vector of the lowest-numbered matching entry (zero when none matches)
  function automatic logic [PMP_MAX_REGIONS-1:0] pmp_first(logic [PMP_MAX_REGIONS-1:0] hit);
    logic [PMP_MAX_REGIONS-1:0] first;
    logic                       below;  // an entry with a lower number matches
    first = '0;
    below = 1'b0;
    for (int unsigned i = 0; i < PMP_MAX_REGIONS; i++) begin
      first[i] = hit[i] & ~below;
      below    = below | hit[i];
    end
    return first;
  endfunction

endpackage
