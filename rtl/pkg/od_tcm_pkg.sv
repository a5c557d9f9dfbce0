// od_tcm_pkg: request and response structs between the TCM requesters (load-store unit, store-
// buffer drain, fetch, AXI slave, debug) and the per-TCM bank arbiters and bank controllers.
// Function: shared definitions only; no logic. The protocol is specified in doc/tcm.rst.
// Handshakes: a request is presented with valid; a grant (gnt) is returned in the same cycle by
// od_tcm_arb; read data returns on the response with rvalid in the cycle after the grant.
package od_tcm_pkg;

  // ---------------------------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TCM_NUM_BANKS = 2;  // banks per TCM
  localparam int unsigned TCM_AW = 17;  // byte offset inside a TCM (up to 128 KB)
  localparam int unsigned ITCM_W = 64;  // ITCM bank word (one fetch line)
  localparam int unsigned DTCM_W = 32;  // X/Y DTCM bank word
  localparam int unsigned ITCM_BE_W = ITCM_W / 8;
  localparam int unsigned DTCM_BE_W = DTCM_W / 8;
  // SECDED check bits reserved in every macro word (Hsiao code: 8 for 64 bits, 7 for 32 bits).
  // They are written as zero until the ECC of the next release fills them.
  localparam int unsigned ITCM_CHECK_W = 8;
  localparam int unsigned DTCM_CHECK_W = 7;

  typedef logic [TCM_AW-1:0] tcm_addr_t;

  typedef enum logic [1:0] {
    TCM_ITCM  = 2'd0,
    TCM_XDTCM = 2'd1,
    TCM_YDTCM = 2'd2
  } od_tcm_e;

  // ---------------------------------------------------------------------------------------------
  // Requests and responses. addr is the byte offset inside the TCM region; its bank-select bit
  // (bit 3 for the ITCM, bit 2 for a DTCM) picks the bank and the bits above it the RAM word.
  // be is ignored for reads (the whole word is returned). A write with every bit of be set is a
  // single-cycle write; any other write is a read-modify-write in the bank controller.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;  // request present
    logic                 we;     // write (else read)
    tcm_addr_t            addr;   // byte offset inside the ITCM
    logic [ITCM_BE_W-1:0] be;     // byte enables of a write
    logic [ITCM_W-1:0]    wdata;  // write data, byte lanes in place
  } od_itcm_req_t;

  typedef struct packed {
    logic              rvalid;  // rdata holds the word read by the request granted last cycle
    logic [ITCM_W-1:0] rdata;
  } od_itcm_rsp_t;

  typedef struct packed {
    logic                 valid;
    logic                 we;
    tcm_addr_t            addr;   // byte offset inside the X or Y DTCM
    logic [DTCM_BE_W-1:0] be;
    logic [DTCM_W-1:0]    wdata;
  } od_dtcm_req_t;

  typedef struct packed {
    logic              rvalid;
    logic [DTCM_W-1:0] rdata;
  } od_dtcm_rsp_t;

  // Core port of a DTCM: one read per bank in a cycle (request b reads bank b; its addr selects
  // bank b), so a 32-bit load at a halfword-aligned address reads both words in one cycle.
  typedef od_dtcm_req_t [TCM_NUM_BANKS-1:0] od_dtcm_core_req_t;
  typedef od_dtcm_rsp_t [TCM_NUM_BANKS-1:0] od_dtcm_core_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Store-buffer entry (load-store unit): one committed store of up to 32 bits, drained to the
  // drain port of its TCM. ITCM stores are placed in their half of the 64-bit line by the drain.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    od_tcm_e              tcm;   // target TCM
    tcm_addr_t            addr;  // byte offset of the 32-bit word (bits [1:0] zero)
    logic [DTCM_BE_W-1:0] be;    // byte enables within the word
    logic [DTCM_W-1:0]    data;  // store data in its byte lanes
  } od_sb_entry_t;

  // ---------------------------------------------------------------------------------------------
  // Starvation limit: the AXI slave is forced into a bank after it has waited this many cycles;
  // forced cycles are at least limit + 1 cycles apart, so the core loses at most one cycle in
  // limit + 1. Zero disables forcing. The reset value gives one lost cycle in eleven.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned STARVE_W = 8;
  localparam logic [STARVE_W-1:0] STARVE_LIMIT_RST = 8'd10;

  typedef logic [STARVE_W-1:0] starve_cnt_t;

  typedef struct packed {
    logic        we;     // write the limit (all arbiters take the same write)
    starve_cnt_t limit;  // new limit
  } od_tcm_limit_wr_t;

  // ---------------------------------------------------------------------------------------------
  // Geometry helpers (elaboration time). Each reads only the fields of the configuration it needs.
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */  // a helper reads a few fields of the configuration struct
  function automatic int unsigned tcm_bytes(od_pkg::od_cfg_t c, od_tcm_e t);
    case (t)
      TCM_ITCM:  return c.itcm_bytes;
      TCM_XDTCM: return c.xdtcm_bytes;
      TCM_YDTCM: return c.ydtcm_bytes;
      default:   return c.ydtcm_bytes;
    endcase
  endfunction

  // Base address of a TCM region
  function automatic logic [31:0] tcm_base(od_pkg::od_cfg_t c, od_tcm_e t);
    case (t)
      TCM_ITCM:  return c.itcm_base;
      TCM_XDTCM: return c.xdtcm_base;
      TCM_YDTCM: return c.ydtcm_base;
      default:   return c.ydtcm_base;
    endcase
  endfunction

  // Bank word width in bits
  function automatic int unsigned tcm_data_w(od_tcm_e t);
    return (t == TCM_ITCM) ? ITCM_W : DTCM_W;
  endfunction

  // Reserved check bits per bank word
  function automatic int unsigned tcm_check_w(od_tcm_e t);
    return (t == TCM_ITCM) ? ITCM_CHECK_W : DTCM_CHECK_W;
  endfunction

  // log2 of the bank word in bytes: the bank-select bit of addr
  function automatic int unsigned tcm_bank_bit(od_tcm_e t);
    return (t == TCM_ITCM) ? 3 : 2;
  endfunction

  // Words per bank
  function automatic int unsigned tcm_bank_words(od_pkg::od_cfg_t c, od_tcm_e t);
    return tcm_bytes(c, t) / (TCM_NUM_BANKS * tcm_data_w(t) / 8);
  endfunction

  // Byte offset of an address inside a TCM region (the region's base is aligned to its size)
  function automatic tcm_addr_t tcm_off(od_pkg::od_cfg_t c, logic [31:0] a, od_tcm_e t);
    return tcm_addr_t'(a & (tcm_bytes(c, t) - 1));
  endfunction

  // TCM of a memory region; the core-local region and AXI space are no TCM (the load-store unit
  // marks their store-buffer entries and lookups by address instead)
  function automatic od_tcm_e region_tcm(od_pkg::od_region_e r);
    case (r)
      od_pkg::REGION_ITCM:  return TCM_ITCM;
      od_pkg::REGION_YDTCM: return TCM_YDTCM;
      default:              return TCM_XDTCM;
    endcase
  endfunction

  // Offset field of a store-buffer entry or lookup: the TCM offset, or for AXI space and the
  // core-local region the low address bits (the bits above go into the upper-address field)
  function automatic tcm_addr_t sb_off(od_pkg::od_cfg_t c, logic [31:0] a, od_pkg::od_region_e r);
    return ((r == od_pkg::REGION_AXI) || (r == od_pkg::REGION_PERIPH)) ? a[TCM_AW-1:0] :
        tcm_off(c, a, region_tcm(r));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
