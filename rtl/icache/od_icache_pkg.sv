// od_icache_pkg: constants, size functions and port structs of the instruction cache
// (doc/icache.rst). Function: shared definitions only; no logic. The sizes of a configuration
// are functions of od_pkg::od_cfg_t, so every module of rtl/icache derives the same widths.
package od_icache_pkg;

  localparam int unsigned IC_WAYS = 2;  // associativity (Cfg.icache_ways is checked to be 2)
  localparam int unsigned IC_LINE_FL = 4;  // fetch lines per 32-byte cache line
  localparam int unsigned IC_NUM_LFB = 2;  // line-fill buffers
  localparam int unsigned IC_WR_ESC = 8;  // cycles a complete fill waits before it preempts
  localparam int unsigned IC_INV_PORTS = 3;  // line invalidations a fill buffer compares
  localparam int unsigned IC_CNT_W = 16;  // saturating parity-event counter

  typedef logic [31:5] cl_addr_t;  // address of a 32-byte cache line

  // The cache's CSRs, 0x7C8 to 0x7CD: a committed write of one refetches its successor
  function automatic logic ic_csr_hit(logic [11:0] a);
    return (a >= 12'h7C8) && (a <= 12'h7CD);
  endfunction

  // Sizes of a configuration (the functions read icache_bytes only)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ic_sets(od_pkg::od_cfg_t c);
    return c.icache_bytes / (IC_WAYS * 32);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned ic_idx_w(od_pkg::od_cfg_t c);
    return $clog2(ic_sets(c));
  endfunction

  function automatic int unsigned ic_tag_w(od_pkg::od_cfg_t c);
    return 27 - ic_idx_w(c);
  endfunction

  // Control register odicctl (doc/icache.rst, Register and CSR map)
  typedef struct packed {
    logic       en;     // cache enabled (0: every fetch is a bypass read)
    logic       pfen;   // next-line prefetch
    logic       pchk;   // parity check of lookups
    logic [1:0] alloc;  // allocation mask of the ways
    logic [1:0] lock;   // lock mask of the ways
  } od_ic_ctl_t;

  // Non-cacheable window
  typedef struct packed {
    logic     en;    // window enable (odicncb[0])
    cl_addr_t base;  // odicncb[31:5]
    cl_addr_t mask;  // odicncm[31:5], a 1 compares the bit
  } od_ic_nc_t;

  // Parity injection (ICINJ), presented until used
  typedef struct packed {
    logic       arm;
    logic       tag;   // 1: the tag's parity, 0: a data word's
    logic       word;  // data word of the fetch line
    logic [1:0] line;  // fetch line of the cache line
  } od_ic_inj_t;

  // Debug inspection read (doc/icache.rst, Debug)
  typedef struct packed {
    logic        valid;  // a read of the selected position (one cycle)
    logic        way;
    logic [11:0] set;    // below the configuration's set count
    logic [1:0]  line;   // fetch line of the cache line
  } od_ic_dbg_req_t;

  typedef struct packed {
    logic        valid;     // the answer of the request (two cycles after it was taken)
    cl_addr_t    line;      // line address from the stored tag and the set
    logic        tag_par;   // stored tag parity
    logic        tag_perr;  // the tag word fails its parity
    logic        locked;    // the way is locked
    logic        lru;       // lru bit of the set
    logic        v;         // valid
    logic [63:0] data;      // the selected fetch line
    logic [1:0]  dpar;      // stored parity of words 1..0
    logic [1:0]  dperr;     // parity error of words 1..0
  } od_ic_dbg_rsp_t;

  // Events (doc/icache.rst, Event counters)
  typedef struct packed {
    logic hit;         // a cached request answered from the arrays
    logic miss;        // a demand burst issued
    logic miss_cycle;  // the queue head waits for a fill-buffer beat
    logic prefetch;    // a prefetch burst issued
  } od_ic_evt_t;

endpackage
