// od_fpu_if: the ports of od_fpu as one interface for the class-based FPU unit testbench.
// The test drives inputs one time step after the rising clock edge and samples outputs two time
// steps later, well before the next rising edge (clock period 10 time units).
interface od_fpu_if (
  input logic clk_i  // core clock
);
  logic                                rst_ni;
  logic                                test_en_i;
  // Pipeline control
  logic                                e1_adv_i;
  logic                                e2_adv_i;
  logic                                w_adv_i;
  logic                                kill_e1_i;
  logic                                kill_e2_i;
  logic                                commit_i;
  // E1 request
  od_fpu_pkg::od_fpu_req_t             req_i;
  logic                                e1_hold_o;
  logic                                ds_busy_o;
  logic                                ds_done_o;
  // E2 result (GPR destination)
  logic                                e2_valid_o;
  logic                                e2_gpr_o;
  od_pkg::word_t                       e2_result_o;
  logic                          [4:0] e2_fflags_o;
  // FW result (FPR destination)
  logic                                fpr_we_o;
  od_pkg::reg_idx_t                    fpr_waddr_o;
  od_pkg::word_t                       fpr_wdata_o;
  logic                          [4:0] fpr_fflags_o;
  logic                                fpr_fwd_we_o;
  od_pkg::reg_idx_t                    fpr_fwd_idx_o;
  od_pkg::word_t                       fpr_fwd_data_o;
  // Status
  logic                                busy_o;
  logic                          [2:0] frm_o;
  logic                          [4:0] fflags_o;
  // CSR bus
  od_pkg::od_csr_rd_req_t              csr_rd_req_i;
  od_pkg::od_csr_rd_rsp_t              csr_rd_rsp_o;
  od_pkg::od_csr_wr_t                  csr_wr_i;
endinterface
