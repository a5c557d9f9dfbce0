// od_lb_if: the ports of od_loop_buffer as one interface for the loop-buffer unit testbench,
// plus the outputs of a second instance (the twin) that sees the same inputs but never a debug
// read. The test drives inputs one time step after the rising clock edge and samples outputs
// two steps later, well before the falling edge (clock period 10 time units).
interface od_lb_if (
  input logic clk_i  // core clock
);
  import od_lb_tb_types_pkg::*;

  logic                                      rst_ni;
  logic                                      test_en_i;
  // F1 lookup
  od_pkg::line_addr_t [NumLookup-1:0]        lk_cand_i;
  logic               [NumLookup-1:0]        lk_sel_i;
  od_pkg::line_addr_t                        lk_line_i;
  logic                                      lk_fire_i;
  logic                                      lk_hit_o;
  logic                                      lk_pair_i;
  logic                                      lk_hit2_o;
  logic                                      tw_lk_hit2_o;
  logic                                      f2_hit2_o;
  logic                                      tw_f2_hit2_o;
  logic               [od_pkg::FETCH_W-1:0]  f2_rdata2_o;
  logic               [od_pkg::FETCH_W-1:0]  tw_f2_rdata2_o;
  logic               [1:0]                  cm_valid_i;
  od_pkg::line_addr_t [1:0]                  cm_line_i;
  // F2
  logic                                      f2_kill_i;
  logic                                      f2_fault_i;
  logic               [od_pkg::FETCH_W-1:0]  f2_wdata_i;
  logic                                      f2_hit_o;
  logic               [od_pkg::FETCH_W-1:0]  f2_rdata_o;
  // Hardware loops
  logic               [1:0]                  hwl_arm_i;
  logic               [1:0][31:1]            hwl_start_i;
  logic               [1:0][31:1]            hwl_last_i;
  // Control
  logic                                      lock_mode_i;
  logic                                      unlock_all_i;
  logic                                      inval_all_i;
  // Debug read port
  logic                                      dbg_req_i;
  logic               [IdxPW-1:0]            dbg_set_i;
  logic               [WayPW-1:0]            dbg_way_i;
  logic                                      dbg_valid_o;
  od_pkg::line_addr_t                        dbg_line_o;
  logic                                      dbg_v_o;
  logic                                      dbg_e_o;
  logic                                      dbg_l_o;
  logic               [od_pkg::FETCH_W-1:0]  dbg_data_o;
  // Events
  logic                                      evt_hit_o;
  // Twin instance (no debug reads)
  logic                                      tw_lk_hit_o;
  logic                                      tw_f2_hit_o;
  logic               [od_pkg::FETCH_W-1:0]  tw_f2_rdata_o;
  logic                                      tw_dbg_valid_o;
  logic                                      tw_evt_hit_o;
endinterface
