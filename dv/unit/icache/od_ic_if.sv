// od_ic_if: the ports of od_icache as plain signals for the instruction-cache unit testbench
// (doc/icache.rst, Interfaces). The testbench top packs them into the od_pkg structs. The test
// drives inputs one time step after the rising edge and samples outputs two steps later.
interface od_ic_if (
  input logic clk_i  // core clock
);
  logic        rst_ni;
  // Fetch side
  logic        req_valid;
  logic [31:3] req_addr;
  logic        req_pair;
  logic        req_ready;
  logic        kill;
  logic        rsp_valid;
  logic [63:0] rsp_data;
  logic        rsp_err;
  logic [63:0] rsp_data2;
  logic        rsp_err2;
  // BIU side
  logic        fill_valid;
  logic [31:3] fill_addr;
  logic        fill_burst;
  logic        fill_ready;
  logic        beat_valid;
  logic [63:0] beat_data;
  logic        beat_err;
  // FENCE.I, CSR bus
  logic        fencei;
  logic        csr_re;
  logic [11:0] csr_raddr;
  logic        csr_hit;
  logic [31:0] csr_rdata;
  logic        csr_we;
  logic [11:0] csr_waddr;
  logic [31:0] csr_wdata;
  // Core-local register port
  logic        reg_valid;
  logic        reg_we;
  logic [31:0] reg_addr;
  logic [3:0]  reg_be;
  logic [31:0] reg_wdata;
  logic        reg_rvalid;
  logic [31:0] reg_rdata;
  logic        reg_err;
  // Debug inspection (register formats of the debug window) and debug-write invalidation
  logic        dbg_valid;
  logic        dbg_way;
  logic [11:0] dbg_set;
  logic [1:0]  dbg_line;
  logic        dbg_rvalid;
  logic [31:0] dbg_tag;
  logic [31:0] dbg_dlo;
  logic [31:0] dbg_dhi;
  logic [3:0]  dbg_dpar;
  logic        dbg_wr;
  logic [31:0] dbg_wr_addr;
  // Parity event, events
  logic        perr;
  logic [3:0]  evt;
endinterface
