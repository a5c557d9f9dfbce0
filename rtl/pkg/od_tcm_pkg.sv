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
  // SECDED (doc/tcm.rst, ECC): a (39,32) Hsiao code word per 32-bit word, {check, data}. A DTCM
  // bank word is one code word; an ITCM line is two, {cw_hi, cw_lo} (line bits [63:32] and
  // [31:0]), so an ITCM RAM word is 78 bits.
  localparam int unsigned ECC_DATA_W = 32;  // data bits of a code word
  localparam int unsigned ECC_CHECK_W = 7;  // check bits of a code word
  localparam int unsigned ECC_CW_W = ECC_DATA_W + ECC_CHECK_W;  // code word
  localparam int unsigned ITCM_CW_N = ITCM_W / ECC_DATA_W;  // code words per ITCM line
  localparam int unsigned ITCM_CHECK_W = ITCM_CW_N * ECC_CHECK_W;
  localparam int unsigned DTCM_CHECK_W = ECC_CHECK_W;
  // Check bits of a poisoned word: enc(data) XOR this; it decodes as uncorrectable (syndrome 0x03)
  localparam logic [ECC_CHECK_W-1:0] ECC_POISON = 7'h03;

  typedef logic [ECC_CHECK_W-1:0] ecc_syn_t;
  typedef logic [ECC_CW_W-1:0] ecc_cw_t;

  // Column of data bit j in the parity-check matrix: the j-th 7-bit value with exactly three
  // bits set, in ascending order (elaboration-time constant).
  function automatic ecc_syn_t ecc_col(int unsigned j);
    int unsigned n;
    n = 0;
    for (int unsigned v = 0; v < (1 << ECC_CHECK_W); v++) begin
      if ($countones(v) == 3) begin
        if (n == j) begin
          return ecc_syn_t'(v);
        end
        n++;
      end
    end
    return '0;
  endfunction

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

  // err: [k] the code word of line half k is uncorrectable; with rvalid for a read, without it
  // for the merge of the port's partial write granted last cycle (the write was not performed)
  typedef struct packed {
    logic                 rvalid;  // rdata holds the word read by the request granted last cycle
    logic [ITCM_W-1:0]    rdata;
    logic [ITCM_CW_N-1:0] err;     // uncorrectable ECC error (doc/tcm.rst, ECC)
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
    logic [0:0]        err;     // uncorrectable ECC error (as for the ITCM)
  } od_dtcm_rsp_t;

  // Core port of a DTCM: one read per bank in a cycle (request b reads bank b; its addr selects
  // bank b), so a 32-bit load at a halfword-aligned address reads both words in one cycle.
  typedef od_dtcm_req_t [TCM_NUM_BANKS-1:0] od_dtcm_core_req_t;
  typedef od_dtcm_rsp_t [TCM_NUM_BANKS-1:0] od_dtcm_core_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // ECC side band between the arbiter, the banks and od_tcm_ecc (doc/tcm.rst, ECC)
  // ---------------------------------------------------------------------------------------------
  // Requester of a bank access (also the requester field of the error record)
  typedef enum logic [2:0] {
    TCM_SRC_CORE  = 3'd0,  // core load
    TCM_SRC_FETCH = 3'd1,  // fetch
    TCM_SRC_DRAIN = 3'd2,  // store-buffer drain
    TCM_SRC_SLV   = 3'd3,  // AXI slave
    TCM_SRC_DBG   = 3'd4   // debug
  } od_tcm_src_e;

  // One-shot error injection for one bank: the next RAM write XORs mask into the code word of
  // the selected half
  typedef struct packed {
    logic    valid;  // armed for this bank
    logic    half;   // ITCM: the code word of line bits [63:32]; ignored for a DTCM
    ecc_cw_t mask;   // {check, data} flip mask
  } od_tcm_inj_t;

  // Errors a bank saw this cycle (its decoder on the RAM read data of last cycle's read)
  typedef struct packed {
    logic [1:0]  ce_n;   // corrected code words (0 to 2)
    logic [1:0]  ue_n;   // uncorrectable code words (0 to 2)
    logic        half;   // half of the reported word: the first uncorrectable, else corrected
    ecc_syn_t    syn;    // its syndrome
    tcm_addr_t   idx;    // RAM word index in the bank (zero-extended)
    od_tcm_src_e src;    // requester of the access
    logic        merge;  // the read of a partial write
  } od_tcm_ecc_evt_t;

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
