// od_dbg_core_if: core-clock side of the debug-unit testbench: the core-side ports of od_dbg,
// the state of the core, memory and loop-buffer models (read and preset by the tests), the
// knobs of the models and the commit log.
interface od_dbg_core_if (
    input logic clk  // core clock
);
  import od_pkg::*;
  import od_dbg_pkg::*;
  import od_dbg_tb_cfg_pkg::*;

  // Raw core reset (before its synchronizer) and the synchronized resets seen by the design
  logic rst_n;
  logic rst_core_n;
  logic rst_dbg_core_n;

  // ---------------------------------------------------------------------------------------------
  // Ports of od_dbg (core clock domain)
  // ---------------------------------------------------------------------------------------------
  logic halt_req;
  logic step;
  logic irq_mask;
  logic halted;
  logic issue;
  logic pipe_empty;
  logic [1:0] d_valid;
  word_t [1:0] d_pc;
  logic [1:0] issue_block;
  od_dbg_acc_t e2_acc;
  logic [NUM_WP_P-1:0] wp_hit;
  logic [NUM_WP_P-1:0] wp_commit;
  od_dbg_rf_req_t gpr_req;
  od_dbg_rf_rsp_t gpr_rsp;
  od_dbg_rf_req_t fpr_req;
  od_dbg_rf_rsp_t fpr_rsp;
  od_csr_rd_req_t csr_rd_req;
  logic csr_rd_we;
  word_t csr_rdata;
  logic csr_illegal;
  od_csr_wr_t csr_wr;
  word_t dpc;
  od_dbg_pc_wr_t dpc_wr;
  od_tcm_pkg::od_itcm_req_t itcm_req;
  logic itcm_gnt;
  od_tcm_pkg::od_itcm_rsp_t itcm_rsp;
  od_tcm_pkg::od_dtcm_req_t xdtcm_req;
  logic xdtcm_gnt;
  od_tcm_pkg::od_dtcm_rsp_t xdtcm_rsp;
  od_tcm_pkg::od_dtcm_req_t ydtcm_req;
  logic ydtcm_gnt;
  od_tcm_pkg::od_dtcm_rsp_t ydtcm_rsp;
  logic lb_inval;
  od_dbg_biu_req_t biu_req;
  logic biu_gnt;
  od_dbg_biu_rsp_t biu_rsp;
  logic lb_req;
  logic [LB_IDX_PW-1:0] lb_set;
  logic [LB_WAY_PW-1:0] lb_way;
  logic lb_valid;
  line_addr_t lb_line;
  logic lb_v;
  logic lb_e;
  logic lb_l;
  logic [63:0] lb_data;

  // ---------------------------------------------------------------------------------------------
  // Model knobs (percent probabilities), set by the tests
  // ---------------------------------------------------------------------------------------------
  int unsigned p_hold = 0;  // E2 holds for a cycle
  int unsigned p_bubble = 0;  // fetch presents nothing for a cycle
  int unsigned p_pair = 50;  // two instructions issue together
  int unsigned p_interlock = 0;  // the older instruction waits a cycle
  int unsigned p_gnt = 100;  // a TCM request is granted in a cycle
  int unsigned p_biu_gnt = 100;  // a BIU request is granted in a cycle
  int unsigned biu_lat_min = 1;  // BIU response latency in cycles:
  int unsigned biu_lat_max = 4;  // biu_lat_min..biu_lat_max
  bit fpu_present = 1'b0;
  bit run_enable = 1'b1;  // fetch delivers instructions

  // ---------------------------------------------------------------------------------------------
  // Program of the core model (one entry per halfword from PROG_BASE)
  // ---------------------------------------------------------------------------------------------
  prog_t prog[PROG_HW];
  word_t lp_start;  // hardware loop: first instruction
  word_t lp_end;  // hardware loop: PC of the last instruction
  int unsigned lp_count;  // architectural count (iterations left)

  // ---------------------------------------------------------------------------------------------
  // Core state and logs (written by the models)
  // ---------------------------------------------------------------------------------------------
  word_t arch_next_pc;  // the core's next PC (dpc)
  word_t gpr[32];
  word_t fpr[32];
  word_t csr[4096];  // written by the core model only
  int unsigned log_n;  // instructions that left W since the log was cleared
  word_t log_pc[65536];
  bit log_trap[65536];
  int unsigned wp_commits;  // committed watchpoint hits
  int unsigned issue_cnt;  // instructions issued
  int unsigned model_errors;  // protocol violations seen by the models

  // ---------------------------------------------------------------------------------------------
  // Memory and loop-buffer models. State that the models keep is written by the models only:
  // a member written through a virtual interface is compared in every evaluation, so the large
  // arrays are filled by the models themselves (from od_dbg_tb_cfg_pkg) and only read by tests.
  // ---------------------------------------------------------------------------------------------
  logic [63:0] itcm_mem[ITCM_LINES];
  logic [31:0] xdtcm_mem[XDTCM_WORDS];
  logic [31:0] ydtcm_mem[YDTCM_WORDS];
  int unsigned itcm_wr_grants;  // ITCM writes granted
  int unsigned lb_inval_pulses;
  line_addr_t lbm_line[LB_LINES];
  bit lbm_v[LB_LINES];
  bit lbm_e[LB_LINES];
  bit lbm_l[LB_LINES];
  logic [63:0] lbm_data[LB_LINES];
  int unsigned lb_reads;

endinterface
