// od_axi_pkg: AXI4 constants and the default request/response structs of the two AXI ports.
// Function: shared definitions only. Modules carrying AXI take the structs as type parameters
// (axi_req_t, axi_rsp_t) with these as defaults; the ID width of a port is set by declaring its
// structs with OD_AXI_TYPEDEF (od_axi_typedef.svh) and passing them down.
`include "od_axi_typedef.svh"

package od_axi_pkg;

  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned MST_ID_W = 4;  // master port: fetch and data use distinct IDs
  localparam int unsigned SLV_ID_W = 4;  // slave port default ID width

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } resp_e;

  `OD_AXI_TYPEDEF(mst, MST_ID_W)
  `OD_AXI_TYPEDEF(slv, SLV_ID_W)

endpackage
