// od_pmp_if: signals between the PMP unit testbench and od_pmp (two data ports).
interface od_pmp_if (
    input logic clk
);
  logic                                rst_n;
  od_pkg::od_csr_rd_req_t              csr_rd_req;
  od_pkg::od_csr_rd_rsp_t              csr_rd_rsp;
  od_pkg::od_csr_wr_t                  csr_wr;
  logic                          [1:0] priv;
  od_pmp_pkg::od_pmp_fetch_req_t       fetch_req;
  logic                          [1:0] fetch_allow;
  od_pmp_pkg::od_pmp_data_req_t  [1:0] data_req;
  logic                          [1:0] data_allow;
endinterface
