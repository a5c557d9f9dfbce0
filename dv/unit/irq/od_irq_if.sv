// od_irq_if: signals between the interrupt-controller testbench and od_irq_ctrl. The external
// source vector is 64 bits wide; the top connects the configured number of them.
interface od_irq_if (
    input logic clk
);
  logic                    rst_n;
  logic             [63:0] irq;
  logic                    bus_err;
  logic             [31:0] bus_err_addr;
  logic                    bus_err_o;
  od_irq_pkg::od_reg_req_t reg_req;
  od_irq_pkg::od_reg_rsp_t reg_rsp;
  logic             [ 3:0] level;
  logic             [ 3:0] thresh;
  logic                    msie;
  logic                    mtie;
  logic                    meie;
  logic                    cand_valid;
  logic             [ 6:0] cand_id;
  logic             [ 3:0] cand_prio;
  logic                    irq_req;
  logic                    claim;
  logic             [ 6:0] claim_id;
  logic                    complete;
  logic             [ 6:0] complete_id;
  logic                    msip;
  logic                    mtip;
  logic                    meip;
  // TCM starvation limit (TCMSTARVE): the write and the stand-in arbiter's limit register
  od_tcm_pkg::od_tcm_limit_wr_t limit_wr;
  od_tcm_pkg::starve_cnt_t      limit;
endinterface
