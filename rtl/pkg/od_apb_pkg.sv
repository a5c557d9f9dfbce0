// od_apb_pkg: APB request/response structs of the debug port (APB4 signal set, 32-bit data).
// Function: shared definitions only. The debug unit takes them as type parameters with these as
// defaults. PSEL/PENABLE/PREADY follow the APB4 setup and access phases.
package od_apb_pkg;

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic [APB_ADDR_W-1:0]   paddr;
    logic [2:0]              pprot;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_rsp_t;

endpackage
