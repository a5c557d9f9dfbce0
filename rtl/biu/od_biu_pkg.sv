// od_biu_pkg: types and constants of the bus interface unit (doc/biu.rst).
// Function: the data-side request and response structs between the load-store unit and od_biu
// (AXI load from E2, store-buffer head for AXI space), the AXI IDs and attributes the BIU drives.
// The debug port's structs are od_dbg_pkg's (od_dbg_biu_req_t, od_dbg_biu_rsp_t). No logic.
// Handshakes: a load or store request is presented with valid and held, unchanged, until the BIU
// grants it (gnt in the same cycle); a load response is valid for one cycle.
package od_biu_pkg;

  // ---------------------------------------------------------------------------------------------
  // AXI IDs. Reads of fetch, of loads and of the debugger use distinct IDs, so each stream is in
  // order and none waits for another; core stores use one ID, so their B responses return in
  // issue order; a debug write has its own ID, so its B never waits behind core stores and a
  // core store never waits behind it.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned BIU_ID_FETCH = 0;  // AR: fetch line reads
  localparam int unsigned BIU_ID_LOAD = 1;  // AR: data loads
  localparam int unsigned BIU_ID_STORE = 2;  // AW: drained stores
  localparam int unsigned BIU_ID_DEBUG = 3;  // AR and AW: debug memory accesses

  // ---------------------------------------------------------------------------------------------
  // AXI attributes. Data and debug accesses are device non-bufferable (AxCACHE 0000), so a
  // write's B comes from its final destination and its error reaches the core or the debugger;
  // fetch reads are normal non-cacheable (0010). AxPROT: secure; core accesses unprivileged,
  // data or instruction; debug accesses privileged data.
  // ---------------------------------------------------------------------------------------------
  localparam logic [3:0] BIU_CACHE_DATA = 4'b0000;
  localparam logic [3:0] BIU_CACHE_FILL = 4'b1110;  // instruction cache line fill: WT, RA
  localparam logic [3:0] BIU_CACHE_FETCH = 4'b0010;
  localparam logic [2:0] BIU_PROT_DATA = 3'b000;
  localparam logic [2:0] BIU_PROT_FETCH = 3'b100;
  localparam logic [2:0] BIU_PROT_DEBUG = 3'b001;  // privileged, secure, data
  localparam logic [2:0] BIU_SIZE_LINE = 3'd3;  // fetch lines: one 64-bit beat

  // ---------------------------------------------------------------------------------------------
  // Data side (load-store unit to BIU)
  // ---------------------------------------------------------------------------------------------
  // AXI load, from the E2 registers of the LSU. addr and size are also the operands of the
  // BIU's overlap lookup (ld_overlap_o), which does not look at valid.
  typedef struct packed {
    logic        valid;  // the load asks for the read channel
    logic [31:0] addr;   // byte address (naturally aligned to size)
    logic [1:0]  size;   // log2 bytes: 0, 1 or 2
  } od_biu_ld_req_t;

  // Load response: the whole 64-bit beat; the bytes of the access are in their byte lanes
  typedef struct packed {
    logic        valid;  // one cycle per granted load
    logic [63:0] data;
    logic        err;    // SLVERR or DECERR: load access fault
  } od_biu_ld_rsp_t;

  // Store: the store-buffer head entry for AXI space
  typedef struct packed {
    logic        valid;  // the head entry is an AXI store
    logic [31:2] addr;   // word address
    logic [3:0]  be;     // byte enables (one byte, an aligned halfword or the word)
    logic [31:0] data;   // store data in its byte lanes
  } od_biu_st_req_t;

endpackage
