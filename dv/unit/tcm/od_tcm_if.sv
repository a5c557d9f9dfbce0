// od_tcm_if: the ports of od_tcm_arb plus the bank busy flags, reset and the stand-in for the
// other arbiters' starve_o, for the class-based TCM testbench. Inputs change after the falling
// clock edge; outputs are sampled one time step later.
interface od_tcm_if
  import od_tcm_tb_types_pkg::*;
(
  input logic clk_i  // clock
);
  logic                         rst_ni;
  req_t                         core_req_i;
  logic                         core_gnt_o;
  rsp_t                         core_rsp_o;
  od_pkg::od_itcm_fetch_req_t   fetch_req_i;
  od_pkg::od_itcm_fetch_rsp_t   fetch_rsp_o;
  req_t                         drain_req_i;
  logic                         drain_first_i;
  logic                         drain_gnt_o;
  req_t         [NB-1:0]        slv_req_i;
  logic         [NB-1:0]        slv_gnt_o;
  rsp_t         [NB-1:0]        slv_rsp_o;
  req_t                         dbg_req_i;
  logic                         dbg_gnt_o;
  rsp_t                         dbg_rsp_o;
  req_t         [NB-1:0]        bank_req_o;
  logic         [NB-1:0]        bank_busy;
  logic                         starve_o;
  logic                         ext_force;     // starve_o of the other two arbiters
  logic                         force_o;
  od_tcm_pkg::od_tcm_limit_wr_t limit_wr_i;
  od_tcm_pkg::starve_cnt_t      limit_o;
  logic                         evt_conflict_o;
  logic                         evt_stolen_o;
endinterface
