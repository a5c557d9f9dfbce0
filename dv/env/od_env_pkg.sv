// od_env_pkg: the class-based top-level verification environment (one class per file).
// Depends on od_pkg, od_isa_pkg, od_axi_pkg, od_ref_pkg (reference model over DPI) and the
// interfaces od_tb_if (dv/tb). The interrupt controller's cycle model is the one of its unit
// test bench (dv/unit/irq/od_irq_model.svh, on the include path), with the per-cycle input and
// output types it takes declared here as in that bench.
package od_env_pkg;

  typedef struct {
    bit          rst;
    bit [63:0]   irq;
    bit          req_valid;
    bit          req_we;
    bit [31:0]   req_addr;
    bit [3:0]    req_be;
    bit [31:0]   req_wdata;
    int unsigned level;
    int unsigned thresh;
    bit          msie;
    bit          mtie;
    bit          meie;
    bit          claim;
    int unsigned claim_id;
    bit          complete;
    int unsigned complete_id;
    bit          bus_err;
    bit [31:0]   bus_err_addr;
    bit [31:0]   ecc_rdata;     // od_tcm_ecc: read data of the addressed ECC register
    bit          ecc_ce;        // ECCSTAT.CEP (input of source N+3)
    bit          ecc_ue;        // ECCSTAT.UEP (input of source N+4)
  } od_irq_in_t;

  typedef struct {
    bit          cand_valid;
    int unsigned cand_id;
    int unsigned cand_prio;
    bit          irq_req;
    bit          msip;
    bit          mtip;
    bit          meip;
    bit          bus_err;
    bit          rsp_valid;
    bit [31:0]   rsp_rdata;
    bit          rsp_err;
    bit          limit_we;
    bit [7:0]    limit;
  } od_irq_out_t;

  `include "od_instr_info.svh"
  `include "od_tb_cfg.svh"
  `include "od_test_status.svh"
  `include "od_retire_txn.svh"
  `include "od_retire_fmt.svh"
  `include "od_retire_listener.svh"
  `include "od_backdoor.svh"
  `include "od_mem_image.svh"
  `include "od_ref_adapter.svh"
  `include "od_scoreboard.svh"
  `include "od_coverage.svh"
  `include "od_eot.svh"
  `include "od_commit_log.svh"
  `include "od_retire_monitor.svh"
  `include "od_watchdog.svh"
  `include "od_axi_txn.svh"
  `include "od_axi_checker.svh"
  `include "od_axi_scoreboard.svh"
  `include "od_axi_mst_driver.svh"
  `include "od_axi_mst_monitor.svh"
  `include "od_axi_traffic.svh"
  `include "od_axi_mst_agent.svh"
  `include "od_axi_slv_mem.svh"
  `include "od_axi_slv_driver.svh"
  `include "od_axi_slv_agent.svh"
  `include "od_axi_bank_probe.svh"
  `include "od_axi_cmd.svh"
  `include "od_axi_mbox.svh"
  `include "od_irq_model.svh"
  `include "od_irq_event.svh"
  `include "od_irq_driver.svh"
  `include "od_irq_storm.svh"
  `include "od_irq_mbox.svh"
  `include "od_irq_ctrl_checker.svh"
  `include "od_irq_coverage.svh"
  `include "od_irq_sweep.svh"
  `include "od_irq_monitor.svh"
  `include "od_irq_agent.svh"
  `include "od_apb_txn.svh"
  `include "od_apb_listener.svh"
  `include "od_apb_monitor.svh"
  `include "od_apb_checker.svh"
  `include "od_apb_driver.svh"
  `include "od_apb_agent.svh"
  `include "od_dbg_api.svh"
  `include "od_dbg_mbox.svh"
  `include "od_dbg_coverage.svh"
  `include "od_dbg_predictor_apb.svh"
  `include "od_dbg_predictor.svh"
  `include "od_dbg_rdc_checker.svh"
  `include "od_trace_sink.svh"
  `include "od_trace_coverage.svh"
  `include "od_ic_coverage.svh"
  `include "od_trace_checker.svh"
  `include "od_env.svh"

endpackage
