// od_mac_if: the ports of od_mac as one interface for the class-based MAC unit testbench.
// The test drives inputs one time step after the rising clock edge and samples outputs two time
// steps later, well before the next rising edge (clock period 10 time units).
interface od_mac_if (
  input logic clk_i  // core clock
);
  logic                                       rst_ni;
  logic                                       test_en_i;
  // Pipeline control
  logic                                       e1_adv_i;
  logic                                       e2_adv_i;
  logic                                       w_adv_i;
  logic                                       kill_e1_i;
  logic                                       kill_e2_i;
  logic                                       commit_i;
  logic                                       e1_pred_off_i;
  // E1 request
  od_mac_pkg::od_mac_req_t                    req_i;
  logic                    [od_pkg::NUM_ACC-1:0] acc_wr_e1_o;
  // E2 result
  logic                                       e2_valid_o;
  od_pkg::word_t                              e2_result_o;
  od_pkg::od_dflags_t                         e2_dflags_o;
  logic                    [od_pkg::NUM_ACC-1:0] acc_wr_e2_o;
  // W results
  logic                    [od_pkg::NUM_ACC-1:0] w_acc_we_o;
  od_pkg::acc_t            [1:0]              w_acc_wdata_o;
  logic                                       busy_o;
  // Accumulator predicate read port
  od_pkg::acc_idx_t                           pr_idx_i;
  od_pkg::od_dflags_t                         pr_dflags_o;
  // CSR bus
  od_pkg::od_csr_rd_req_t                     csr_rd_req_i;
  od_pkg::od_csr_rd_rsp_t                     csr_rd_rsp_o;
  od_pkg::od_csr_wr_t                         csr_wr_i;
  logic                    [od_pkg::NUM_ACC-1:0] acc_v_o;
  // Shadow-stack hooks
  od_pkg::acc_t            [od_pkg::NUM_ACC-1:0] ss_acc_o;
  logic                                       ss_restore_i;
  od_pkg::acc_t            [od_pkg::NUM_ACC-1:0] ss_acc_i;
  logic                    [od_pkg::NUM_ACC-1:0] ss_v_i;
endinterface
